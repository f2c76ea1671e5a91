// ============================================================================
// zm_dlw_feed.sv : Gram banks, inverter requests and X store writes
// ============================================================================

module zm_dlw_feed
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input dlw_job_t  [NumJobSlot-1:0] job_record,
    input prb_meta_t [NumPrbSlot-1:0] slot_meta,
    input logic                       gram_issued,

    zm_stream_if.sink   gram_in,
    zm_stream_if.source inv_req,
    zm_stream_if.sink   inv_in,

    output logic bank_release,

    // X store writes
    output logic                                    x_wr_en,
    output logic [$clog2(NumPrbSlot*NUM_LAYER)-1:0] x_wr_addr,
    output logic [       8+NUM_LAYER*CplxWidth-1:0] x_wr_data,
    output logic                                    x_done,

    output logic                     count_valid,
    output logic [ JobSlotWidth-1:0] count_job,
    output logic [LayerCntWidth-1:0] count_singular,
    output logic                     count_residual,
    output logic                     count_fallback,
    output logic                     gram_error,
    output logic [ JobSlotWidth-1:0] gram_error_job
);

  import zm_gram_pkg::gram_beat_t;
  import zm_inv_pkg::inv_req_t;
  import zm_inv_pkg::inv_resp_t;

  localparam int unsigned Entries = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned PerBeat = NUM_ANT / zm_gram_pkg::AntPerGroup;
  localparam int unsigned Beats = Entries / PerBeat;
  localparam int unsigned BeatWidth = $clog2(Beats);
  localparam int unsigned LayerIndexWidth = $clog2(NUM_LAYER);

  // Row p of the upper triangle starts at entry p L - p (p - 1) / 2
  function automatic int unsigned entry_index(int unsigned p, int unsigned q);
    return p * NUM_LAYER - (p * (p - 1)) / 2 + q - p;
  endfunction

  // --------------------------------------------------------------------------
  // Gram banks
  // --------------------------------------------------------------------------
  cplx16_t    [ NumGramBank-1:0][Entries-1:0] bank;
  gram_beat_t [ NumGramBank-1:0]              bank_head;
  logic       [ NumGramBank-1:0]              bank_full_q;
  logic                                       fill_bank_q;
  logic                                       send_bank_q;
  logic       [   BeatWidth-1:0]              fill_beat_q;
  logic       [             1:0]              grams_due_q;
  logic       [PrbSlotWidth-1:0]              fill_slot_q;
  logic       [PrbSlotWidth-1:0]              send_slot_q;
  logic                                       gram_take;
  logic                                       gram_done;
  gram_beat_t                                 beat;

  assign beat          = gram_in.data;
  assign gram_in.ready = rst_n;
  assign gram_take     = gram_in.valid && beat.tag.client == CLIENT_DOWNLINK && grams_due_q != '0;
  assign gram_done     = gram_take && fill_beat_q == BeatWidth'(Beats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_full_q <= '0;
      fill_bank_q <= 1'b0;
      fill_beat_q <= '0;
      grams_due_q <= '0;
      fill_slot_q <= '0;
    end else begin
      grams_due_q <= grams_due_q + 2'(gram_issued) - 2'(gram_done);
      if (gram_take) begin
        fill_beat_q <= gram_done ? '0 : fill_beat_q + BeatWidth'(1);
      end
      if (gram_done) begin
        bank_full_q[fill_bank_q] <= 1'b1;
        fill_bank_q              <= !fill_bank_q;
        fill_slot_q              <= fill_slot_q + PrbSlotWidth'(1);
      end
      if (bank_release) begin
        bank_full_q[send_bank_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gram_take) begin
      for (int i = 0; i < PerBeat; i++) begin
        bank[fill_bank_q][PerBeat*int'(fill_beat_q)+i] <= beat.entry[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gram_take && fill_beat_q == '0) begin
      bank_head[fill_bank_q] <= beat;
    end
  end

  assign gram_error     = gram_take && beat.tag.error;
  assign gram_error_job = slot_meta[fill_slot_q].job;

  // --------------------------------------------------------------------------
  // Requests, one row per cycle
  // --------------------------------------------------------------------------
  logic       [LayerIndexWidth-1:0] send_row_q;
  inv_req_t                         request;
  dlw_job_t                         send_job;
  gram_beat_t                       head;

  assign send_job = job_record[slot_meta[send_slot_q].job];
  assign head     = bank_head[send_bank_q];

  always_comb begin
    request                 = '0;
    request.inv_mode        = send_job.inv_mode;
    request.neumann_factors = send_job.neumann_factors;
    request.tag.client      = CLIENT_DOWNLINK;
    request.tag.job         = head.tag.job_tag;
    request.tag.granule     = head.tag.granule;
    request.tag.slot_buf    = 1'b0;
    request.num_layers      = head.tag.num_layers;
    request.gram_exp        = head.exp;
    request.diag_load       = send_job.alpha;
    for (int q = 0; q < MaxLayer; q++) begin
      request.layer_scale[q] = 16'h8000;
    end
    for (int p = 0; p < NUM_LAYER; p++) begin
      if (send_row_q == LayerIndexWidth'(p)) begin
        for (int q = p; q < NUM_LAYER; q++) begin
          request.gram_row[q] = bank[send_bank_q][entry_index(p, q)];
        end
        request.gram_row[p].im = '0;
      end
    end
  end

  assign inv_req.valid = rst_n && bank_full_q[send_bank_q];
  assign inv_req.last  = send_row_q == LayerIndexWidth'(NUM_LAYER - 1);
  assign inv_req.data  = request;
  assign bank_release  = inv_req.valid && inv_req.ready && inv_req.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_row_q  <= '0;
      send_bank_q <= 1'b0;
      send_slot_q <= '0;
    end else if (inv_req.valid && inv_req.ready) begin
      send_row_q <= inv_req.last ? '0 : send_row_q + LayerIndexWidth'(1);
      if (inv_req.last) begin
        send_bank_q <= !send_bank_q;
        send_slot_q <= send_slot_q + PrbSlotWidth'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Results into the X store
  // --------------------------------------------------------------------------
  logic      [     PrbSlotWidth:0] results_due_q;
  logic      [   PrbSlotWidth-1:0] x_slot_q;
  logic      [LayerIndexWidth-1:0] x_beat_q;
  logic                            x_take;
  logic                            x_end;
  inv_resp_t                       result;

  assign result       = inv_in.data;
  assign inv_in.ready = rst_n;
  assign x_take       = inv_in.valid && result.tag.client == CLIENT_DOWNLINK && results_due_q != '0;
  assign x_end        = x_take && x_beat_q == LayerIndexWidth'(NUM_LAYER - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      results_due_q <= '0;
      x_slot_q      <= '0;
      x_beat_q      <= '0;
    end else begin
      results_due_q <= results_due_q + (PrbSlotWidth + 1)'(bank_release) -
          (PrbSlotWidth + 1)'(x_end);
      if (x_take) begin
        x_beat_q <= x_end ? '0 : x_beat_q + LayerIndexWidth'(1);
      end
      if (x_end) begin
        x_slot_q <= x_slot_q + PrbSlotWidth'(1);
      end
    end
  end

  assign x_wr_en        = x_take;
  assign x_wr_addr      = {x_slot_q, LayerIndexWidth'(result.row)};
  assign x_wr_data      = {result.row_exp, result.x_row[NUM_LAYER-1:0]};
  assign x_done         = x_end;
  assign count_valid    = x_end;
  assign count_job      = slot_meta[x_slot_q].job;
  assign count_singular = result.singular_count;
  assign count_residual = result.ill_conditioned;
  assign count_fallback = result.fallback;

  logic unused_inputs;
  assign unused_inputs = ^{
    gram_in.last, inv_in.last, result.diag, result.residual, beat.beat, send_job, head
  };

endmodule
