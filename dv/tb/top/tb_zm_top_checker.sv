// ============================================================================
// tb_zm_top_checker.sv : port and routing assertions of the engine top level
// ============================================================================

module tb_zm_top_checker
  import zm_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                     s_axis_ul_tready,
    input logic                     s_axis_dl_tready,
    input logic                     apb_pready,
    input logic                     m_axis_llr_tvalid,
    input logic                     m_axis_llr_tready,
    input logic [    AxisWidth-1:0] m_axis_llr_tdata,
    input logic                     m_axis_llr_tlast,
    input logic [AxisKeepWidth-1:0] m_axis_llr_tkeep,
    input logic [ LlrUserWidth-1:0] m_axis_llr_tuser,
    input logic                     m_axis_dliq_tvalid,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_wvalid,
    input logic                     irq,

    input client_e                  gram_equalizer_client,
    input logic                     gram_equalizer_valid,
    input client_e                  gram_weights_client,
    input logic                     gram_weights_valid,

    input client_e                  result_equalizer_client,
    input logic                     result_equalizer_valid,
    input client_e                  result_weights_client,
    input logic                     result_weights_valid
);

  // --------------------------------------------------------------------------
  // Reset seen
  // --------------------------------------------------------------------------
  // The reset is synchronous, so the ports are quiet from the edge after the
  // one that applies it. in_reset marks those edges.
  logic reset_applied;
  logic in_reset;

  initial reset_applied = 1'b0;

  always @(posedge clk) reset_applied <= !rst_n;

  assign in_reset = reset_applied && !rst_n;

  // --------------------------------------------------------------------------
  // No transfer in reset
  // --------------------------------------------------------------------------
  inputs_not_ready_in_reset :
  assert property (@(posedge clk) in_reset |-> !s_axis_ul_tready && !s_axis_dl_tready && !apb_pready)
  else $error("%m: an input is ready while rst_n is low");

  outputs_not_valid_in_reset :
  assert property (@(posedge clk) in_reset |-> !m_axis_llr_tvalid && !m_axis_dliq_tvalid
                                               && !m_axi_arvalid && !m_axi_awvalid
                                               && !m_axi_wvalid && !irq)
  else $error("%m: an output is valid while rst_n is low");

  // --------------------------------------------------------------------------
  // No valid output from the fall of rst_n
  // --------------------------------------------------------------------------
  // rst_n may fall between two rising edges, and the outputs must be low from
  // that moment on. They are checked 1 ps after every fall of rst_n and at
  // every falling clock edge while it is low. The registers start at random
  // values before the first reset edge, so the checks begin once rst_n has
  // been high.
  logic engine_started;
  logic outputs_quiet;

  initial engine_started = 1'b0;

  always @(posedge clk) if (rst_n) engine_started <= 1'b1;

  assign outputs_quiet = !m_axis_llr_tvalid && !m_axis_dliq_tvalid && !m_axi_arvalid
                         && !m_axi_awvalid && !m_axi_wvalid && !irq;

  always @(negedge rst_n) begin
    #1;
    if (engine_started && !rst_n) begin
      outputs_not_valid_at_reset_fall :
      assert (outputs_quiet)
      else
        $error("%m: an output is valid or irq high just after rst_n fell (llr %b dliq %b ar %b aw %b w %b irq %b)",
               m_axis_llr_tvalid, m_axis_dliq_tvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid,
               irq);
    end
  end

  always @(negedge clk) begin
    if (engine_started && !rst_n) begin
      outputs_not_valid_between_edges :
      assert (outputs_quiet)
      else
        $error("%m: an output is valid or irq high while rst_n is low (llr %b dliq %b ar %b aw %b w %b irq %b)",
               m_axis_llr_tvalid, m_axis_dliq_tvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid,
               irq);
    end
  end

  // --------------------------------------------------------------------------
  // LLR block framing
  // --------------------------------------------------------------------------
  llr_user_t user;
  llr_user_t block_user;
  logic      in_block;
  logic      llr_beat;

  assign user     = llr_user_t'(m_axis_llr_tuser);
  assign llr_beat = m_axis_llr_tvalid && m_axis_llr_tready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_block <= 1'b0;
    end else if (llr_beat) begin
      in_block   <= !m_axis_llr_tlast;
      block_user <= user;
    end
  end

  keep_full_inside_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && !m_axis_llr_tlast |-> m_axis_llr_tkeep == '1)
  else $error("%m: TKEEP not all ones on a beat without TLAST");

  // A block ends on a whole byte, so its last beat keeps a run of bytes from byte 0
  keep_contiguous_on_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && m_axis_llr_tlast |-> m_axis_llr_tkeep[0]
        && ((m_axis_llr_tkeep & (m_axis_llr_tkeep + AxisKeepWidth'(1))) == '0))
  else $error("%m: TKEEP of a last beat is not a run of bytes from byte 0");

  user_constant_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && in_block |-> user == block_user)
  else $error("%m: TUSER changed inside an LLR block");

  user_fields_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> user.symbol < 4'd14 && 32'(user.layer) < NUM_LAYER
                          && user.reserved == '0)
  else $error("%m: LLR TUSER symbol, layer or reserved bits out of range");

  erasure_is_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid && user.erasure |-> m_axis_llr_tdata == '0)
  else $error("%m: erasure block with nonzero LLRs");

  // LLRs are saturated to -127 to 127, so the byte 0x80 never appears
  llr_saturated :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_llr_tvalid |-> no_minus_128(m_axis_llr_tdata, m_axis_llr_tkeep))
  else $error("%m: LLR byte -128 on the port");

  // --------------------------------------------------------------------------
  // Shared results routed by client
  // --------------------------------------------------------------------------
  // Each direction has its own output of zm_gram and zm_inv. Downlink beats go
  // to zm_dlw, first-pass and feedback beats to zm_dfe.
  gram_beat_to_its_client :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!gram_weights_valid || gram_weights_client == CLIENT_DOWNLINK)
    && (!gram_equalizer_valid || gram_equalizer_client != CLIENT_DOWNLINK))
  else $error("%m: a Gram beat is offered to a client it does not belong to");

  result_to_its_client :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!result_weights_valid || result_weights_client == CLIENT_DOWNLINK)
    && (!result_equalizer_valid || result_equalizer_client != CLIENT_DOWNLINK))
  else $error("%m: an inverter result is offered to a client it does not belong to");

  function automatic logic no_minus_128(input logic [AxisWidth-1:0] data,
                                        input logic [AxisKeepWidth-1:0] keep);
    for (int i = 0; i < AxisKeepWidth; i++) if (keep[i] && data[8*i+:8] == 8'h80) return 1'b0;
    return 1'b1;
  endfunction

endmodule

bind zm_top tb_zm_top_checker #(
    .NUM_LAYER             (NUM_LAYER)
) u_top_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .s_axis_ul_tready      (s_axis_ul_tready),
    .s_axis_dl_tready      (s_axis_dl_tready),
    .apb_pready            (apb_pready),
    .m_axis_llr_tvalid     (m_axis_llr_tvalid),
    .m_axis_llr_tready     (m_axis_llr_tready),
    .m_axis_llr_tdata      (m_axis_llr_tdata),
    .m_axis_llr_tlast      (m_axis_llr_tlast),
    .m_axis_llr_tkeep      (m_axis_llr_tkeep),
    .m_axis_llr_tuser      (m_axis_llr_tuser),
    .m_axis_dliq_tvalid    (m_axis_dliq_tvalid),
    .m_axi_arvalid         (m_axi_arvalid),
    .m_axi_awvalid         (m_axi_awvalid),
    .m_axi_wvalid          (m_axi_wvalid),
    .irq                   (irq),

    .gram_equalizer_client (gram_firstpass.data.tag.client),
    .gram_equalizer_valid  (gram_firstpass.valid),
    .gram_weights_client   (gram_downlink.data.tag.client),
    .gram_weights_valid    (gram_downlink.valid),

    .result_equalizer_client(inv_equalizer.data.tag.client),
    .result_equalizer_valid(inv_equalizer.valid),
    .result_weights_client (inv_weights.data.tag.client),
    .result_weights_valid  (inv_weights.valid)
);
