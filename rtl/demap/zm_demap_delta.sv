// ============================================================================
// zm_demap_delta.sv : running mean soft-symbol variance per job and layer
// ============================================================================

module zm_demap_delta
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_first,
    input  logic                            in_last,
    input  logic       [DftLanes-1:0][15:0] in_variance,
    input  delta_key_t                      in_key,
    output logic                            out_valid,
    output delta_rec_t                      out_record
);

  localparam int unsigned SumWidth = 32;
  localparam int unsigned CntWidth = SampleCntWidth;
  localparam int unsigned EntryWidth = 2 + SymbolWidth + SumWidth + CntWidth;
  localparam int unsigned QuoBits = 17;
  localparam int signed ClampExp = -12;

  typedef struct packed {
    logic [1:0]             pass;
    logic [SymbolWidth-1:0] symbol;
    logic [SumWidth-1:0]    total;
    logic [CntWidth-1:0]    count;
  } entry_t;

  typedef struct packed {
    logic [TagWidth-1:0]    tag;
    logic [SymbolWidth-1:0] symbol;
    logic [LayerWidth-1:0]  layer;
    logic [1:0]             pass;
    logic                   zero;
    logic [5:0]             sum_zeros;
    logic [4:0]             count_zeros;
  } meta_t;

  // --------------------------------------------------------------------------
  // Block sum
  // --------------------------------------------------------------------------
  logic                      valid_a;
  logic                      first_a;
  logic                      last_a;
  delta_key_t                block_a;
  logic       [        16:0] pair_a      [2];
  logic                      valid_b;
  logic                      first_b;
  logic                      last_b;
  delta_key_t                block_b;
  logic       [        17:0] beat_b;
  logic       [SumWidth-1:0] block_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      valid_b <= 1'b0;
    end else begin
      valid_a <= in_valid;
      valid_b <= valid_a;
    end
  end

  always_ff @(posedge clk) begin
    first_a   <= in_first;
    last_a    <= in_last;
    block_a   <= in_key;
    pair_a[0] <= 17'(in_variance[0]) + 17'(in_variance[1]);
    pair_a[1] <= 17'(in_variance[2]) + 17'(in_variance[3]);
    first_b   <= first_a;
    last_b    <= last_a;
    block_b   <= block_a;
    beat_b    <= 18'(pair_a[0]) + 18'(pair_a[1]);
  end

  logic [SumWidth-1:0] block_sum;

  assign block_sum = (first_b ? '0 : block_sum_q) + SumWidth'(beat_b);

  always_ff @(posedge clk) begin
    if (valid_b) begin
      block_sum_q <= block_sum;
    end
  end

  // --------------------------------------------------------------------------
  // Table read
  // --------------------------------------------------------------------------
  logic                           event_q;
  delta_key_t                     event_block_q;
  logic       [     SumWidth-1:0] event_sum_q;
  logic       [DeltaKeyWidth-1:0] event_key;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q <= 1'b0;
    end else begin
      event_q <= valid_b && last_b;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_b && last_b) begin
      event_block_q <= block_b;
      event_sum_q   <= block_sum;
    end
  end

  assign event_key = {event_block_q.tag, event_block_q.layer};

  logic                           update_q;
  logic                           hit_valid_q;
  delta_key_t                     update_block_q;
  logic       [     SumWidth-1:0] update_sum_q;
  logic       [DeltaKeyWidth-1:0] update_key_q;
  entry_t                         stored;
  logic       [   EntryWidth-1:0] stored_bits;
  logic       [ DeltaEntries-1:0] entry_valid_q;
  logic                           write_q;
  logic       [DeltaKeyWidth-1:0] write_key_q;
  entry_t                         write_entry_q;

  zm_ram_1r1w #(
      .DEPTH(DeltaEntries),
      .WIDTH(EntryWidth)
  ) u_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (write_q),
      .wr_addr(write_key_q),
      .wr_data(write_entry_q),
      .rd_en  (event_q),
      .rd_addr(event_key),
      .rd_data(stored_bits)
  );

  assign stored = entry_t'(stored_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else begin
      update_q <= event_q;
    end
  end

  always_ff @(posedge clk) begin
    if (event_q) begin
      hit_valid_q    <= entry_valid_q[event_key];
      update_block_q <= event_block_q;
      update_sum_q   <= event_sum_q;
      update_key_q   <= event_key;
    end
  end

  // --------------------------------------------------------------------------
  // Accumulate
  // --------------------------------------------------------------------------
  logic                restart;
  logic [CntWidth-1:0] block_count;

  assign restart     = !hit_valid_q || (stored.pass != update_block_q.pass) ||
                       (update_block_q.symbol <= stored.symbol);
  assign block_count = (CntWidth'(update_block_q.prb_count) << 3) +
                       (CntWidth'(update_block_q.prb_count) << 2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q       <= 1'b0;
      entry_valid_q <= '0;
    end else begin
      write_q <= update_q;
      if (write_q) begin
        entry_valid_q[write_key_q] <= 1'b1;
      end
    end
  end

  logic [  TagWidth-1:0] write_tag_q;
  logic [LayerWidth-1:0] write_layer_q;

  always_ff @(posedge clk) begin
    if (update_q) begin
      write_key_q          <= update_key_q;
      write_tag_q          <= update_block_q.tag;
      write_layer_q        <= update_block_q.layer;
      write_entry_q.pass   <= update_block_q.pass;
      write_entry_q.symbol <= update_block_q.symbol;
      write_entry_q.total  <= restart ? update_sum_q : stored.total + update_sum_q;
      write_entry_q.count  <= restart ? block_count : stored.count + block_count;
    end
  end

  // --------------------------------------------------------------------------
  // Normalize
  // --------------------------------------------------------------------------
  logic                 norm_q;
  meta_t                norm_meta_q;
  logic  [SumWidth-1:0] norm_sum_q;
  logic  [CntWidth-1:0] norm_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_q <= 1'b0;
    end else begin
      norm_q <= write_q;
    end
  end

  always_ff @(posedge clk) begin
    if (write_q) begin
      norm_meta_q.tag         <= write_tag_q;
      norm_meta_q.symbol      <= write_entry_q.symbol;
      norm_meta_q.layer       <= write_layer_q;
      norm_meta_q.pass        <= write_entry_q.pass;
      norm_meta_q.zero        <= (write_entry_q.total == '0);
      norm_meta_q.sum_zeros   <= lzc32(write_entry_q.total);
      norm_meta_q.count_zeros <= lzc16(write_entry_q.count);
      norm_sum_q              <= write_entry_q.total;
      norm_count_q            <= write_entry_q.count;
    end
  end

  // --------------------------------------------------------------------------
  // Restoring division, one quotient bit per stage
  // --------------------------------------------------------------------------
  logic                div_valid[QuoBits+1];
  meta_t               div_meta [QuoBits+1];
  logic  [       16:0] div_rem  [QuoBits+1];
  logic  [       15:0] div_den  [QuoBits+1];
  logic  [QuoBits-1:0] div_quo  [QuoBits+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_valid[0] <= 1'b0;
    end else begin
      div_valid[0] <= norm_q;
    end
  end

  always_ff @(posedge clk) begin
    div_meta[0] <= norm_meta_q;
    div_rem[0]  <= 17'((norm_sum_q << norm_meta_q.sum_zeros) >> 16);
    div_den[0]  <= norm_count_q << norm_meta_q.count_zeros;
    div_quo[0]  <= '0;
  end

  for (genvar stage = 1; stage <= QuoBits; stage++) begin : g_div
    logic [17:0] trial;

    // The first stage compares the numerator itself, later ones the doubled remainder
    if (stage == 1) begin : g_first
      assign trial = 18'(div_rem[0]);
    end else begin : g_next
      assign trial = {div_rem[stage-1], 1'b0};
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        div_valid[stage] <= 1'b0;
      end else begin
        div_valid[stage] <= div_valid[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      div_meta[stage] <= div_meta[stage-1];
      div_den[stage]  <= div_den[stage-1];
      if (trial >= 18'(div_den[stage-1])) begin
        div_rem[stage] <= 17'(trial - 18'(div_den[stage-1]));
        div_quo[stage] <= {div_quo[stage-1][QuoBits-2:0], 1'b1};
      end else begin
        div_rem[stage] <= 17'(trial);
        div_quo[stage] <= {div_quo[stage-1][QuoBits-2:0], 1'b0};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result and clamp
  // --------------------------------------------------------------------------
  meta_t                     last_meta;
  logic        [QuoBits-1:0] quotient;
  logic signed [        8:0] result_exp;
  logic        [       15:0] result_mant;

  assign last_meta = div_meta[QuoBits];
  assign quotient = div_quo[QuoBits];
  assign result_mant = quotient[QuoBits-1] ? quotient[QuoBits-1:1] : quotient[15:0];
  assign result_exp  = 9'(quotient[QuoBits-1] ? 2 : 1) - 9'(last_meta.sum_zeros) +
                       9'(last_meta.count_zeros);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= div_valid[QuoBits];
    end
  end

  always_ff @(posedge clk) begin
    out_record.tag    <= last_meta.tag;
    out_record.symbol <= last_meta.symbol;
    out_record.layer  <= last_meta.layer;
    out_record.pass   <= last_meta.pass;
    if (last_meta.zero || (result_exp < 9'(ClampExp))) begin
      out_record.delta.mant <= 16'h8000;
      out_record.delta.exp  <= 8'(ClampExp);
    end else begin
      out_record.delta.mant <= result_mant;
      out_record.delta.exp  <= 8'(result_exp);
    end
  end

endmodule
