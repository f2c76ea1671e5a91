// ============================================================================
// zm_mf_fetch.sv : matched filter read sequencing and return queues
// ============================================================================

module zm_mf_fetch #(
    parameter int unsigned NUM_ANT = 64
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   req,
    zm_mem_if.requester slot_rd,
    zm_mem_if.requester exp_rd,
    zm_mem_if.requester chan_rd,

    // Request order for completion beats
    output logic                order_valid,
    input  logic                order_ready,
    output zm_mf_pkg::mf_done_t order_data,

    // Queue heads for the array
    output logic                                               chan_valid,
    output logic                 [zm_gram_pkg::StoreWidth-1:0] chan_data,
    input  logic                                               chan_pop,
    output logic                 [                        3:0] sample_valid,
    output logic                 [   zm_pkg::AxiDataWidth-1:0] sample_data [4],
    input  logic                                               sample_pop,
    output logic                                               exp_valid,
    output logic                 [   zm_pkg::ExpWordWidth-1:0] exp_data,
    input  logic                                               exp_pop,
    output logic                                               group_valid,
    output zm_mf_pkg::mf_group_t                               group_data,
    input  logic                                               group_pop
);

  import zm_pkg::*;
  import zm_gram_pkg::*;
  import zm_mf_pkg::*;

  localparam int unsigned Words = NUM_ANT / RowsPerWord;
  localparam int unsigned WordWidth = $clog2(Words);
  // Deep enough for full rate with up to four cycles of store read latency.
  // A channel word waits in its queue until the sample beats of its group
  // arrive, so its credit returns after the sample latency plus six cycles.
  localparam int unsigned ChanDepth = 16;
  localparam int unsigned SampleDepth = 4;
  localparam int unsigned ExpDepth = 2;
  localparam int unsigned GroupDepth = 4;

  // --------------------------------------------------------------------------
  // Request intake
  // --------------------------------------------------------------------------
  mf_req_t request;
  logic    active;
  logic    accept;
  logic    masked_in;

  assign request            = req.data;
  assign masked_in          = request.symbol_mask[request.symbol];
  assign req.ready          = rst_n && !active && order_ready;
  assign accept             = req.valid && req.ready;

  assign order_valid        = accept;
  assign order_data.skipped = !masked_in;
  assign order_data.symbol  = request.symbol;
  assign order_data.buffer  = request.buffer;
  assign order_data.job_tag = request.job_tag;

  // --------------------------------------------------------------------------
  // Sequencer over groups of four subcarriers
  // --------------------------------------------------------------------------
  logic                             buffer;
  logic        [   SymbolWidth-1:0] symbol;
  logic        [StoreAddrWidth-1:0] chan_base;
  logic        [       ScWidth-1:0] subcarrier;
  logic        [      PrbWidth-1:0] prb;
  logic        [               1:0] third;
  logic        [  GranuleWidth-1:0] granule;
  logic                             wide_granule;
  logic        [              10:0] groups_left;
  logic        [     WordWidth-1:0] word;
  logic signed [               7:0] chan_store_exp;

  logic                             push;
  logic                             group_start;
  logic                             group_end;
  logic                             need_exp;
  logic        [               1:0] element;
  logic        [               3:0] sample_credit_ok;
  logic                             chan_credit_ok;
  logic                             exp_credit_ok;
  logic                             group_room;

  assign element = word[1:0];
  assign group_start = word == '0;
  assign group_end = word == WordWidth'(Words - 1);
  assign need_exp = group_start && third == 2'd0;
  assign push        = active && chan_credit_ok && sample_credit_ok[element]
                    && (!group_start || group_room) && (!need_exp || exp_credit_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (accept && masked_in) begin
      active <= 1'b1;
    end else if (push && group_end && groups_left == 11'd1) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      buffer <= request.buffer;
      symbol <= request.symbol;
      chan_base <= request.buffer ? StoreAddrWidth'(StoreGranules * Words) : '0;
      subcarrier <= ScWidth'(request.prb_start) * ScWidth'(ScPerPrb);
      prb <= request.prb_start;
      third <= 2'd0;
      wide_granule <= request.granule == 4'd12;
      granule <= GranuleWidth'(request.prb_start) * GranuleWidth'(3);
      groups_left <= 11'(request.prb_count) * 11'd3;
      word <= '0;
      chan_store_exp <= request.chan_store_exp;
    end else if (push) begin
      word <= group_end ? '0 : word + 1'b1;
      if (group_end) begin
        subcarrier  <= subcarrier + ScWidth'(RePerGroup);
        groups_left <= groups_left - 1'b1;
        third       <= (third == 2'd2) ? 2'd0 : third + 1'b1;
        if (third == 2'd2) begin
          prb <= prb + 1'b1;
        end
        if (!wide_granule) begin
          granule <= granule + 1'b1;
        end else if (third == 2'd2) begin
          granule <= granule + GranuleWidth'(3);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  slot_row_addr_t                       row;
  slot_beat_addr_t                      sample_addr;
  logic            [StoreAddrWidth-1:0] chan_addr;
  slot_exp_addr_t                       exp_addr;
  mf_group_t                            group_push;

  // A group starts on a multiple of four subcarriers, so its element fills the low bits
  assign row.buffer = buffer;
  assign row.symbol = symbol;
  assign row.subcarrier = subcarrier;
  assign sample_addr.buffer = buffer;
  assign sample_addr.symbol = symbol;
  assign sample_addr.subcarrier = {subcarrier[ScWidth-1:2], element};
  assign sample_addr.group = SampleGroupWidth'(word >> 2);
  assign chan_addr = chan_base + (StoreAddrWidth'(granule) << WordWidth) + StoreAddrWidth'(word);
  assign exp_addr.buffer = buffer;
  assign exp_addr.symbol = symbol;
  assign exp_addr.prb = prb;

  assign group_push.row = row;
  assign group_push.new_prb = third == 2'd0;
  assign group_push.job_last = groups_left == 11'd1;
  assign group_push.chan_store_exp = chan_store_exp;

  // --------------------------------------------------------------------------
  // Read ports, address queue then data queue, with credits
  // --------------------------------------------------------------------------
  logic [$clog2(ChanDepth+1)-1:0]   chan_credit;
  logic [$clog2(SampleDepth+1)-1:0] sample_credit [4];
  logic [$clog2(ExpDepth+1)-1:0]    exp_credit;

  assign chan_credit_ok = chan_credit != '0;
  assign exp_credit_ok  = exp_credit != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_credit <= ($clog2(ChanDepth + 1))'(ChanDepth);
      exp_credit  <= ($clog2(ExpDepth + 1))'(ExpDepth);
      for (int r = 0; r < 4; r++) begin
        sample_credit[r] <= ($clog2(SampleDepth + 1))'(SampleDepth);
      end
    end else begin
      chan_credit <= chan_credit - ($clog2(
          ChanDepth + 1
      ))'(push) + ($clog2(
          ChanDepth + 1
      ))'(chan_pop);
      exp_credit <= exp_credit - ($clog2(
          ExpDepth + 1
      ))'(push && need_exp) + ($clog2(
          ExpDepth + 1
      ))'(exp_pop);
      for (int r = 0; r < 4; r++) begin
        sample_credit[r] <= sample_credit[r] - ($clog2(SampleDepth + 1))
            '(push && element == 2'(r)) + ($clog2(SampleDepth + 1))'(sample_pop);
      end
    end
  end

  for (genvar r = 0; r < 4; r++) begin : g_credit_ok
    assign sample_credit_ok[r] = sample_credit[r] != '0;
  end

  // Channel store
  logic                           chan_addr_valid;
  logic [     StoreAddrWidth-1:0] chan_addr_head;
  logic                           unused_chan_ready;
  logic [$clog2(ChanDepth+1)-1:0] unused_chan_count [2];
  logic                           chan_data_room;

  zm_fifo #(
      .WIDTH(StoreAddrWidth),
      .DEPTH(ChanDepth)
  ) u_chan_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_chan_ready),
      .in_data  (chan_addr),
      .out_valid(chan_addr_valid),
      .out_ready(chan_rd.gnt),
      .out_data (chan_addr_head),
      .count    (unused_chan_count[0])
  );

  assign chan_rd.req   = rst_n && chan_addr_valid;
  assign chan_rd.write = 1'b0;
  assign chan_rd.addr  = chan_addr_head;
  assign chan_rd.wdata = '0;

  zm_fifo #(
      .WIDTH(StoreWidth),
      .DEPTH(ChanDepth)
  ) u_chan_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chan_rd.rvalid),
      .in_ready (chan_data_room),
      .in_data  (chan_rd.rdata),
      .out_valid(chan_valid),
      .out_ready(chan_pop),
      .out_data (chan_data),
      .count    (unused_chan_count[1])
  );

  // Slot store samples, returned in issue order and dealt to four queues
  localparam int unsigned SampleAddrDepth = 4 * SampleDepth;

  logic                                            sample_addr_valid;
  slot_beat_addr_t                                 sample_addr_head;
  logic            [                          1:0] return_element;
  logic                                            unused_sample_ready;
  logic            [$clog2(SampleAddrDepth+1)-1:0] unused_sample_count;
  logic            [                          3:0] sample_data_room;
  logic            [    $clog2(SampleDepth+1)-1:0] unused_sample_data_count[4];

  zm_fifo #(
      .WIDTH(SlotBeatAddrWidth),
      .DEPTH(SampleAddrDepth)
  ) u_sample_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_sample_ready),
      .in_data  (sample_addr),
      .out_valid(sample_addr_valid),
      .out_ready(slot_rd.gnt),
      .out_data (sample_addr_head),
      .count    (unused_sample_count)
  );

  assign slot_rd.req   = rst_n && sample_addr_valid;
  assign slot_rd.write = 1'b0;
  assign slot_rd.addr  = sample_addr_head;
  assign slot_rd.wdata = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      return_element <= 2'd0;
    end else if (slot_rd.rvalid) begin
      return_element <= return_element + 1'b1;
    end
  end

  for (genvar r = 0; r < 4; r++) begin : g_sample
    zm_fifo #(
        .WIDTH(AxiDataWidth),
        .DEPTH(SampleDepth)
    ) u_sample_data (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slot_rd.rvalid && return_element == 2'(r)),
        .in_ready (sample_data_room[r]),
        .in_data  (slot_rd.rdata),
        .out_valid(sample_valid[r]),
        .out_ready(sample_pop),
        .out_data (sample_data[r]),
        .count    (unused_sample_data_count[r])
    );
  end

  // Exponent store
  logic                                    exp_addr_valid;
  slot_exp_addr_t                          exp_addr_head;
  logic                                    unused_exp_ready;
  logic                                    exp_data_room;
  logic           [$clog2(ExpDepth+1)-1:0] unused_exp_count [2];

  zm_fifo #(
      .WIDTH(SlotExpAddrWidth),
      .DEPTH(ExpDepth)
  ) u_exp_addr (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && need_exp),
      .in_ready (unused_exp_ready),
      .in_data  (exp_addr),
      .out_valid(exp_addr_valid),
      .out_ready(exp_rd.gnt),
      .out_data (exp_addr_head),
      .count    (unused_exp_count[0])
  );

  assign exp_rd.req   = rst_n && exp_addr_valid;
  assign exp_rd.write = 1'b0;
  assign exp_rd.addr  = exp_addr_head;
  assign exp_rd.wdata = '0;

  zm_fifo #(
      .WIDTH(ExpWordWidth),
      .DEPTH(ExpDepth)
  ) u_exp_data (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_rd.rvalid),
      .in_ready (exp_data_room),
      .in_data  (exp_rd.rdata),
      .out_valid(exp_valid),
      .out_ready(exp_pop),
      .out_data (exp_data),
      .count    (unused_exp_count[1])
  );

  // Group descriptors
  logic [$clog2(GroupDepth+1)-1:0] group_count;

  zm_fifo #(
      .WIDTH($bits(mf_group_t)),
      .DEPTH(GroupDepth)
  ) u_group (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push && group_start),
      .in_ready (group_room),
      .in_data  (group_push),
      .out_valid(group_valid),
      .out_ready(group_pop),
      .out_data (group_data),
      .count    (group_count)
  );

  logic unused_status;

  assign unused_status = ^{unused_chan_ready, unused_chan_count[0], unused_chan_count[1],
                           chan_data_room, unused_sample_ready, unused_sample_count,
                           sample_data_room, unused_exp_ready, exp_data_room,
                           unused_exp_count[0], unused_exp_count[1], group_count,
                           unused_sample_data_count[0], unused_sample_data_count[1],
                           unused_sample_data_count[2], unused_sample_data_count[3]};

endmodule
