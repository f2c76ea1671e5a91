// ============================================================================
// zm_gram_array.sv : Gram multiply-accumulate array and accumulator banks
// ============================================================================

module zm_gram_array #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Slot claim by the loader
    input  logic                                                   claim_valid,
    input  logic                   [zm_gram_pkg::SlotIdxWidth-1:0] claim_slot,
    input  zm_gram_pkg::gram_tag_t                                 claim_tag,
    input  logic signed            [                          9:0] claim_exp_base,
    input  logic                                                   claim_first,
    input  logic                                                   claim_last,
    output logic                   [     zm_gram_pkg::MaxSlot-1:0] slot_free,

    // Weighted rows
    input logic                                            row_valid,
    input logic            [zm_gram_pkg::SlotIdxWidth-1:0] row_slot,
    input logic            [                          2:0] row_index,
    input logic                                            row_error,
    input zm_pkg::cplx16_t [                NUM_LAYER-1:0] row_weighted,
    input zm_pkg::cplx16_t [                NUM_LAYER-1:0] row_plain,

    // Bank read-out
    output logic                   [                          1:0] bank_full,
    output zm_gram_pkg::gram_tag_t                                 bank_tag     [2],
    output logic signed            [                          9:0] bank_exp_base[2],
    output logic                   [                         30:0] bank_diag_or [2],
    input  logic                                                   read_valid,
    input  logic                                                   read_bank,
    input  logic                   [zm_gram_pkg::BeatIdxWidth-1:0] read_group,
    input  logic                                                   read_release,
    output logic                   [             NUM_ANT/8*64-1:0] read_data
);

  import zm_pkg::*;
  import zm_gram_pkg::*;

  // --------------------------------------------------------------------------
  // Shape
  // --------------------------------------------------------------------------
  localparam int unsigned EntryBeat = NUM_ANT / AntPerGroup;
  localparam int unsigned NumEntry = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned NumGroup = NumEntry / EntryBeat;
  localparam int unsigned Lanes = AntPerGroup * EntryBeat;
  localparam int unsigned GroupWidth = BeatIdxWidth;
  localparam int unsigned LayerIdx = $clog2(NUM_LAYER);
  localparam int unsigned AccWidth = 32;
  localparam int unsigned WordWidth = EntryBeat * 2 * AccWidth;

  localparam int unsigned NumSlot = MaxSlot;
  localparam int unsigned SlotWidth = $clog2(NumSlot);
  localparam int unsigned ProdWidth = 2 * IqWidth + 1;
  localparam int unsigned TermWidth = ProdWidth - 7;

  typedef enum logic [1:0] {
    BANK_FREE    = 2'd0,
    BANK_FILLING = 2'd1,
    BANK_FULL    = 2'd2
  } bank_state_e;

  typedef struct packed {
    logic                  bank;
    logic [GroupWidth-1:0] group;
    logic                  first;
    logic                  last;
  } token_t;

  // Row-major upper triangle index to layer pair
  function automatic int unsigned entry_row(input int unsigned n);
    int unsigned remaining = n;
    for (int unsigned p = 0; p < NUM_LAYER; p++) begin
      if (remaining < NUM_LAYER - p) return p;
      remaining -= NUM_LAYER - p;
    end
    return 0;
  endfunction

  function automatic int unsigned entry_col(input int unsigned n);
    int unsigned remaining = n;
    for (int unsigned p = 0; p < NUM_LAYER; p++) begin
      if (remaining < NUM_LAYER - p) return p + remaining;
      remaining -= NUM_LAYER - p;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Slot registers
  // --------------------------------------------------------------------------
  cplx16_t     [NUM_LAYER-1:0] slot_weighted  [NumSlot] [AntPerGroup];
  cplx16_t     [NUM_LAYER-1:0] slot_plain     [NumSlot] [AntPerGroup];
  gram_tag_t                   slot_tag       [NumSlot];
  logic signed [          9:0] slot_exp_base  [NumSlot];
  logic        [  NumSlot-1:0] slot_first;
  logic        [  NumSlot-1:0] slot_last;
  logic        [  NumSlot-1:0] slot_error;
  logic        [  NumSlot-1:0] slot_busy;
  logic        [  NumSlot-1:0] slot_full;

  logic                        issue;
  logic        [SlotWidth-1:0] comp_slot;
  logic        [SlotWidth-1:0] claim_index;
  logic        [SlotWidth-1:0] row_index_slot;

  assign claim_index    = SlotWidth'(claim_slot);
  assign row_index_slot = SlotWidth'(row_slot);
  logic [GroupWidth-1:0] comp_group;
  logic                  comp_bank;
  logic                  slot_done;

  always_ff @(posedge clk) begin
    if (row_valid) begin
      slot_weighted[row_index_slot][row_index] <= row_weighted;
      slot_plain[row_index_slot][row_index]    <= row_plain;
    end
    if (claim_valid) begin
      slot_tag[claim_index]      <= claim_tag;
      slot_exp_base[claim_index] <= claim_exp_base;
      slot_first[claim_index]    <= claim_first;
      slot_last[claim_index]     <= claim_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy  <= '0;
      slot_full  <= '0;
      slot_error <= '0;
    end else begin
      for (int s = 0; s < NumSlot; s++) begin
        if (claim_valid && claim_slot == SlotIdxWidth'(s)) begin
          slot_busy[s]  <= 1'b1;
          slot_error[s] <= claim_tag.error;
        end else if (row_valid && row_slot == SlotIdxWidth'(s)) begin
          slot_error[s] <= slot_error[s] | row_error;
        end
        if (row_valid && row_slot == SlotIdxWidth'(s) && row_index == 3'(AntPerGroup - 1)) begin
          slot_full[s] <= 1'b1;
        end
        if (slot_done && comp_slot == SlotWidth'(s)) begin
          slot_busy[s] <= 1'b0;
          slot_full[s] <= 1'b0;
        end
      end
    end
  end

  assign slot_free = MaxSlot'(~slot_busy);

  // --------------------------------------------------------------------------
  // Bank state
  // --------------------------------------------------------------------------
  bank_state_e                 bank_state  [2];
  gram_tag_t                   bank_tag_q  [2];
  logic        [         30:0] diag_or     [2];
  logic        [          1:0] bank_error;
  logic        [          7:0] token_valid;
  token_t                      token       [8];
  logic        [WordWidth-1:0] acc_q;
  logic                        bank_open;
  logic                        bank_close;
  logic        [         30:0] diag_bits;

  assign bank_open = issue && slot_first[comp_slot] && comp_group == '0;
  assign bank_close = token_valid[7] && token[7].last && token[7].group == GroupWidth'(NumGroup - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_state[0] <= BANK_FREE;
      bank_state[1] <= BANK_FREE;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_open && comp_bank == 1'(b)) begin
          bank_state[b] <= BANK_FILLING;
        end else if (bank_close && token[7].bank == 1'(b)) begin
          bank_state[b] <= BANK_FULL;
        end else if (read_release && read_bank == 1'(b)) begin
          bank_state[b] <= BANK_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      if (bank_open && comp_bank == 1'(b)) begin
        bank_tag_q[b]    <= slot_tag[comp_slot];
        bank_exp_base[b] <= slot_exp_base[comp_slot];
        bank_error[b]    <= slot_error[comp_slot];
      end else if (issue && comp_group == '0 && comp_bank == 1'(b)) begin
        bank_error[b] <= bank_error[b] | slot_error[comp_slot];
      end
      if (bank_open && comp_bank == 1'(b)) begin
        diag_or[b] <= '0;
      end else if (token_valid[7] && token[7].last && token[7].bank == 1'(b)) begin
        diag_or[b] <= diag_or[b] | diag_bits;
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank_out
    assign bank_full[b]    = (bank_state[b] == BANK_FULL);
    assign bank_diag_or[b] = diag_or[b];
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_tag[b]       = bank_tag_q[b];
      bank_tag[b].error = bank_error[b];
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  assign issue = slot_full[comp_slot]
              && (!(slot_first[comp_slot] && comp_group == '0) || bank_state[comp_bank] == BANK_FREE);
  assign slot_done = issue && comp_group == GroupWidth'(NumGroup - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_slot  <= '0;
      comp_group <= '0;
      comp_bank  <= 1'b0;
    end else if (issue) begin
      if (slot_done) begin
        comp_group <= '0;
        comp_slot  <= (comp_slot == SlotWidth'(NumSlot - 1)) ? '0 : comp_slot + 1'b1;
        if (slot_last[comp_slot]) begin
          comp_bank <= ~comp_bank;
        end
      end else begin
        comp_group <= comp_group + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operand select
  // --------------------------------------------------------------------------
  cplx16_t operand_a [Lanes];
  cplx16_t operand_b [Lanes];
  logic [LayerIdx-1:0] row_of   [EntryBeat];
  logic [LayerIdx-1:0] col_of   [EntryBeat];

  always_comb begin
    for (int e = 0; e < EntryBeat; e++) begin
      row_of[e] = '0;
      col_of[e] = '0;
      for (int g = 0; g < NumGroup; g++) begin
        if (comp_group == GroupWidth'(g)) begin
          row_of[e] = LayerIdx'(entry_row(g * EntryBeat + e));
          col_of[e] = LayerIdx'(entry_col(g * EntryBeat + e));
        end
      end
    end
  end

  // The slot is selected once for all lanes, so that each lane picks its
  // layer from one slot's rows and not from the whole slot store
  cplx16_t [NUM_LAYER-1:0] comp_weighted[AntPerGroup];
  cplx16_t [NUM_LAYER-1:0] comp_plain   [AntPerGroup];

  always_comb begin
    for (int i = 0; i < AntPerGroup; i++) begin
      comp_weighted[i] = slot_weighted[comp_slot][i];
      comp_plain[i]    = slot_plain[comp_slot][i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < AntPerGroup; i++) begin
      for (int e = 0; e < EntryBeat; e++) begin
        operand_a[i*EntryBeat+e] <= comp_weighted[i][row_of[e]];
        operand_b[i*EntryBeat+e] <= comp_plain[i][col_of[e]];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Token pipeline
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_valid <= '0;
    end else begin
      token_valid <= {token_valid[6:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    token[0] <= '{
        bank: comp_bank,
        group: comp_group,
        first: slot_first[comp_slot],
        last: slot_last[comp_slot]
    };
    for (int s = 1; s < 8; s++) begin
      token[s] <= token[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // Complex multipliers, conj(weighted) times plain
  // --------------------------------------------------------------------------
  logic signed [ProdWidth-1:0] product_re[Lanes];
  logic signed [ProdWidth-1:0] product_im[Lanes];

  for (genvar k = 0; k < Lanes; k++) begin : g_lane
    logic unused_valid;
    logic unused_tag;

    zm_cmul #(
        .CONJ_A   (1),
        .TAG_WIDTH(1)
    ) u_cmul (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (token_valid[0]),
        .in_tag   (1'b0),
        .a        (operand_a[k]),
        .b        (operand_b[k]),
        .out_valid(unused_valid),
        .out_tag  (unused_tag),
        .out_re   (product_re[k]),
        .out_im   (product_im[k])
    );
  end

  // --------------------------------------------------------------------------
  // Product rounding, 7 guard bits dropped
  // --------------------------------------------------------------------------
  logic signed [TermWidth-1:0] term_re[Lanes];
  logic signed [TermWidth-1:0] term_im[Lanes];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Lanes; k++) begin
      term_re[k] <= TermWidth'((product_re[k] + ProdWidth'(64)) >>> 7);
      term_im[k] <= TermWidth'((product_im[k] + ProdWidth'(64)) >>> 7);
    end
  end

  // --------------------------------------------------------------------------
  // Antenna adder tree, one level per stage
  // --------------------------------------------------------------------------
  logic signed [  TermWidth:0] level1_re[  Lanes/2];
  logic signed [  TermWidth:0] level1_im[  Lanes/2];
  logic signed [TermWidth+1:0] level2_re[  Lanes/4];
  logic signed [TermWidth+1:0] level2_im[  Lanes/4];
  logic signed [TermWidth+2:0] level3_re[EntryBeat];
  logic signed [TermWidth+2:0] level3_im[EntryBeat];

  // Lane i*EntryBeat+e holds antenna i of entry e
  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) begin
      for (int e = 0; e < EntryBeat; e++) begin
        level1_re[i*EntryBeat+e] <= (TermWidth+1)'(term_re[(2*i)*EntryBeat+e])
                                  + (TermWidth+1)'(term_re[(2*i+1)*EntryBeat+e]);
        level1_im[i*EntryBeat+e] <= (TermWidth+1)'(term_im[(2*i)*EntryBeat+e])
                                  + (TermWidth+1)'(term_im[(2*i+1)*EntryBeat+e]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < 2; i++) begin
      for (int e = 0; e < EntryBeat; e++) begin
        level2_re[i*EntryBeat+e] <= (TermWidth+2)'(level1_re[(2*i)*EntryBeat+e])
                                  + (TermWidth+2)'(level1_re[(2*i+1)*EntryBeat+e]);
        level2_im[i*EntryBeat+e] <= (TermWidth+2)'(level1_im[(2*i)*EntryBeat+e])
                                  + (TermWidth+2)'(level1_im[(2*i+1)*EntryBeat+e]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < EntryBeat; e++) begin
      level3_re[e] <= (TermWidth + 3)'(level2_re[e]) + (TermWidth + 3)'(level2_re[EntryBeat+e]);
      level3_im[e] <= (TermWidth + 3)'(level2_im[e]) + (TermWidth + 3)'(level2_im[EntryBeat+e]);
    end
  end

  // --------------------------------------------------------------------------
  // Accumulate across antenna groups
  // --------------------------------------------------------------------------
  logic [           1:0] bank_rd_en;
  logic [GroupWidth-1:0] bank_rd_addr[2];
  logic [ WordWidth-1:0] bank_rd_data[2];
  logic                  acc_read;

  // Read one cycle ahead of the last tree level
  assign acc_read = token_valid[5] && !token[5].first;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (bank_state[b] == BANK_FULL) begin
        bank_rd_en[b]   = read_valid && read_bank == 1'(b);
        bank_rd_addr[b] = read_group;
      end else begin
        bank_rd_en[b]   = acc_read && token[5].bank == 1'(b);
        bank_rd_addr[b] = token[5].group;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < EntryBeat; e++) begin
      logic signed [AccWidth-1:0] prior_re;
      logic signed [AccWidth-1:0] prior_im;
      prior_re = bank_rd_data[token[6].bank][e*2*AccWidth+:AccWidth];
      prior_im = bank_rd_data[token[6].bank][e*2*AccWidth+AccWidth+:AccWidth];
      if (token[6].first) begin
        prior_re = '0;
        prior_im = '0;
      end
      acc_q[e*2*AccWidth+:AccWidth]          <= AccWidth'(level3_re[e]) + prior_re;
      acc_q[e*2*AccWidth+AccWidth+:AccWidth] <= AccWidth'(level3_im[e]) + prior_im;
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_acc_bank
    zm_ram_1r1w #(
        .DEPTH(NumGroup),
        .WIDTH(WordWidth)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .wr_en  (token_valid[7] && token[7].bank == 1'(b)),
        .wr_addr(token[7].group[$clog2(NumGroup)-1:0]),
        .wr_data(acc_q),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(bank_rd_addr[b][$clog2(NumGroup)-1:0]),
        .rd_data(bank_rd_data[b])
    );
  end

  logic read_bank_q;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_bank_q <= read_bank;
    end
  end

  assign read_data = bank_rd_data[read_bank_q];

  // --------------------------------------------------------------------------
  // Diagonal magnitude bits for the shared exponent
  // --------------------------------------------------------------------------
  always_comb begin
    diag_bits = '0;
    for (int e = 0; e < EntryBeat; e++) begin
      for (int g = 0; g < NumGroup; g++) begin
        if (token[7].group == GroupWidth'(g) && entry_row(
                g * EntryBeat + e
            ) == entry_col(
                g * EntryBeat + e
            )) begin
          diag_bits = diag_bits | acc_q[e*2*AccWidth+:31];
        end
      end
    end
  end

endmodule
