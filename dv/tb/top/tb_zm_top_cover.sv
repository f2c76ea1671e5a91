// ============================================================================
// tb_zm_top_cover.sv : cover points of the engine top level
// ============================================================================

module tb_zm_top_cover
  import zm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    s_axis_ul_tvalid,
    input logic                    s_axis_ul_tready,
    input logic                    m_axis_llr_tvalid,
    input logic                    m_axis_llr_tready,
    input logic [LlrUserWidth-1:0] m_axis_llr_tuser,
    input logic                    s_axis_dl_tvalid,
    input logic                    s_axis_dl_tready,
    input logic                    m_axis_dliq_tvalid,
    input logic                    m_axis_dliq_tready,

    input logic apb_psel,
    input logic apb_penable,
    input logic job_ring_halted,

    input logic     cpl_valid,
    input logic     cpl_ready,
    input cpl_rec_t cpl_record,

    input logic                       desc_valid,
    input logic                       desc_ready,
    input status_e                    desc_status,
    input logic [zm_dma_pkg::DescBits-1:0] desc_bits,

    input logic inv_result_valid,
    input logic inv_result_ready,
    input logic inv_result_fallback
);

  // --------------------------------------------------------------------------
  // Stream stalls
  // --------------------------------------------------------------------------
  stall_ul_samples :
  cover property (@(posedge clk) rst_n && s_axis_ul_tvalid && !s_axis_ul_tready);

  stall_llr :
  cover property (@(posedge clk) rst_n && m_axis_llr_tvalid && !m_axis_llr_tready);

  stall_dl_symbols :
  cover property (@(posedge clk) rst_n && s_axis_dl_tvalid && !s_axis_dl_tready);

  stall_dl_samples :
  cover property (@(posedge clk) rst_n && m_axis_dliq_tvalid && !m_axis_dliq_tready);

  // --------------------------------------------------------------------------
  // Reset in an APB transfer, job ring resumed
  // --------------------------------------------------------------------------
  reset_in_apb_setup :
  cover property (@(posedge clk) !rst_n && apb_psel && !apb_penable);

  reset_in_apb_access :
  cover property (@(posedge clk) !rst_n && apb_psel && apb_penable);

  logic job_ring_halted_q;

  always @(posedge clk) job_ring_halted_q <= rst_n && job_ring_halted;

  job_ring_resumed :
  cover property (@(posedge clk) rst_n && job_ring_halted_q && !job_ring_halted);

  // --------------------------------------------------------------------------
  // LLR erasure blocks
  // --------------------------------------------------------------------------
  llr_user_t llr_user;
  logic      llr_beat;

  assign llr_user = llr_user_t'(m_axis_llr_tuser);
  assign llr_beat = rst_n && m_axis_llr_tvalid && m_axis_llr_tready;

  erasure_with_error :
  cover property (@(posedge clk) llr_beat && llr_user.erasure && llr_user.error);

  erasure_without_error :
  cover property (@(posedge clk) llr_beat && llr_user.erasure && !llr_user.error);

  // --------------------------------------------------------------------------
  // Neumann fallback
  // --------------------------------------------------------------------------
  neumann_fallback :
  cover property (@(posedge clk) rst_n && inv_result_valid && inv_result_ready
                                 && inv_result_fallback);

  // --------------------------------------------------------------------------
  // Completion status codes
  // --------------------------------------------------------------------------
  covergroup completion_status_cg with function sample (status_e status);
    status : coverpoint status {
      bins ok           = {ST_OK};
      bins aborted      = {ST_ABORTED};
      bins slot_missing = {ST_SLOT_MISSING};
      bins input_error  = {ST_INPUT_ERROR};
      bins axi_error    = {ST_AXI_ERROR};
      bins rej_type     = {ST_REJ_TYPE};
      bins rej_prb      = {ST_REJ_PRB};
      bins rej_layers   = {ST_REJ_LAYERS};
      bins rej_passes   = {ST_REJ_PASSES};
      bins rej_granule  = {ST_REJ_GRANULE};
      bins rej_mod      = {ST_REJ_MOD};
      bins rej_overlap  = {ST_REJ_OVERLAP};
      bins rej_last     = {ST_REJ_LAST};
      bins rej_jobs     = {ST_REJ_JOB_COUNT};
      bins rej_dup      = {ST_REJ_DUPLICATE};
      bins rej_factors  = {ST_REJ_FACTORS};
      bins rej_done     = {ST_REJ_SLOT_DONE};
    }
  endgroup

  completion_status_cg completion_status = new();

  always @(posedge clk) begin
    if (rst_n && cpl_valid && cpl_ready) completion_status.sample(cpl_record.status);
  end

  // --------------------------------------------------------------------------
  // Waveform, modulation and DFT size class of taken job descriptors
  // --------------------------------------------------------------------------
  // A size class is the set of odd factors of prb_count, 2^a 3^b 5^c
  typedef enum logic [1:0] {
    SIZE_TWO   = 2'd0,
    SIZE_THREE = 2'd1,
    SIZE_FIVE  = 2'd2,
    SIZE_BOTH  = 2'd3
  } size_class_e;

  // A job kind is the modulation, plus DftsKind on a DFT-spread job
  localparam int unsigned DftsKind = 16;

  covergroup job_modulation_cg with function sample (int unsigned kind);
    kind : coverpoint kind {
      bins ofdm_qpsk   = {MOD_QPSK};
      bins ofdm_qam16  = {MOD_QAM16};
      bins ofdm_qam64  = {MOD_QAM64};
      bins ofdm_qam256 = {MOD_QAM256};
      bins dfts_qpsk   = {DftsKind + MOD_QPSK};
      bins dfts_qam16  = {DftsKind + MOD_QAM16};
      bins dfts_qam64  = {DftsKind + MOD_QAM64};
      bins dfts_qam256 = {DftsKind + MOD_QAM256};
    }
  endgroup

  covergroup dft_size_cg with function sample (size_class_e size_class);
    size : coverpoint size_class {
      bins two   = {SIZE_TWO};
      bins three = {SIZE_THREE};
      bins five  = {SIZE_FIVE};
      bins both  = {SIZE_BOTH};
    }
  endgroup

  job_modulation_cg job_modulation = new();
  dft_size_cg       dft_size = new();

  function automatic size_class_e size_class(input int unsigned prb_count);
    logic three;
    logic five;
    three = prb_count % 3 == 0;
    five  = prb_count % 5 == 0;
    return three ? (five ? SIZE_BOTH : SIZE_THREE) : (five ? SIZE_FIVE : SIZE_TWO);
  endfunction

  ul_desc_t job;

  assign job = ul_desc_t'(desc_bits);

  always @(posedge clk) begin
    if (rst_n && desc_valid && desc_ready && desc_status == ST_OK
        && job.desc_type == DESC_UL_JOB) begin
      for (int layer = 0; layer < MaxLayer; layer++) begin
        if (layer < int'(job.num_layers))
          job_modulation.sample((job.waveform == WAVE_DFTS ? DftsKind : 0)
                                + int'(job.modulation[4*layer+:4]));
      end
      if (job.waveform == WAVE_DFTS) dft_size.sample(size_class(int'(job.prb_count)));
    end
  end

endmodule

bind zm_top tb_zm_top_cover u_top_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_axis_ul_tvalid   (s_axis_ul_tvalid),
    .s_axis_ul_tready   (s_axis_ul_tready),
    .m_axis_llr_tvalid  (m_axis_llr_tvalid),
    .m_axis_llr_tready  (m_axis_llr_tready),
    .m_axis_llr_tuser   (m_axis_llr_tuser),
    .s_axis_dl_tvalid   (s_axis_dl_tvalid),
    .s_axis_dl_tready   (s_axis_dl_tready),
    .m_axis_dliq_tvalid (m_axis_dliq_tvalid),
    .m_axis_dliq_tready (m_axis_dliq_tready),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .job_ring_halted    (u_dma_regs.u_regs.int_status_q[IntUlRingErr]),
    .cpl_valid          (cpl.valid),
    .cpl_ready          (cpl.ready),
    .cpl_record         (cpl.data),
    .desc_valid         (ul_desc.valid),
    .desc_ready         (ul_desc.ready),
    .desc_status        (ul_desc.data.status),
    .desc_bits          (ul_desc.data.desc),
    .inv_result_valid   (inv_equalizer.valid || inv_weights.valid),
    .inv_result_ready   (inv_equalizer.ready || inv_weights.ready),
    .inv_result_fallback((inv_equalizer.valid && inv_equalizer.ready && inv_equalizer.data.fallback)
                         || (inv_weights.valid && inv_weights.ready && inv_weights.data.fallback))
);
