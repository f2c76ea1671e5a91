// ============================================================================
// zm_dlw_array.sv : X operand loading and the W = H^H X array
// ============================================================================

module zm_dlw_array
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input  prb_meta_t [NumPrbSlot-1:0] slot_meta,
    input  logic                       x_done,
    output logic                       slot_release,

    // X store reads
    output logic                                    x_rd_en,
    output logic [$clog2(NumPrbSlot*NUM_LAYER)-1:0] x_rd_addr,
    input  logic [       8+NUM_LAYER*CplxWidth-1:0] x_rd_data,

    // H store reads
    output logic                                  h_rd_en,
    output logic [$clog2(NumPrbSlot*NUM_ANT)-1:0] h_rd_addr,
    input  logic [       NUM_LAYER*CplxWidth-1:0] h_rd_data,

    // W store writes
    output logic                         w_wr_en,
    output logic [$clog2(2*NUM_ANT)-1:0] w_wr_addr,
    output sum_t [        NUM_LAYER-1:0] w_wr_data,

    // W store halves
    input  logic                                     half_release,
    output logic                                     prb_done,
    output logic                                     prb_done_half,
    output prb_meta_t                                prb_done_meta,
    output logic      [NUM_LAYER-1:0][          7:0] prb_done_exp,
    output logic      [          7:0]                prb_done_exp_max,
    output logic      [NUM_LAYER-1:0][BitsWidth-1:0] prb_done_bits
);

  localparam int unsigned Groups = NUM_LAYER / ColumnsPerCycle;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned AntIndexWidth = $clog2(NUM_ANT);
  localparam int unsigned LayerIndexWidth = $clog2(NUM_LAYER);
  localparam int unsigned TreeLevels = $clog2(NUM_LAYER);
  localparam int unsigned Depth = 6 + TreeLevels;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned MaxShift = 33;
  localparam int unsigned XAvailWidth = PrbSlotWidth + 1;

  typedef struct packed {
    logic                     buffer;
    logic                     half;
    logic [AntIndexWidth-1:0] antenna;
    logic [GroupWidth-1:0]    group;
    logic                     first;
    logic                     last;
  } token_t;

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------
  cplx16_t   [                1:0][   NUM_LAYER-1:0][ NUM_LAYER-1:0] operand;
  logic      [                1:0][   NUM_LAYER-1:0][           7:0] row_exp;
  logic      [                1:0][   NUM_LAYER-1:0][ShiftWidth-1:0] shift;
  logic      [                1:0][             7:0]                 exp_max;
  prb_meta_t [                1:0]                                   buffer_meta;
  logic      [                1:0][PrbSlotWidth-1:0]                 buffer_slot;
  logic      [                1:0]                                   buffer_full_q;

  // --------------------------------------------------------------------------
  // Loader
  // --------------------------------------------------------------------------
  logic                                                              compute_active_q;
  logic                                                              compute_buffer_q;
  logic                                                              compute_half_q;
  logic      [  AntIndexWidth-1:0]                                   antenna_q;
  logic      [     GroupWidth-1:0]                                   group_q;
  logic      [                1:0]                                   half_busy_q;
  logic                                                              compute_start;
  logic                                                              compute_end;
  logic                                                              start_buffer;
  logic                                                              start_half;
  token_t                                                            issue;
  logic                                                              prb_done_half_q;

  logic      [    XAvailWidth-1:0]                                   x_avail_q;
  logic      [   PrbSlotWidth-1:0]                                   load_slot_q;
  logic                                                              load_buffer_q;
  logic                                                              load_active_q;
  logic      [LayerIndexWidth-1:0]                                   load_row_q;
  logic                                                              capture_q;
  logic      [LayerIndexWidth-1:0]                                   capture_row_q;
  logic                                                              fix_q;
  logic                                                              load_start;
  logic                                                              load_issue_last;
  prb_meta_t                                                         load_meta;
  logic      [  LayerCntWidth-1:0]                                   load_layers;

  assign load_meta = slot_meta[load_slot_q];
  assign load_layers = buffer_meta[load_buffer_q].num_layers;
  assign load_start      = !load_active_q && !capture_q && !fix_q && x_avail_q != '0 &&
      !buffer_full_q[load_buffer_q];
  assign load_issue_last = load_active_q && load_row_q == LayerIndexWidth'(NUM_LAYER - 1);
  assign x_rd_en = load_active_q;
  assign x_rd_addr = {load_slot_q, load_row_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_avail_q     <= '0;
      load_slot_q   <= '0;
      load_buffer_q <= 1'b0;
      load_active_q <= 1'b0;
      load_row_q    <= '0;
      capture_q     <= 1'b0;
      capture_row_q <= '0;
      fix_q         <= 1'b0;
    end else begin
      x_avail_q     <= x_avail_q + XAvailWidth'(x_done) - XAvailWidth'(load_start);
      capture_q     <= load_active_q;
      capture_row_q <= load_row_q;
      fix_q         <= capture_q && capture_row_q == LayerIndexWidth'(NUM_LAYER - 1);
      if (load_start) begin
        load_active_q <= 1'b1;
        load_row_q    <= '0;
      end else if (load_active_q) begin
        load_row_q <= load_row_q + LayerIndexWidth'(1);
        if (load_issue_last) load_active_q <= 1'b0;
      end
      if (fix_q) begin
        load_buffer_q <= !load_buffer_q;
        load_slot_q   <= load_slot_q + PrbSlotWidth'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      buffer_meta[load_buffer_q] <= load_meta;
      buffer_slot[load_buffer_q] <= load_slot_q;
    end
  end

  // Row p fills lanes q >= p of row p and their conjugates in column p
  cplx16_t [NUM_LAYER-1:0] x_row;
  logic    [          7:0] x_exp;

  assign x_row = x_rd_data[NUM_LAYER*CplxWidth-1:0];
  assign x_exp = x_rd_data[NUM_LAYER*CplxWidth+:8];

  // The buffer is picked by a loop with constant indices, because a variable
  // index into the whole operand array elaborates to shifters over every bit
  always_ff @(posedge clk) begin
    if (capture_q) begin
      for (int b = 0; b < 2; b++) begin
        for (int p = 0; p < NUM_LAYER; p++) begin
          if (load_buffer_q == 1'(b) && capture_row_q == LayerIndexWidth'(p)) begin
            row_exp[b][p] <= (LayerCntWidth'(p) < load_layers) ? x_exp : '0;
            for (int q = p; q < NUM_LAYER; q++) begin
              logic lane_active;
              lane_active = LayerCntWidth'(p) < load_layers && LayerCntWidth'(q) < load_layers;
              operand[b][p][q] <= lane_active ? x_row[q] : '0;
              if (q != p) begin
                operand[b][q][p] <= lane_active ? '{re: x_row[q].re, im: -x_row[q].im} : '0;
              end
            end
          end
        end
      end
    end
  end

  // Column shifts against the largest active exponent
  logic signed [          7:0]      load_exp_max;
  logic        [NUM_LAYER-1:0][7:0] load_exp_q;
  logic        [NUM_LAYER-1:0][7:0] load_exp_masked;

  // The exponents of the buffer being loaded are kept once more, with absent
  // rows at the floor of the maximum tree, so the shifts start from registers
  always_ff @(posedge clk) begin
    if (capture_q) begin
      for (int p = 0; p < NUM_LAYER; p++) begin
        if (capture_row_q == LayerIndexWidth'(p)) begin
          load_exp_q[p]      <= (LayerCntWidth'(p) < load_layers) ? x_exp : '0;
          load_exp_masked[p] <= (LayerCntWidth'(p) < load_layers) ? x_exp : 8'h80;
        end
      end
    end
  end

  zm_max_tree #(
      .COUNT (NUM_LAYER),
      .WIDTH (8),
      .SIGNED(1'b1)
  ) u_exp_max (
      .values (load_exp_masked),
      .maximum(load_exp_max)
  );

  always_ff @(posedge clk) begin
    if (fix_q) begin
      exp_max[load_buffer_q] <= load_exp_max;
      for (int k = 0; k < NUM_LAYER; k++) begin
        logic signed [9:0] amount;
        amount = 10'(TermShift) + 10'(load_exp_max) - 10'(signed'(load_exp_q[k]));
        shift[load_buffer_q][k] <= (amount > 10'sd33) ? ShiftWidth'(MaxShift) : ShiftWidth'(amount);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_full_q <= '0;
    end else begin
      if (fix_q) buffer_full_q[load_buffer_q] <= 1'b1;
      if (compute_end) buffer_full_q[compute_buffer_q] <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Issue, one group of four layer rows per cycle
  // --------------------------------------------------------------------------

  // The next PRB may start in the cycle after the last issue of the current
  // one, in the other operand register and the other W half
  assign start_buffer = compute_buffer_q ^ compute_active_q;
  assign start_half = compute_half_q ^ compute_active_q;
  assign compute_start = (!compute_active_q || compute_end) && buffer_full_q[start_buffer] &&
      !half_busy_q[start_half];
  assign compute_end = compute_active_q && antenna_q == AntIndexWidth'(NUM_ANT - 1) &&
      group_q == GroupWidth'(Groups - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compute_active_q <= 1'b0;
      compute_buffer_q <= 1'b0;
      compute_half_q   <= 1'b0;
      antenna_q        <= '0;
      group_q          <= '0;
      half_busy_q      <= '0;
    end else begin
      if (compute_start) begin
        compute_active_q        <= 1'b1;
        compute_buffer_q        <= start_buffer;
        compute_half_q          <= start_half;
        antenna_q               <= '0;
        group_q                 <= '0;
        half_busy_q[start_half] <= 1'b1;
      end else if (compute_active_q) begin
        if (group_q == GroupWidth'(Groups - 1)) begin
          group_q   <= '0;
          antenna_q <= antenna_q + AntIndexWidth'(1);
        end else begin
          group_q <= group_q + GroupWidth'(1);
        end
        if (compute_end) begin
          compute_active_q <= 1'b0;
          compute_buffer_q <= !compute_buffer_q;
          compute_half_q   <= !compute_half_q;
        end
      end
      if (half_release) begin
        half_busy_q[prb_done_half_q] <= 1'b0;
      end
    end
  end

  assign issue = '{
          buffer: compute_buffer_q,
          half: compute_half_q,
          antenna: antenna_q,
          group: group_q,
          first: antenna_q == '0 && group_q == '0,
          last: compute_end
      };
  assign slot_release = compute_end;
  assign h_rd_en = compute_active_q && group_q == '0;
  assign h_rd_addr = {buffer_slot[compute_buffer_q], antenna_q};

  // Per-PRB figures latched at the first issue, one set per W half
  prb_meta_t [1:0]                     info_meta;
  logic      [1:0][NUM_LAYER-1:0][7:0] info_exp;
  logic      [1:0][          7:0]      info_exp_max;

  always_ff @(posedge clk) begin
    if (compute_active_q && issue.first) begin
      info_meta[compute_half_q]    <= buffer_meta[compute_buffer_q];
      info_exp[compute_half_q]     <= row_exp[compute_buffer_q];
      info_exp_max[compute_half_q] <= exp_max[compute_buffer_q];
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline tokens
  // --------------------------------------------------------------------------
  logic   [Depth:1]                                stage_valid_q;
  token_t [Depth:1]                                stage_token_q;
  logic   [    4:1][NUM_LAYER-1:0][ShiftWidth-1:0] stage_shift_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Depth-1:1], compute_active_q};
    end
  end

  always_ff @(posedge clk) begin
    stage_token_q[1] <= issue;
    stage_shift_q[1] <= shift[compute_buffer_q];
    for (int s = 2; s <= Depth; s++) begin
      stage_token_q[s] <= stage_token_q[s-1];
    end
    for (int s = 2; s <= 4; s++) begin
      stage_shift_q[s] <= stage_shift_q[s-1];
    end
  end

  // --------------------------------------------------------------------------
  // 1: operands
  // --------------------------------------------------------------------------
  // The H row read at group 0 stays on the read port for the whole antenna
  cplx16_t [ColumnsPerCycle-1:0][NUM_LAYER-1:0] x_operand_q;
  cplx16_t [      NUM_LAYER-1:0]                h_operand_q;
  token_t                                       operand_token;

  assign operand_token = stage_token_q[1];

  token_t done_token;

  assign done_token = stage_token_q[Depth];

  logic unused_tokens;
  assign unused_tokens = ^{operand_token, done_token};

  always_ff @(posedge clk) begin
    if (stage_valid_q[1]) begin
      h_operand_q <= h_rd_data;
      for (int b = 0; b < 2; b++) begin
        for (int g = 0; g < Groups; g++) begin
          if (operand_token.buffer == 1'(b) && operand_token.group == GroupWidth'(g)) begin
            for (int j = 0; j < ColumnsPerCycle; j++) begin
              x_operand_q[j] <= operand[b][ColumnsPerCycle*g+j];
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // 2 and 3: products, 4 and 5: rounding by s_k
  // --------------------------------------------------------------------------
  logic signed [ColumnsPerCycle-1:0][NUM_LAYER-1:0][32:0] product_re;
  logic signed [ColumnsPerCycle-1:0][NUM_LAYER-1:0][32:0] product_im;
  logic signed [ColumnsPerCycle-1:0][NUM_LAYER-1:0][32:0] half_re_q;
  logic signed [ColumnsPerCycle-1:0][NUM_LAYER-1:0][32:0] half_im_q;

  for (genvar j = 0; j < ColumnsPerCycle; j++) begin : g_column
    for (genvar k = 0; k < NUM_LAYER; k++) begin : g_term
      zm_cmul #(
          .CONJ_A   (1'b0),
          .TAG_WIDTH(1)
      ) u_cmul (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (stage_valid_q[2]),
          .in_tag   (1'b0),
          .a        (x_operand_q[j][k]),
          .b        (h_operand_q[k]),
          .out_valid(),
          .out_tag  (),
          .out_re   (product_re[j][k]),
          .out_im   (product_im[j][k])
      );

    end
  end

  // --------------------------------------------------------------------------
  // 6 onwards: sum over k, one tree level per stage
  // --------------------------------------------------------------------------
  sum_t [TreeLevels:0][ColumnsPerCycle-1:0][NUM_LAYER-1:0] tree_q;

  always_ff @(posedge clk) begin
    for (int j = 0; j < ColumnsPerCycle; j++) begin
      for (int k = 0; k < NUM_LAYER; k++) begin
        if (stage_valid_q[4]) begin
          half_re_q[j][k] <= signed'(product_re[j][k]) >>> (stage_shift_q[4][k] - ShiftWidth'(1));
          half_im_q[j][k] <= signed'(product_im[j][k]) >>> (stage_shift_q[4][k] - ShiftWidth'(1));
        end
        if (stage_valid_q[5]) begin
          tree_q[0][j][k].re <= SumWidth'((signed'(half_re_q[j][k]) + 33'sd1) >>> 1);
          tree_q[0][j][k].im <= SumWidth'((signed'(half_im_q[j][k]) + 33'sd1) >>> 1);
        end
      end
    end
    for (int v = 1; v <= TreeLevels; v++) begin
      if (stage_valid_q[5+v]) begin
        for (int j = 0; j < ColumnsPerCycle; j++) begin
          for (int n = 0; n < NUM_LAYER; n++) begin
            if (n < (NUM_LAYER >> v)) begin
              tree_q[v][j][n].re <= tree_q[v-1][j][2*n].re + tree_q[v-1][j][2*n+1].re;
              tree_q[v][j][n].im <= tree_q[v-1][j][2*n].im + tree_q[v-1][j][2*n+1].im;
            end else begin
              tree_q[v][j][n] <= '0;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row collection, column bit lengths and W store writes
  // --------------------------------------------------------------------------
  sum_t [NUM_LAYER-1:0]                row_q;
  sum_t [NUM_LAYER-1:0]                row_out;
  logic [NUM_LAYER-1:0][BitsWidth-1:0] bits_q;
  logic                                finish_q;
  logic                                finish_half_q;

  always_comb begin
    row_out = row_q;
    for (int j = 0; j < ColumnsPerCycle; j++) begin
      row_out[ColumnsPerCycle*int'(done_token.group)+j] = tree_q[TreeLevels][j][0];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_q[Depth]) begin
      row_q <= row_out;
      for (int j = 0; j < ColumnsPerCycle; j++) begin
        logic [BitsWidth-1:0] bits_re;
        logic [BitsWidth-1:0] bits_im;
        logic [BitsWidth-1:0] bits_new;
        logic [LayerIndexWidth-1:0] layer;
        layer    = LayerIndexWidth'(ColumnsPerCycle * int'(done_token.group) + j);
        bits_re  = signed_bits32(tree_q[TreeLevels][j][0].re);
        bits_im  = signed_bits32(tree_q[TreeLevels][j][0].im);
        bits_new = (bits_im > bits_re) ? bits_im : bits_re;
        if (done_token.antenna == '0 || bits_new > bits_q[layer]) begin
          bits_q[layer] <= bits_new;
        end
      end
    end
  end

  assign w_wr_en   = stage_valid_q[Depth] && done_token.group == GroupWidth'(Groups - 1);
  assign w_wr_addr = {done_token.half, done_token.antenna};
  assign w_wr_data = row_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finish_q        <= 1'b0;
      finish_half_q   <= 1'b0;
      prb_done_half_q <= 1'b0;
    end else begin
      finish_q <= stage_valid_q[Depth] && done_token.last;
      if (stage_valid_q[Depth] && done_token.last) finish_half_q <= done_token.half;
      // Halves are released in the order they were finished
      if (half_release) prb_done_half_q <= !prb_done_half_q;
    end
  end

  assign prb_done         = finish_q;
  assign prb_done_half    = finish_half_q;
  assign prb_done_meta    = info_meta[finish_half_q];
  assign prb_done_exp     = info_exp[finish_half_q];
  assign prb_done_exp_max = info_exp_max[finish_half_q];
  assign prb_done_bits    = bits_q;

endmodule
