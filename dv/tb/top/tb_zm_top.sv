// ============================================================================
// tb_zm_top.sv : top-level testbench of the engine
// ============================================================================

module tb_zm_top
  import zm_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
);

  localparam int unsigned HalfPeriod = 1017;

  // --------------------------------------------------------------------------
  // Clock, reset and watchdog
  // --------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  longint unsigned cycle;
  longint unsigned max_cycles;
  int unsigned     failures;

  longint unsigned progress_cycles;

  initial begin
    cycle           = 0;
    failures        = 0;
    max_cycles      = 200_000;
    progress_cycles = 0;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("progress=%d", progress_cycles));
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
    if (progress_cycles != 0 && cycle % progress_cycles == 0) begin
      $display("progress: cycle %0d, antenna beats %0d, LLR beats %0d", cycle,
               ul_source.beats_sent, llr_sink.beats_received);
      $fflush();
    end
  end

  function automatic void fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    failures++;
  endfunction

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------
  logic                     s_axis_ul_tvalid;
  logic                     s_axis_ul_tready;
  logic [    AxisWidth-1:0] s_axis_ul_tdata;
  logic                     s_axis_ul_tlast;
  logic [  UlUserWidth-1:0] s_axis_ul_tuser;

  logic                     m_axis_llr_tvalid;
  logic                     m_axis_llr_tready;
  logic [    AxisWidth-1:0] m_axis_llr_tdata;
  logic                     m_axis_llr_tlast;
  logic [AxisKeepWidth-1:0] m_axis_llr_tkeep;
  logic [ LlrUserWidth-1:0] m_axis_llr_tuser;

  logic                     s_axis_dl_tvalid;
  logic                     s_axis_dl_tready;
  logic [    AxisWidth-1:0] s_axis_dl_tdata;
  logic                     s_axis_dl_tlast;
  logic [  DlUserWidth-1:0] s_axis_dl_tuser;

  logic                     m_axis_dliq_tvalid;
  logic                     m_axis_dliq_tready;
  logic [    AxisWidth-1:0] m_axis_dliq_tdata;
  logic                     m_axis_dliq_tlast;
  logic [DliqUserWidth-1:0] m_axis_dliq_tuser;

  logic                     m_axi_awvalid;
  logic                     m_axi_awready;
  logic [   AxiIdWidth-1:0] m_axi_awid;
  logic [ AxiAddrWidth-1:0] m_axi_awaddr;
  logic [              7:0] m_axi_awlen;
  logic [              2:0] m_axi_awsize;
  logic [              1:0] m_axi_awburst;
  logic [              3:0] m_axi_awcache;
  logic [              2:0] m_axi_awprot;
  logic                     m_axi_wvalid;
  logic                     m_axi_wready;
  logic [ AxiDataWidth-1:0] m_axi_wdata;
  logic [ AxiStrbWidth-1:0] m_axi_wstrb;
  logic                     m_axi_wlast;
  logic                     m_axi_bvalid;
  logic                     m_axi_bready;
  logic [   AxiIdWidth-1:0] m_axi_bid;
  logic [              1:0] m_axi_bresp;
  logic                     m_axi_arvalid;
  logic                     m_axi_arready;
  logic [   AxiIdWidth-1:0] m_axi_arid;
  logic [ AxiAddrWidth-1:0] m_axi_araddr;
  logic [              7:0] m_axi_arlen;
  logic [              2:0] m_axi_arsize;
  logic [              1:0] m_axi_arburst;
  logic [              3:0] m_axi_arcache;
  logic [              2:0] m_axi_arprot;
  logic                     m_axi_rvalid;
  logic                     m_axi_rready;
  logic [   AxiIdWidth-1:0] m_axi_rid;
  logic [ AxiDataWidth-1:0] m_axi_rdata;
  logic [              1:0] m_axi_rresp;
  logic                     m_axi_rlast;

  logic                     apb_psel;
  logic                     apb_penable;
  logic                     apb_pwrite;
  logic [ ApbAddrWidth-1:0] apb_paddr;
  logic [ ApbDataWidth-1:0] apb_pwdata;
  logic [              3:0] apb_pstrb;
  logic [              2:0] apb_pprot;
  logic                     apb_pready;
  logic [ ApbDataWidth-1:0] apb_prdata;
  logic                     apb_pslverr;

  logic                     irq;

  zm_top #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_ul_tvalid  (s_axis_ul_tvalid),
      .s_axis_ul_tready  (s_axis_ul_tready),
      .s_axis_ul_tdata   (s_axis_ul_tdata),
      .s_axis_ul_tlast   (s_axis_ul_tlast),
      .s_axis_ul_tuser   (s_axis_ul_tuser),
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .s_axis_dl_tvalid  (s_axis_dl_tvalid),
      .s_axis_dl_tready  (s_axis_dl_tready),
      .s_axis_dl_tdata   (s_axis_dl_tdata),
      .s_axis_dl_tlast   (s_axis_dl_tlast),
      .s_axis_dl_tuser   (s_axis_dl_tuser),
      .m_axis_dliq_tvalid(m_axis_dliq_tvalid),
      .m_axis_dliq_tready(m_axis_dliq_tready),
      .m_axis_dliq_tdata (m_axis_dliq_tdata),
      .m_axis_dliq_tlast (m_axis_dliq_tlast),
      .m_axis_dliq_tuser (m_axis_dliq_tuser),
      .m_axi_awvalid     (m_axi_awvalid),
      .m_axi_awready     (m_axi_awready),
      .m_axi_awid        (m_axi_awid),
      .m_axi_awaddr      (m_axi_awaddr),
      .m_axi_awlen       (m_axi_awlen),
      .m_axi_awsize      (m_axi_awsize),
      .m_axi_awburst     (m_axi_awburst),
      .m_axi_awcache     (m_axi_awcache),
      .m_axi_awprot      (m_axi_awprot),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_bvalid      (m_axi_bvalid),
      .m_axi_bready      (m_axi_bready),
      .m_axi_bid         (m_axi_bid),
      .m_axi_bresp       (m_axi_bresp),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_pready        (apb_pready),
      .apb_prdata        (apb_prdata),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq)
  );

  // --------------------------------------------------------------------------
  // Bus-functional models
  // --------------------------------------------------------------------------
  // The input streams of the engine carry no TKEEP
  logic [AxisKeepWidth-1:0] ul_keep_unused;
  logic [AxisKeepWidth-1:0] dl_keep_unused;

  zm_axis_source #(
      .DATA_WIDTH (AxisWidth),
      .USER_WIDTH (UlUserWidth),
      .GAP_PLUSARG("ul_gap")
  ) ul_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_ul_tvalid),
      .tready(s_axis_ul_tready),
      .tdata (s_axis_ul_tdata),
      .tkeep (ul_keep_unused),
      .tlast (s_axis_ul_tlast),
      .tuser (s_axis_ul_tuser)
  );

  zm_axis_sink #(
      .DATA_WIDTH   (AxisWidth),
      .USER_WIDTH   (LlrUserWidth),
      .STALL_PLUSARG("llr_stall")
  ) llr_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  zm_axis_source #(
      .DATA_WIDTH (AxisWidth),
      .USER_WIDTH (DlUserWidth),
      .GAP_PLUSARG("dl_gap")
  ) dl_source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_dl_tvalid),
      .tready(s_axis_dl_tready),
      .tdata (s_axis_dl_tdata),
      .tkeep (dl_keep_unused),
      .tlast (s_axis_dl_tlast),
      .tuser (s_axis_dl_tuser)
  );

  zm_axis_sink #(
      .DATA_WIDTH   (AxisWidth),
      .USER_WIDTH   (DliqUserWidth),
      .STALL_PLUSARG("dliq_stall")
  ) dliq_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_dliq_tvalid),
      .tready(m_axis_dliq_tready),
      .tdata (m_axis_dliq_tdata),
      .tkeep ('1),
      .tlast (m_axis_dliq_tlast),
      .tuser (m_axis_dliq_tuser)
  );

  zm_axi_mem #(
      .ADDR_WIDTH(AxiAddrWidth),
      .DATA_WIDTH(AxiDataWidth),
      .ID_WIDTH  (AxiIdWidth)
  ) memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  zm_apb_manager #(
      .ADDR_WIDTH(ApbAddrWidth),
      .DATA_WIDTH(ApbDataWidth)
  ) apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .pready (apb_pready),
      .prdata (apb_prdata),
      .pslverr(apb_pslverr)
  );

  // --------------------------------------------------------------------------
  // AXI request attributes
  // --------------------------------------------------------------------------
  ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd15
                      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000)
  else $error("AR attributes differ from the interface specification");

  aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awlen <= 8'd15
                      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000)
  else $error("AW attributes differ from the interface specification");

  // --------------------------------------------------------------------------
  // AXI reads issued and APB timing
  // --------------------------------------------------------------------------
  // Every register transfer has zero wait states, except one wait state when
  // its setup phase fell in reset, and PSLVERR is never set.
  longint unsigned axi_reads;
  int unsigned     apb_wait;
  logic            apb_setup_in_reset;
  logic            apb_timing_reported;

  initial begin
    axi_reads           = 0;
    apb_wait            = 0;
    apb_setup_in_reset  = 1'b0;
    apb_timing_reported = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) axi_reads <= axi_reads + 1;

    if (apb_psel && !apb_penable) begin
      apb_setup_in_reset <= !rst_n;
      apb_wait           <= 0;
    end else if (rst_n && apb_psel && apb_penable && !apb_pready) begin
      apb_wait <= apb_wait + 1;
      if (apb_wait >= (apb_setup_in_reset ? 1 : 0) && !apb_timing_reported) begin
        fail("APB wait state outside the reset exception");
        apb_timing_reported <= 1'b1;
      end
    end

    if (rst_n && apb_psel && apb_penable && apb_pready && apb_pslverr) fail("PSLVERR set");
  end

  // --------------------------------------------------------------------------
  // Ports in reset
  // --------------------------------------------------------------------------
  // The reset is synchronous, so the ports are checked from the second rising
  // edge of a reset on. The first edge is the one that applies it.
  int unsigned reset_edges;
  longint unsigned reset_cycles_checked;

  initial begin
    reset_edges          = 0;
    reset_cycles_checked = 0;
  end

  always @(posedge clk) begin
    if (!rst_n && reset_edges >= 1) begin
      reset_cycles_checked <= reset_cycles_checked + 1;
      if (s_axis_ul_tready) fail("s_axis_ul_tready high in reset");
      if (s_axis_dl_tready) fail("s_axis_dl_tready high in reset");
      if (apb_pready) fail("apb_pready high in reset");
      if (m_axis_llr_tvalid) fail("m_axis_llr_tvalid high in reset");
      if (m_axis_dliq_tvalid) fail("m_axis_dliq_tvalid high in reset");
      if (m_axi_arvalid) fail("m_axi_arvalid high in reset");
      if (m_axi_awvalid) fail("m_axi_awvalid high in reset");
      if (m_axi_wvalid) fail("m_axi_wvalid high in reset");
      if (m_axi_rready) fail("m_axi_rready high in reset");
      if (m_axi_bready) fail("m_axi_bready high in reset");
      if (irq) fail("irq high in reset");
    end
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  task automatic apply_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Scheduler trace
  // --------------------------------------------------------------------------
  // +trace_stats prints every weight job, weight figure, abort and record
  // handed between the scheduler and the equalizer
  logic trace_stats = 1'b0;

  initial trace_stats = $test$plusargs("trace_stats");

  always @(posedge clk) begin
    if (trace_stats && rst_n) begin
      if (dut.weight_job.valid && dut.weight_job.ready)
        $display(
            "trace: cycle %0d weight_job tag %0d buffer %0d pass %0d layers %0d granule %0d prb %0d+%0d",
            cycle,
            dut.weight_job.data.tag,
            dut.weight_job.data.buffer,
            dut.weight_job.data.pass,
            dut.weight_job.data.num_layers,
            dut.weight_job.data.granule,
            dut.weight_job.data.prb_start,
            dut.weight_job.data.prb_count
        );
      if (dut.fb_weight_job.valid && dut.fb_weight_job.ready)
        $display(
            "trace: cycle %0d fb_weight_job tag %0d buffer %0d pass %0d layers %0d granule %0d prb %0d+%0d",
            cycle,
            dut.fb_weight_job.data.tag,
            dut.fb_weight_job.data.buffer,
            dut.fb_weight_job.data.pass,
            dut.fb_weight_job.data.num_layers,
            dut.fb_weight_job.data.granule,
            dut.fb_weight_job.data.prb_start,
            dut.fb_weight_job.data.prb_count
        );
      if (dut.weight_stats.valid && dut.weight_stats.ready)
        $display(
            "trace: cycle %0d weight_stats tag %0d buffer %0d pass %0d kappa %h",
            cycle,
            dut.weight_stats.data.tag,
            dut.weight_stats.data.buffer,
            dut.weight_stats.data.pass,
            dut.weight_stats.data.kappa
        );
      if (dut.fb_weight_stats.valid && dut.fb_weight_stats.ready)
        $display(
            "trace: cycle %0d fb_weight_stats tag %0d buffer %0d pass %0d kappa %h",
            cycle,
            dut.fb_weight_stats.data.tag,
            dut.fb_weight_stats.data.buffer,
            dut.fb_weight_stats.data.pass,
            dut.fb_weight_stats.data.kappa
        );
      if (dut.u_sched.stats_write)
        $display(
            "trace: cycle %0d stats_write job %0d kappa %h",
            cycle,
            dut.u_sched.stats_write_job,
            dut.u_sched.stats_data.kappa
        );
      if (dut.abort_tag_valid || dut.abort_all)
        $display("trace: cycle %0d abort tag %0d all %0d", cycle, dut.abort_tag, dut.abort_all);
      if (dut.u_sched.done_take)
        $display(
            "trace: cycle %0d record job %0d tag %0d status %0d has_stats %0d",
            cycle,
            dut.u_sched.done_job,
            dut.u_sched.job_tag[dut.u_sched.done_job],
            dut.u_sched.job_status[dut.u_sched.done_job],
            dut.u_sched.job_has_stats[dut.u_sched.done_job]
        );
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "tb_zm_top_registers.svh"
  `include "tb_zm_top_tests.svh"
  `include "tb_zm_top_case.svh"
  `include "tb_zm_top_downlink.svh"
  `include "tb_zm_top_measure.svh"
  `include "tb_zm_top_reset.svh"
  `include "tb_zm_top_corner.svh"
  `include "tb_zm_top_share.svh"
  `include "tb_zm_top_paced.svh"
  `include "tb_zm_top_queue.svh"
  `include "tb_zm_top_steps.svh"
  `include "tb_zm_top_pause.svh"
  `include "tb_zm_top_dlclose.svh"

  initial begin
    string test;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "reset";
    $display("tb_zm_top: test %s, NUM_ANT %0d, NUM_LAYER %0d", test, NUM_ANT, NUM_LAYER);

    case (test)
      "reset":     test_reset();
      "registers": test_registers();
      "apb_reset": test_apb_reset();
      "reset_stream": test_reset_stream();
      "case": test_case();
      "measure": test_measure();
      "reset_feedback": test_reset_feedback();
      "reset_backpressure": test_reset_backpressure();
      "dl_share": test_dl_share();
      "dl_burst_feedback": test_dl_burst_feedback();
      "paced_case": test_paced_case();
      "dl_flush_open": test_dl_flush_open();
      "ul_flush_reads": test_ul_flush_reads();
      "reset_between_edges": test_reset_between_edges();
      "dl_abort_all_queue": test_dl_abort_all_queue();
      "steps": test_steps();
      "dl_abort_last_open": test_dl_abort_last_open();
      "dl_abort_mid": test_dl_abort_mid();
      default:     fail($sformatf("unknown test %s", test));
    endcase

    repeat (4) @(posedge clk);
    failures += apb.errors + memory.protocol_errors + ul_source.file_errors;
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
