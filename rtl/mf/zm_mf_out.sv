// ============================================================================
// zm_mf_out.sv : matched filter normalization and slot store writes
// ============================================================================

module zm_mf_out #(
    parameter int unsigned NUM_LAYER = 16,
    parameter int unsigned NUM_BANK  = 2
) (
    input logic clk,
    input logic rst_n,

    // Completed groups from the array
    input  logic                        result_valid,
    input  logic                 [31:0] result_re     [4][NUM_LAYER],
    input  logic                 [31:0] result_im     [4][NUM_LAYER],
    input  zm_mf_pkg::mf_group_t        result_group,
    input  logic                 [ 3:0] result_exp_max,
    output logic                        bank_release,

    // Request order from the fetch side
    input  logic                order_valid,
    output logic                order_ready,
    input  zm_mf_pkg::mf_done_t order_data,

    zm_mem_if.requester mf_wr,
    zm_stream_if.source done
);

  import zm_pkg::*;
  import zm_mf_pkg::*;

  localparam int unsigned BankWidth = (NUM_BANK > 1) ? $clog2(NUM_BANK) : 1;
  localparam int unsigned Parts = 2 * NUM_LAYER;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);

  typedef struct packed {
    logic           job_last;
    slot_row_addr_t addr;
    mf_word_t       data;
  } write_t;

  // Pipeline arrays are packed so that synthesis keeps them as flops. Unpacked
  // arrays of this size are inferred as memories and refused.
  typedef logic signed [31:0] value_t;
  typedef logic signed [16:0] window_t;

  // --------------------------------------------------------------------------
  // Result banks
  // --------------------------------------------------------------------------
  value_t    [   NUM_BANK-1:0][3:0][Parts-1:0] bank_value;
  mf_group_t [   NUM_BANK-1:0]                 bank_group;
  logic      [   NUM_BANK-1:0][3:0]            bank_max;
  logic      [   NUM_BANK-1:0]                 bank_full;
  logic      [  BankWidth-1:0]                 write_bank;
  logic      [  BankWidth-1:0]                 read_bank;
  logic      [            1:0]                 element;
  logic                                        drain;
  logic      [CreditWidth-1:0]                 credit;

  function automatic logic [BankWidth-1:0] next_bank(input logic [BankWidth-1:0] bank);
    return (bank == BankWidth'(NUM_BANK - 1)) ? '0 : bank + 1'b1;
  endfunction

  // Decode the bank once rather than index the array by a signal, which
  // elaborates into multiplexers as wide as the whole array.
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANK; b++) begin
      if (result_valid && write_bank == BankWidth'(b)) begin
        bank_group[b] <= result_group;
        bank_max[b]   <= result_exp_max;
        for (int r = 0; r < 4; r++) begin
          for (int p = 0; p < NUM_LAYER; p++) begin
            bank_value[b][r][2*p]   <= result_re[r][p];
            bank_value[b][r][2*p+1] <= result_im[r][p];
          end
        end
      end
    end
  end

  // Element read as a one-hot AND-OR
  value_t [Parts-1:0] read_value;

  always_comb begin
    read_value = '0;
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int e = 0; e < 4; e++) begin
        if (read_bank == BankWidth'(b) && element == 2'(e)) begin
          read_value = read_value | bank_value[b][e];
        end
      end
    end
  end

  assign drain        = bank_full[read_bank] && credit != '0;
  assign bank_release = drain && element == 2'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_full  <= '0;
      write_bank <= '0;
      read_bank  <= '0;
      element    <= 2'd0;
    end else begin
      for (int b = 0; b < NUM_BANK; b++) begin
        if (result_valid && write_bank == BankWidth'(b)) begin
          bank_full[b] <= 1'b1;
        end else if (bank_release && read_bank == BankWidth'(b)) begin
          bank_full[b] <= 1'b0;
        end
      end
      if (result_valid) begin
        write_bank <= next_bank(write_bank);
      end
      if (drain) begin
        element <= element + 1'b1;
        if (element == 2'd3) begin
          read_bank <= next_bank(read_bank);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: exponent of one resource element
  // --------------------------------------------------------------------------
  logic        [30:0] magnitude_or;
  logic        [ 4:0] bit_length;
  logic signed [10:0] exp_wide;
  mf_group_t          group;

  assign group = bank_group[read_bank];

  always_comb begin
    magnitude_or = '0;
    for (int j = 0; j < Parts; j++) begin
      magnitude_or = magnitude_or | 31'(read_value[j] ^ (read_value[j] >>> 31));
    end
    bit_length = '0;
    for (int i = 0; i < 31; i++) begin
      if (magnitude_or[i]) begin
        bit_length = 5'(i + 1);
      end
    end
  end

  assign exp_wide = 11'(signed'({1'b0, bit_length})) - 11'sd15 + 11'sd7
                  + 11'(group.chan_store_exp) + 11'(signed'({1'b0, bank_max[read_bank]}));

  logic                       stage1_valid;
  value_t         [Parts-1:0] stage1_value;
  logic signed    [      5:0] stage1_shift;
  logic signed    [      7:0] stage1_exp;
  slot_row_addr_t             stage1_addr;
  logic                       stage1_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= drain;
    end
  end

  always_ff @(posedge clk) begin
    stage1_value <= read_value;
    stage1_shift <= 6'(signed'({1'b0, bit_length})) - 6'sd15;
    stage1_addr <= '{
        buffer: group.row.buffer,
        symbol: group.row.symbol,
        subcarrier: {group.row.subcarrier[ScWidth-1:2], element}
    };
    stage1_last <= group.job_last && element == 2'd3;
    if (exp_wide > 11'sd127) begin
      stage1_exp <= 8'sd127;
    end else if (exp_wide < -11'sd128) begin
      stage1_exp <= -8'sd128;
    end else begin
      stage1_exp <= 8'(exp_wide);
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: shift into a 17-bit window
  // --------------------------------------------------------------------------
  function automatic logic signed [16:0] window(input logic signed [31:0] value,
                                                input logic signed [5:0] shift);
    logic signed [47:0] wide;
    wide = 48'(value);
    if (shift > 6'sd0) begin
      wide = wide >>> (shift - 6'sd1);
    end else begin
      wide = wide <<< (6'sd1 - shift);
    end
    if (wide > 48'sd65535) begin
      return 17'sd65535;
    end else if (wide < -48'sd65536) begin
      return -17'sd65536;
    end
    return 17'(wide);
  endfunction

  logic                       stage2_valid;
  window_t        [Parts-1:0] stage2_window;
  logic signed    [      7:0] stage2_exp;
  slot_row_addr_t             stage2_addr;
  logic                       stage2_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Parts; j++) begin
      stage2_window[j] <= window(stage1_value[j], stage1_shift);
    end
    stage2_exp  <= stage1_exp;
    stage2_addr <= stage1_addr;
    stage2_last <= stage1_last;
  end

  // --------------------------------------------------------------------------
  // Stage 3: round half up, saturate, queue the write
  // --------------------------------------------------------------------------
  function automatic logic signed [15:0] round_window(input logic signed [16:0] value);
    logic signed [17:0] sum;
    sum = 18'(value) + 18'sd1;
    if (sum > 18'sd65535) begin
      return 16'sd32767;
    end
    return 16'(sum >>> 1);
  endfunction

  write_t push_entry;

  always_comb begin
    push_entry.job_last = stage2_last;
    push_entry.addr     = stage2_addr;
    push_entry.data     = '0;
    push_entry.data.exp = stage2_exp;
    for (int p = 0; p < NUM_LAYER; p++) begin
      push_entry.data.layer[p].re = round_window(stage2_window[2*p]);
      push_entry.data.layer[p].im = round_window(stage2_window[2*p+1]);
    end
  end

  logic                     fifo_valid;
  logic                     fifo_in_ready;
  logic                     fifo_pop;
  write_t                   head;
  logic   [CreditWidth-1:0] fifo_count;

  zm_fifo #(
      .WIDTH($bits(write_t)),
      .DEPTH(FifoDepth)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage2_valid),
      .in_ready (fifo_in_ready),
      .in_data  (push_entry),
      .out_valid(fifo_valid),
      .out_ready(fifo_pop),
      .out_data (head),
      .count    (fifo_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= CreditWidth'(FifoDepth);
    end else begin
      credit <= credit - CreditWidth'(drain) + CreditWidth'(fifo_pop);
    end
  end

  // --------------------------------------------------------------------------
  // Completion beats in request order
  // --------------------------------------------------------------------------
  logic           order_head_valid;
  mf_done_t       order_head;
  logic           order_pop;
  logic           done_valid;
  mf_done_t       done_data;
  logic           last_ok;
  logic           skip_now;
  logic     [2:0] order_count;

  zm_fifo #(
      .WIDTH($bits(mf_done_t)),
      .DEPTH(4)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_valid),
      .in_ready (order_ready),
      .in_data  (order_data),
      .out_valid(order_head_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // A job's last write waits until its completion beat can be sent
  assign last_ok = order_head_valid && !order_head.skipped && !done_valid;
  assign mf_wr.req = rst_n && fifo_valid && (!head.job_last || last_ok);
  assign fifo_pop = mf_wr.req && mf_wr.gnt;
  assign skip_now = order_head_valid && order_head.skipped && !done_valid;
  assign order_pop = skip_now || (fifo_pop && head.job_last);

  assign mf_wr.write = 1'b1;
  assign mf_wr.addr = head.addr;
  assign mf_wr.wdata = head.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (order_pop) begin
      done_valid <= 1'b1;
    end else if (done.ready) begin
      done_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (order_pop) begin
      done_data <= order_head;
    end
  end

  assign done.valid = rst_n && done_valid;
  assign done.last  = 1'b1;
  assign done.data  = done_data;

  logic unused_status;

  assign unused_status = ^{fifo_in_ready, fifo_count, order_count, mf_wr.rvalid, mf_wr.rdata,
                           group.new_prb};

endmodule
