// ============================================================================
// zm_dlw.sv : downlink weights per PRB
// ============================================================================

module zm_dlw
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   job_in,
    zm_stream_if.source chan_req,
    zm_stream_if.sink   chan_data,
    zm_stream_if.source gram_req,
    zm_stream_if.source gram_rows,
    zm_stream_if.sink   gram_in,
    zm_stream_if.source inv_req,
    zm_stream_if.sink   inv_in,
    zm_stream_if.source weight_out,
    zm_stream_if.source done_out,

    input  logic [         1:0] free_buffers,
    input  logic                abort_valid,
    input  logic [TagWidth-1:0] abort_tag,
    input  logic                flush,
    output logic                slot_open
);

  localparam int unsigned HDepth = NumPrbSlot * NUM_ANT;
  localparam int unsigned XDepth = NumPrbSlot * NUM_LAYER;
  localparam int unsigned WDepth = 2 * NUM_ANT;
  localparam int unsigned HWidth = NUM_LAYER * CplxWidth;
  localparam int unsigned XWidth = 8 + NUM_LAYER * CplxWidth;
  localparam int unsigned WWidth = NUM_LAYER * $bits(sum_t);
  localparam int unsigned ScaledWidth = NUM_LAYER * CplxWidth;

  // --------------------------------------------------------------------------
  // Job table
  // --------------------------------------------------------------------------
  logic     [   NumJobSlot-1:0]                job_valid;
  dlw_job_t [   NumJobSlot-1:0]                job_record;
  logic     [   NumJobSlot-1:0]                job_slot_first;
  logic     [   NumJobSlot-1:0]                job_powers_ready;
  ufloat_t  [   NumJobSlot-1:0][NUM_LAYER-1:0] job_root_power;
  ufloat_t  [   NumJobSlot-1:0][NUM_LAYER-1:0] job_power;
  logic     [   NumJobSlot-1:0]                job_error;
  logic     [   NumJobSlot-1:0]                job_aborted;
  logic     [   NumJobSlot-1:0]                abort_hit;
  logic     [   NumJobSlot-1:0][         15:0] job_singular;
  logic     [   NumJobSlot-1:0][         15:0] job_residual;
  logic     [   NumJobSlot-1:0][         15:0] job_fallback;
  logic     [ JobSlotWidth-1:0]                oldest_job;

  logic                                        count_valid;
  logic     [ JobSlotWidth-1:0]                count_job;
  logic     [LayerCntWidth-1:0]                count_singular;
  logic                                        count_residual;
  logic                                        count_fallback;
  logic                                        row_error;
  logic     [ JobSlotWidth-1:0]                row_error_job;
  logic                                        gram_error;
  logic     [ JobSlotWidth-1:0]                gram_error_job;
  logic                                        release_job;

  zm_dlw_jobs #(
      .NUM_LAYER(NUM_LAYER)
  ) u_jobs (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_in          (job_in),
      .abort_valid     (abort_valid),
      .abort_tag       (abort_tag),
      .flush           (flush),
      .count_valid     (count_valid),
      .count_job       (count_job),
      .count_singular  (count_singular),
      .count_residual  (count_residual),
      .count_fallback  (count_fallback),
      .row_error       (row_error),
      .row_error_job   (row_error_job),
      .gram_error      (gram_error),
      .gram_error_job  (gram_error_job),
      .release_job     (release_job),
      .job_valid       (job_valid),
      .job_record      (job_record),
      .job_slot_first  (job_slot_first),
      .job_powers_ready(job_powers_ready),
      .job_root_power  (job_root_power),
      .job_power       (job_power),
      .job_error       (job_error),
      .job_aborted     (job_aborted),
      .abort_hit       (abort_hit),
      .job_singular    (job_singular),
      .job_residual    (job_residual),
      .job_fallback    (job_fallback),
      .oldest_job      (oldest_job),
      .slot_open       (slot_open)
  );

  // --------------------------------------------------------------------------
  // Reads and reservations
  // --------------------------------------------------------------------------
  prb_meta_t [    NumPrbSlot-1:0] slot_meta;
  logic                           slot_release;
  logic                           bank_release;
  logic                           slot_record_taken;
  logic                           gram_issued;
  logic                           prb_start;
  logic                           skip_start;
  logic      [  JobSlotWidth-1:0] skip_job;
  logic                           h_wr_en;
  logic      [$clog2(HDepth)-1:0] h_wr_addr;
  logic      [        HWidth-1:0] h_wr_data;
  logic                           h_rd_en;
  logic      [$clog2(HDepth)-1:0] h_rd_addr;
  logic      [        HWidth-1:0] h_rd_data;

  zm_dlw_issue #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (job_valid),
      .job_record       (job_record),
      .job_slot_first   (job_slot_first),
      .free_buffers     (free_buffers),
      .flush            (flush),
      .chan_req         (chan_req),
      .chan_data        (chan_data),
      .gram_req         (gram_req),
      .gram_rows        (gram_rows),
      .slot_release     (slot_release),
      .bank_release     (bank_release),
      .slot_record_taken(slot_record_taken),
      .release_job      (release_job),
      .oldest_job       (oldest_job),
      .h_wr_en          (h_wr_en),
      .h_wr_addr        (h_wr_addr),
      .h_wr_data        (h_wr_data),
      .slot_meta        (slot_meta),
      .gram_issued      (gram_issued),
      .prb_start        (prb_start),
      .skip_start       (skip_start),
      .skip_job         (skip_job),
      .row_error        (row_error),
      .row_error_job    (row_error_job)
  );

  zm_ram_1r1w #(
      .DEPTH(HDepth),
      .WIDTH(HWidth)
  ) u_h_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (h_wr_en),
      .wr_addr(h_wr_addr),
      .wr_data(h_wr_data),
      .rd_en  (h_rd_en),
      .rd_addr(h_rd_addr),
      .rd_data(h_rd_data)
  );

  // --------------------------------------------------------------------------
  // Inverter feed and X store
  // --------------------------------------------------------------------------
  logic                      x_wr_en;
  logic [$clog2(XDepth)-1:0] x_wr_addr;
  logic [        XWidth-1:0] x_wr_data;
  logic                      x_rd_en;
  logic [$clog2(XDepth)-1:0] x_rd_addr;
  logic [        XWidth-1:0] x_rd_data;
  logic                      x_done;

  zm_dlw_feed #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_record    (job_record),
      .slot_meta     (slot_meta),
      .gram_issued   (gram_issued),
      .gram_in       (gram_in),
      .inv_req       (inv_req),
      .inv_in        (inv_in),
      .bank_release  (bank_release),
      .x_wr_en       (x_wr_en),
      .x_wr_addr     (x_wr_addr),
      .x_wr_data     (x_wr_data),
      .x_done        (x_done),
      .count_valid   (count_valid),
      .count_job     (count_job),
      .count_singular(count_singular),
      .count_residual(count_residual),
      .count_fallback(count_fallback),
      .gram_error    (gram_error),
      .gram_error_job(gram_error_job)
  );

  zm_ram_1r1w #(
      .DEPTH(XDepth),
      .WIDTH(XWidth)
  ) u_x_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (x_wr_en),
      .wr_addr(x_wr_addr),
      .wr_data(x_wr_data),
      .rd_en  (x_rd_en),
      .rd_addr(x_rd_addr),
      .rd_data(x_rd_data)
  );

  // --------------------------------------------------------------------------
  // W array and W store
  // --------------------------------------------------------------------------
  logic                                          w_wr_en;
  logic      [$clog2(WDepth)-1:0]                w_wr_addr;
  sum_t      [     NUM_LAYER-1:0]                w_wr_data;
  logic                                          w_rd_en;
  logic      [$clog2(WDepth)-1:0]                w_rd_addr;
  sum_t      [     NUM_LAYER-1:0]                w_rd_data;
  logic                                          half_release;
  logic                                          prb_done;
  logic                                          prb_done_half;
  prb_meta_t                                     prb_done_meta;
  logic      [     NUM_LAYER-1:0][          7:0] prb_done_exp;
  logic      [               7:0]                prb_done_exp_max;
  logic      [     NUM_LAYER-1:0][BitsWidth-1:0] prb_done_bits;

  zm_dlw_array #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_array (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_meta       (slot_meta),
      .x_done          (x_done),
      .slot_release    (slot_release),
      .x_rd_en         (x_rd_en),
      .x_rd_addr       (x_rd_addr),
      .x_rd_data       (x_rd_data),
      .h_rd_en         (h_rd_en),
      .h_rd_addr       (h_rd_addr),
      .h_rd_data       (h_rd_data),
      .w_wr_en         (w_wr_en),
      .w_wr_addr       (w_wr_addr),
      .w_wr_data       (w_wr_data),
      .half_release    (half_release),
      .prb_done        (prb_done),
      .prb_done_half   (prb_done_half),
      .prb_done_meta   (prb_done_meta),
      .prb_done_exp    (prb_done_exp),
      .prb_done_exp_max(prb_done_exp_max),
      .prb_done_bits   (prb_done_bits)
  );

  zm_ram_1r1w #(
      .DEPTH(WDepth),
      .WIDTH(WWidth)
  ) u_w_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (w_wr_en),
      .wr_addr(w_wr_addr),
      .wr_data(w_wr_data),
      .rd_en  (w_rd_en),
      .rd_addr(w_rd_addr),
      .rd_data(w_rd_data)
  );

  // --------------------------------------------------------------------------
  // Norm, gains and weight rows
  // --------------------------------------------------------------------------
  logic                         scaled_wr_en;
  logic    [$clog2(WDepth)-1:0] scaled_wr_addr;
  cplx16_t [     NUM_LAYER-1:0] scaled_wr_data;
  logic                         scaled_rd_en;
  logic    [$clog2(WDepth)-1:0] scaled_rd_addr;
  cplx16_t [     NUM_LAYER-1:0] scaled_rd_data;

  zm_ram_1r1w #(
      .DEPTH(WDepth),
      .WIDTH(ScaledWidth)
  ) u_scaled_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (scaled_wr_en),
      .wr_addr(scaled_wr_addr),
      .wr_data(scaled_wr_data),
      .rd_en  (scaled_rd_en),
      .rd_addr(scaled_rd_addr),
      .rd_data(scaled_rd_data)
  );

  zm_dlw_out #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .prb_done         (prb_done),
      .prb_done_half    (prb_done_half),
      .prb_done_meta    (prb_done_meta),
      .prb_done_exp     (prb_done_exp),
      .prb_done_exp_max (prb_done_exp_max),
      .prb_done_bits    (prb_done_bits),
      .half_release     (half_release),
      .w_rd_en          (w_rd_en),
      .w_rd_addr        (w_rd_addr),
      .w_rd_data        (w_rd_data),
      .scaled_wr_en     (scaled_wr_en),
      .scaled_wr_addr   (scaled_wr_addr),
      .scaled_wr_data   (scaled_wr_data),
      .scaled_rd_en     (scaled_rd_en),
      .scaled_rd_addr   (scaled_rd_addr),
      .scaled_rd_data   (scaled_rd_data),
      .job_record       (job_record),
      .job_slot_first   (job_slot_first),
      .job_powers_ready (job_powers_ready),
      .job_root_power   (job_root_power),
      .job_power        (job_power),
      .job_error        (job_error),
      .job_aborted      (job_aborted),
      .abort_hit        (abort_hit),
      .job_singular     (job_singular),
      .job_residual     (job_residual),
      .job_fallback     (job_fallback),
      .job_valid        (job_valid),
      .oldest_job       (oldest_job),
      .release_job      (release_job),
      .slot_record_taken(slot_record_taken),
      .flush            (flush),
      .prb_start        (prb_start),
      .skip_start       (skip_start),
      .skip_job         (skip_job),
      .weight_out       (weight_out),
      .done_out         (done_out)
  );

endmodule
