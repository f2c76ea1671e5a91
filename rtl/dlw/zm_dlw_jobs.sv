// ============================================================================
// zm_dlw_jobs.sv : downlink job table, layer powers and counts
// ============================================================================

module zm_dlw_jobs
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink job_in,

    input logic                abort_valid,
    input logic [TagWidth-1:0] abort_tag,
    input logic                flush,

    // Counts of one inversion
    input logic                     count_valid,
    input logic [ JobSlotWidth-1:0] count_job,
    input logic [LayerCntWidth-1:0] count_singular,
    input logic                     count_residual,
    input logic                     count_fallback,

    // Error marks from the rows and the Gram beats
    input logic                    row_error,
    input logic [JobSlotWidth-1:0] row_error_job,
    input logic                    gram_error,
    input logic [JobSlotWidth-1:0] gram_error_job,

    // Oldest job released after its done record
    input logic release_job,

    output logic     [  NumJobSlot-1:0]                job_valid,
    output dlw_job_t [  NumJobSlot-1:0]                job_record,
    output logic     [  NumJobSlot-1:0]                job_slot_first,
    output logic     [  NumJobSlot-1:0]                job_powers_ready,
    output ufloat_t  [  NumJobSlot-1:0][NUM_LAYER-1:0] job_root_power,
    output ufloat_t  [  NumJobSlot-1:0][NUM_LAYER-1:0] job_power,
    output logic     [  NumJobSlot-1:0]                job_error,
    output logic     [  NumJobSlot-1:0]                job_aborted,
    output logic     [  NumJobSlot-1:0]                abort_hit,
    output logic     [  NumJobSlot-1:0][         15:0] job_singular,
    output logic     [  NumJobSlot-1:0][         15:0] job_residual,
    output logic     [  NumJobSlot-1:0][         15:0] job_fallback,
    output logic     [JobSlotWidth-1:0]                oldest_job,
    output logic                                       slot_open
);

  localparam int unsigned LayerIndexWidth = $clog2(NUM_LAYER);
  localparam int unsigned CountWidth = $clog2(NumJobSlot + 1);

  // --------------------------------------------------------------------------
  // Intake
  // --------------------------------------------------------------------------
  logic     [ JobSlotWidth-1:0] tail_q;
  logic     [ JobSlotWidth-1:0] head_q;
  logic     [   CountWidth-1:0] used_q;
  logic                         power_busy_q;
  logic     [ JobSlotWidth-1:0] power_job_q;
  logic     [LayerIndexWidth:0] power_issue_q;
  logic                         accept;
  logic                         after_last_q;
  dlw_job_t                     incoming;

  assign job_in.ready = rst_n && (used_q < CountWidth'(NumJobSlot)) && !power_busy_q;
  assign accept       = job_in.valid && job_in.ready;
  assign oldest_job   = head_q;
  assign slot_open    = !after_last_q;

  always_comb begin
    incoming = job_in.data;
    if (incoming.num_layers == '0) begin
      incoming.num_layers = LayerCntWidth'(1);
    end else if (incoming.num_layers > LayerCntWidth'(NUM_LAYER)) begin
      incoming.num_layers = LayerCntWidth'(NUM_LAYER);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_q       <= '0;
      head_q       <= '0;
      used_q       <= '0;
      job_valid    <= '0;
      after_last_q <= 1'b1;
    end else begin
      if (accept) begin
        tail_q            <= tail_q + JobSlotWidth'(1);
        job_valid[tail_q] <= 1'b1;
      end
      // zm_prec closes its load in a flush, so the first job after it opens a slot
      if (flush) begin
        after_last_q <= 1'b1;
      end else if (accept) begin
        after_last_q <= incoming.last_in_slot;
      end
      if (release_job) begin
        head_q            <= head_q + JobSlotWidth'(1);
        job_valid[head_q] <= 1'b0;
      end
      used_q <= used_q + CountWidth'(accept) - CountWidth'(release_job);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      job_record[tail_q]     <= incoming;
      job_slot_first[tail_q] <= after_last_q;
    end
  end

  // --------------------------------------------------------------------------
  // Layer powers and their roots
  // --------------------------------------------------------------------------
  // One layer per cycle enters zm_rsqrt, and the root is the power times its
  // inverse root
  logic                              rsqrt_in_valid;
  logic        [LayerIndexWidth-1:0] rsqrt_in_layer;
  ufloat_t                           rsqrt_in_value;
  logic                              rsqrt_out_valid;
  logic        [LayerIndexWidth-1:0] rsqrt_out_layer;
  ufloat_t                           rsqrt_out_value;
  logic                              root_valid_q;
  logic        [LayerIndexWidth-1:0] root_layer_q;
  logic        [               31:0] root_product_q;
  wide_exp_t                         root_exp_q;
  wide_float_t                       root_value;
  ufloat_t                           power_value;

  assign power_value = narrow_float(
      to_wide_float(32'(job_record[power_job_q].layer_power[rsqrt_in_layer]), wide_exp_t'(14))
  );
  assign rsqrt_in_valid = power_busy_q && (power_issue_q < (LayerIndexWidth + 1)'(NUM_LAYER));
  assign rsqrt_in_layer = LayerIndexWidth'(power_issue_q);
  assign rsqrt_in_value = power_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_busy_q     <= 1'b0;
      power_job_q      <= '0;
      power_issue_q    <= '0;
      job_powers_ready <= '0;
    end else begin
      if (accept) begin
        power_busy_q             <= 1'b1;
        power_job_q              <= tail_q;
        power_issue_q            <= '0;
        job_powers_ready[tail_q] <= 1'b0;
      end else if (rsqrt_in_valid) begin
        power_issue_q <= power_issue_q + (LayerIndexWidth + 1)'(1);
      end
      if (root_valid_q && root_layer_q == LayerIndexWidth'(NUM_LAYER - 1)) begin
        power_busy_q                  <= 1'b0;
        job_powers_ready[power_job_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_in_valid) begin
      job_power[power_job_q][rsqrt_in_layer] <= power_value;
    end
  end

  zm_rsqrt #(
      .TAG_WIDTH(LayerIndexWidth)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_in_valid),
      .in_tag   (rsqrt_in_layer),
      .in_value (rsqrt_in_value),
      .out_valid(rsqrt_out_valid),
      .out_tag  (rsqrt_out_layer),
      .out_value(rsqrt_out_value),
      .out_zero ()
  );

  // Root product
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      root_valid_q <= 1'b0;
    end else begin
      root_valid_q <= rsqrt_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_out_valid) begin
      root_layer_q <= rsqrt_out_layer;
      root_product_q <= 32'(job_power[power_job_q][rsqrt_out_layer].mant) * 32'(rsqrt_out_value.mant);
      root_exp_q     <= wide_exp_t'(job_power[power_job_q][rsqrt_out_layer].exp) +
          wide_exp_t'(rsqrt_out_value.exp);
    end
  end

  assign root_value = product_normalize(root_product_q, root_exp_q);

  always_ff @(posedge clk) begin
    if (root_valid_q) begin
      job_root_power[power_job_q][root_layer_q] <= narrow_float(root_value);
    end
  end

  // --------------------------------------------------------------------------
  // Abort and error marks
  // --------------------------------------------------------------------------
  logic                abort_q;
  logic [TagWidth-1:0] abort_tag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= abort_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_valid) begin
      abort_tag_q <= abort_tag;
    end
  end

  for (genvar j = 0; j < NumJobSlot; j++) begin : g_marks
    logic new_entry;
    logic count_hit;

    assign new_entry    = accept && tail_q == JobSlotWidth'(j);
    assign abort_hit[j] = abort_q && job_valid[j] && job_record[j].tag == abort_tag_q;
    assign count_hit = count_valid && count_job == JobSlotWidth'(j);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        job_error[j]    <= 1'b0;
        job_aborted[j]  <= 1'b0;
        job_singular[j] <= '0;
        job_residual[j] <= '0;
        job_fallback[j] <= '0;
      end else if (new_entry) begin
        job_error[j]    <= 1'b0;
        job_aborted[j]  <= incoming.aborted;
        job_singular[j] <= '0;
        job_residual[j] <= '0;
        job_fallback[j] <= '0;
      end else begin
        if ((row_error && row_error_job == JobSlotWidth'(j)) ||
            (gram_error && gram_error_job == JobSlotWidth'(j))) begin
          job_error[j] <= 1'b1;
        end
        if (abort_hit[j]) begin
          job_aborted[j] <= 1'b1;
        end
        if (count_hit) begin
          job_singular[j] <= (job_singular[j] > 16'hffff - 16'(count_singular)) ? 16'hffff :
              job_singular[j] + 16'(count_singular);
          if (count_residual && job_residual[j] != 16'hffff) begin
            job_residual[j] <= job_residual[j] + 16'd1;
          end
          if (count_fallback && job_fallback[j] != 16'hffff) begin
            job_fallback[j] <= job_fallback[j] + 16'd1;
          end
        end
      end
    end
  end

  logic unused_last;
  assign unused_last = job_in.last;

endmodule
