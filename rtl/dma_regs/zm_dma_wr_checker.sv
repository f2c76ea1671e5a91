// ============================================================================
// zm_dma_wr_checker.sv : write manager protocol checks
// ============================================================================

module zm_dma_wr_checker
  import zm_pkg::*;
  import zm_dma_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [AxiAddrWidth-1:0] m_axi_awaddr,
    input logic [             7:0] m_axi_awlen,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [AxiDataWidth-1:0] m_axi_wdata,
    input logic [AxiStrbWidth-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready
);

  // ==========================================================================
  // Handshake stability
  // ==========================================================================
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ));

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> (m_axi_awaddr[5:0] == '0) && (m_axi_awlen < 8'(MaxBurstBeats))
                      && ({1'b0, m_axi_awaddr[11:0]} + {m_axi_awlen[6:0], 6'd0} < 13'h1000));

  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // ==========================================================================
  // Burst accounting
  // ==========================================================================
  // W may run ahead of the AW handshake, so lengths are queued when an AW is
  // first presented. WLAST must close every burst after exactly AWLEN + 1
  // beats, and a B is taken only once both the AW and all data are through.
  int unsigned aw_lens   [$];
  int unsigned w_beat;
  int unsigned w_done;
  int unsigned aw_taken;
  int unsigned b_taken;
  logic        aw_held_q;

  // Scoreboard state is updated step by step within the cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_beat    = 0;
      w_done    = 0;
      aw_taken  = 0;
      b_taken   = 0;
      aw_held_q = 1'b0;
    end else begin
      if (m_axi_awvalid && !aw_held_q) begin
        aw_lens.push_back(int'(m_axi_awlen) + 1);
      end
      aw_held_q = m_axi_awvalid && !m_axi_awready;
      if (m_axi_awvalid && m_axi_awready) begin
        aw_taken = aw_taken + 1;
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_after_aw :
        assert (aw_lens.size() != 0)
        else $error("W beat with no burst presented");
        w_beat = w_beat + 1;
        if (aw_lens.size() != 0) begin
          w_last_place :
          assert (m_axi_wlast == (w_beat == aw_lens[0]))
          else $error("WLAST misplaced");
          if (m_axi_wlast) begin
            void'(aw_lens.pop_front());
            w_beat = 0;
            w_done = w_done + 1;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_after_data :
        assert ((b_taken < aw_taken) && (b_taken < w_done))
        else $error("B taken before its burst was complete");
        b_taken = b_taken + 1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind zm_dma_wr_mgr zm_dma_wr_checker u_wr_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
