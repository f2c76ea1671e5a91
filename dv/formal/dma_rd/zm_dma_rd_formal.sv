// ============================================================================
// zm_dma_rd_formal.sv : reorder buffer order and latency proof harness
// ============================================================================

module zm_dma_rd_formal
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter bit PROGRESS = 1'b1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [NumRdClients-1:0] req_valid,
    input logic [NumRdClients-1:0] data_ready,
    input logic [             2:0] length_pick,
    input logic                    m_axi_arready,
    input logic                    r_valid_pick,
    input logic [   SlotWidth-1:0] r_slot_pick
);

  // Data carries the low bits of the beat address, so every beat of a
  // client has its own value until the address wraps
  localparam int unsigned CountWidth = 4;
  localparam int unsigned LengthCount = 4;
  // Fairness of the environment, in cycles
  localparam int unsigned MaxArStall = 2;
  localparam int unsigned MaxRWait = 6;
  localparam int unsigned MaxReadyStall = 2;
  localparam int unsigned ProgressLimit = 40;

  typedef logic [CountWidth-1:0] count_t;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic     [NumRdClients-1:0] req_ready;
  rd_req_t                     req_data        [NumRdClients];
  logic     [NumRdClients-1:0] data_valid;
  rd_data_t                    data_data       [NumRdClients];
  logic     [NumRdClients-1:0] data_last;
  logic                        idle;
  logic                        drained;
  logic                        err_valid;
  axi_err_t                    err_info;

  logic                        m_axi_arvalid;
  logic     [  AxiIdWidth-1:0] m_axi_arid;
  logic     [AxiAddrWidth-1:0] m_axi_araddr;
  logic     [             7:0] m_axi_arlen;
  logic     [             2:0] m_axi_arsize;
  logic     [             1:0] m_axi_arburst;
  logic     [             3:0] m_axi_arcache;
  logic     [             2:0] m_axi_arprot;
  logic                        m_axi_rvalid;
  logic                        m_axi_rready;
  logic     [  AxiIdWidth-1:0] m_axi_rid;
  logic     [AxiDataWidth-1:0] m_axi_rdata;
  logic     [             1:0] m_axi_rresp;
  logic                        m_axi_rlast;

  zm_dma_rd_mgr dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req_data     (req_data),
      .data_valid   (data_valid),
      .data_ready   (data_ready),
      .data_data    (data_data),
      .data_last    (data_last),
      .block        (1'b0),
      .idle         (idle),
      .drained      (drained),
      .err_valid    (err_valid),
      .err_info     (err_info),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // ==========================================================================
  // Reset once, at the start
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Request lengths
  // ==========================================================================
  // Request n of every client has length_table_q[n mod 4] + 1 beats, picked
  // freely in the reset cycle, so the expected end of each request is known
  // without a queue
  logic [2:0] length_table_q[LengthCount];

  always_ff @(posedge clk) begin
    if (!started_q) begin
      for (int i = 0; i < LengthCount; i++) begin
        length_table_q[i] <= length_pick + 3'(i);
      end
    end
  end

  // ==========================================================================
  // Clients
  // ==========================================================================
  count_t           next_beat_q     [NumRdClients];
  count_t           next_request_q  [NumRdClients];
  count_t           expect_beat_q   [NumRdClients];
  count_t           expect_request_q[NumRdClients];
  logic   [    2:0] expect_place_q  [NumRdClients];
  logic   [    6:0] owed_q          [NumRdClients];
  logic   [    5:0] silent_q        [NumRdClients];
  logic   [    1:0] ready_stall_q   [NumRdClients];

  for (genvar c = 0; c < NumRdClients; c++) begin : g_client
    logic       accept;
    logic       take;
    logic [2:0] expect_length;

    assign req_data[c].addr  = AxiAddrWidth'({next_beat_q[c], 6'd0});
    assign req_data[c].beats = 8'(length_table_q[next_request_q[c][1:0]]) + 8'd1;
    assign req_data[c].tag   = TagWidth'(next_request_q[c]);

    assign accept            = req_valid[c] && req_ready[c];
    assign take              = data_valid[c] && data_ready[c];
    assign expect_length     = length_table_q[expect_request_q[c][1:0]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        next_beat_q[c]      <= '0;
        next_request_q[c]   <= '0;
        expect_beat_q[c]    <= '0;
        expect_request_q[c] <= '0;
        expect_place_q[c]   <= '0;
        owed_q[c]           <= '0;
        silent_q[c]         <= '0;
        ready_stall_q[c]    <= '0;
      end else begin
        if (accept) begin
          next_beat_q[c]    <= next_beat_q[c] + count_t'(req_data[c].beats);
          next_request_q[c] <= next_request_q[c] + 1'b1;
        end
        owed_q[c] <= owed_q[c] + (accept ? 7'(req_data[c].beats) : 7'd0) - 7'(take);
        if (take) begin
          expect_beat_q[c] <= expect_beat_q[c] + 1'b1;
          if (expect_place_q[c] == expect_length) begin
            expect_place_q[c]   <= '0;
            expect_request_q[c] <= expect_request_q[c] + 1'b1;
          end else begin
            expect_place_q[c] <= expect_place_q[c] + 1'b1;
          end
        end
        silent_q[c]      <= (take || (owed_q[c] == '0)) ? '0 : silent_q[c] + 1'b1;
        ready_stall_q[c] <= (data_valid[c] && !data_ready[c]) ? ready_stall_q[c] + 1'b1 : '0;
      end
    end

    // A client takes a waiting beat within MaxReadyStall cycles
    always_comb begin
      assume (32'(ready_stall_q[c]) < MaxReadyStall || !data_valid[c] || data_ready[c]);
    end

    // Beats in request order, none lost or repeated
    always_ff @(posedge clk) begin
      if (rst_n && take) begin
        beat_owed : assert (owed_q[c] != '0);
        beat_data : assert (count_t'(data_data[c].data) == expect_beat_q[c]);
        beat_tag : assert (count_t'(data_data[c].tag) == expect_request_q[c]);
        beat_last : assert (data_last[c] == (expect_place_q[c] == expect_length));
        beat_error : assert (!data_data[c].error);
      end
      if (rst_n && PROGRESS) begin
        beat_progress : assert (32'(silent_q[c]) < ProgressLimit);
      end
    end
  end

  // ==========================================================================
  // AXI subordinate
  // ==========================================================================
  // Every slot ID holds at most one burst. Beats of different bursts come
  // in any order and interleave, and every burst gets a beat within
  // MaxRWait cycles.
  logic   [ RobSlots-1:0] burst_busy_q;
  count_t                 burst_beat_q [RobSlots];
  logic   [          3:0] burst_left_q [RobSlots];
  logic   [          2:0] burst_wait_q [RobSlots];
  logic   [          1:0] ar_stall_q;
  logic                   ar_take;

  assign ar_take      = m_axi_arvalid && m_axi_arready;
  assign m_axi_rvalid = r_valid_pick && burst_busy_q[r_slot_pick];
  assign m_axi_rid    = AxiIdWidth'(r_slot_pick);
  assign m_axi_rdata  = AxiDataWidth'(burst_beat_q[r_slot_pick]);
  assign m_axi_rresp  = 2'b00;
  assign m_axi_rlast  = (burst_left_q[r_slot_pick] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_busy_q <= '0;
      ar_stall_q   <= '0;
      for (int s = 0; s < RobSlots; s++) begin
        burst_wait_q[s] <= '0;
      end
    end else begin
      ar_stall_q <= (m_axi_arvalid && !m_axi_arready) ? ar_stall_q + 1'b1 : '0;
      for (int s = 0; s < RobSlots; s++) begin
        if (m_axi_rvalid && (r_slot_pick == SlotWidth'(s))) begin
          burst_beat_q[s] <= burst_beat_q[s] + 1'b1;
          burst_left_q[s] <= burst_left_q[s] - 1'b1;
          burst_wait_q[s] <= '0;
          if (m_axi_rlast) begin
            burst_busy_q[s] <= 1'b0;
          end
        end else if (burst_busy_q[s]) begin
          burst_wait_q[s] <= burst_wait_q[s] + 1'b1;
        end
        if (ar_take && (m_axi_arid == AxiIdWidth'(s))) begin
          burst_busy_q[s] <= 1'b1;
          burst_beat_q[s] <= count_t'(m_axi_araddr[6+:CountWidth]);
          burst_left_q[s] <= m_axi_arlen[3:0];
          burst_wait_q[s] <= '0;
        end
      end
    end
  end

  always_comb begin
    assume (32'(ar_stall_q) < MaxArStall || !m_axi_arvalid || m_axi_arready);
    for (int s = 0; s < RobSlots; s++) begin
      assume (32'(burst_wait_q[s]) < MaxRWait || !burst_busy_q[s] || m_axi_rvalid && (r_slot_pick == SlotWidth'(s)));
    end
  end

  // ==========================================================================
  // Manager side of AXI
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n) begin
      ar_rready : assert (m_axi_rready);
      if (m_axi_arvalid) begin
        ar_id_free : assert ((m_axi_arid < AxiIdWidth'(RobSlots)) && !burst_busy_q[m_axi_arid[SlotWidth-1:0]]);
        ar_length : assert (m_axi_arlen < 8'(MaxBurstBeats));
      end
    end
  end

  logic unused_formal;
  assign unused_formal = ^{idle, drained, err_valid, err_info, m_axi_arsize, m_axi_arburst,
                           m_axi_arcache, m_axi_arprot};

endmodule
