// ============================================================================
// zm_sched_out.sv : LLR block counting and completion records
// ============================================================================

module zm_sched_out
  import zm_pkg::*;
  import zm_sched_pkg::*;
(
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   llr_in,
    zm_stream_if.source llr_out,

    // Tag map and job state
    input  logic                map_valid,
    input  logic [TagWidth-1:0] map_tag,
    input  logic [JobWidth-1:0] map_job,
    input  logic [TagWidth-1:0] lookup_tag,
    output logic [JobWidth-1:0] lookup_job,
    input  logic [  NumJob-1:0] job_error,
    output logic                block_valid,
    output logic [JobWidth-1:0] block_job,

    // Rejected descriptors
    input  logic    reject_valid,
    output logic    reject_ready,
    input  reject_t reject,

    // Finished jobs
    input  logic                        done_valid,
    input  logic    [     JobWidth-1:0] done_job,
    input  logic    [     TagWidth-1:0] done_tag,
    input  logic    [ SlotNumWidth-1:0] done_slot,
    input  status_e                     done_status,
    input  logic    [    PassWidth-1:0] done_passes,
    input  logic                        done_has_stats,
    input  logic                        done_has_delta,
    input  logic    [LayerCntWidth-1:0] done_layers,
    output logic                        done_ready,

    // Weight figures
    input logic                  stats_write,
    input logic   [JobWidth-1:0] stats_job,
    input stats_t                stats_data,

    // Delta fields of the last equalized feedback pass
    input logic                   delta_write,
    input logic [   JobWidth-1:0] delta_job,
    input logic [MaxLayer*16-1:0] delta_data,

           zm_stream_if.source cpl,
    input  logic               cpl_room,
    output logic               record_sent,
    output logic               busy
);

  // --------------------------------------------------------------------------
  // Tag map and LLR stream
  // --------------------------------------------------------------------------
  zm_sched_llr u_llr (
      .clk        (clk),
      .rst_n      (rst_n),
      .llr_in     (llr_in),
      .llr_out    (llr_out),
      .map_valid  (map_valid),
      .map_tag    (map_tag),
      .map_job    (map_job),
      .lookup_tag (lookup_tag),
      .lookup_job (lookup_job),
      .job_error  (job_error),
      .block_valid(block_valid),
      .block_job  (block_job)
  );

  // --------------------------------------------------------------------------
  // Weight figures
  // --------------------------------------------------------------------------
  logic   [StatsWidth-1:0] stats_bits;
  stats_t                  stats;

  zm_ram_1r1w #(
      .DEPTH(NumJob),
      .WIDTH(StatsWidth)
  ) u_stats (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (stats_write),
      .wr_addr(stats_job),
      .wr_data(stats_data),
      .rd_en  (done_valid && done_ready),
      .rd_addr(done_job),
      .rd_data(stats_bits)
  );

  assign stats = stats_t'(stats_bits);

  logic [MaxLayer*16-1:0] delta_bits;

  zm_ram_1r1w #(
      .DEPTH(NumJob),
      .WIDTH(MaxLayer * 16)
  ) u_delta (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (delta_write),
      .wr_addr(delta_job),
      .wr_data(delta_data),
      .rd_en  (done_valid && done_ready),
      .rd_addr(done_job),
      .rd_data(delta_bits)
  );

  // --------------------------------------------------------------------------
  // Rejections wait here
  // --------------------------------------------------------------------------
  localparam int unsigned RejectWidth = $bits(reject_t);

  logic                      pending_valid;
  logic    [RejectWidth-1:0] pending_bits;
  reject_t                   pending;
  logic                      pending_take;

  zm_fifo #(
      .WIDTH(RejectWidth),
      .DEPTH(RejectDepth)
  ) u_rejects (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reject_valid),
      .in_ready (reject_ready),
      .in_data  (reject),
      .out_valid(pending_valid),
      .out_ready(pending_take),
      .out_data (pending_bits),
      .count    ()
  );

  assign pending = reject_t'(pending_bits);

  // --------------------------------------------------------------------------
  // Record writer
  // --------------------------------------------------------------------------
  // A job record is read ahead but offered only while the completion ring
  // has room, so that a rejection waiting at that moment still goes first.
  // An offer refused by a ring with an invalid SIZE is held until taken.
  // The first pass equalizes with Delta_p = 1 on every layer of the job
  localparam logic [15:0] DeltaFirstPass = 16'hffff;

  logic                         job_read;
  logic                         job_full;
  logic     [     TagWidth-1:0] tag_q;
  logic     [ SlotNumWidth-1:0] slot_q;
  status_e                      status_q;
  logic     [    PassWidth-1:0] passes_q;
  logic                         has_stats_q;
  logic                         has_delta_q;
  logic     [LayerCntWidth-1:0] layers_q;
  cpl_rec_t                     job_rec;
  cpl_rec_t                     reject_rec;
  logic                         offer_held;
  logic                         offer_reject;
  logic                         choose_reject;
  logic                         send_reject;
  logic                         send_job;

  assign done_ready = rst_n && !job_read && !job_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_read <= 1'b0;
      job_full <= 1'b0;
    end else begin
      job_read <= done_valid && done_ready;
      if (job_read) job_full <= 1'b1;
      else if (send_job && cpl.ready) job_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid && done_ready) begin
      tag_q       <= done_tag;
      slot_q      <= done_slot;
      status_q    <= done_status;
      passes_q    <= done_passes;
      has_stats_q <= done_has_stats;
      has_delta_q <= done_has_delta;
      layers_q    <= done_layers;
    end
    if (job_read) begin
      job_rec             <= '0;
      job_rec.desc_type   <= DESC_UL_CPL;
      job_rec.tag         <= tag_q;
      job_rec.slot_num    <= slot_q;
      job_rec.status      <= status_q;
      job_rec.passes_done <= passes_q;
      if (has_stats_q) begin
        job_rec.singular_count <= stats.singular_count;
        job_rec.residual_count <= stats.residual_count;
        job_rec.fallback_count <= stats.fallback_count;
        job_rec.kappa          <= stats.kappa;
        job_rec.gamma          <= stats.gamma;
        job_rec.sinr_log2      <= stats.sinr_log2;
        for (int l = 0; l < MaxLayer; l++) begin
          job_rec.delta[16*l+:16] <= (LayerCntWidth'(l) < layers_q) ? DeltaFirstPass : '0;
        end
      end
      if (has_delta_q) job_rec.delta <= delta_bits;
    end
  end

  always_comb begin
    reject_rec           = '0;
    reject_rec.desc_type = DESC_UL_CPL;
    reject_rec.tag       = pending.tag;
    reject_rec.slot_num  = pending.slot_num;
    reject_rec.status    = pending.status;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= cpl.valid && !cpl.ready;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl.valid && !offer_held) offer_reject <= pending_valid;
  end

  assign choose_reject = offer_held ? offer_reject : pending_valid;
  assign send_reject   = choose_reject && (offer_held || (cpl_room && pending_valid));
  assign send_job      = !choose_reject && (offer_held || (cpl_room && job_full));
  assign pending_take  = send_reject && cpl.ready;

  assign cpl.valid     = send_reject || send_job;
  assign cpl.data      = choose_reject ? reject_rec : job_rec;
  assign cpl.last      = 1'b1;
  assign record_sent   = cpl.valid && cpl.ready;
  assign busy          = pending_valid || job_read || job_full || reject_valid;

endmodule
