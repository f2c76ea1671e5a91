// ============================================================================
// zm_dlw_issue.sv : PRB reservations, channel reads and row copies
// ============================================================================

module zm_dlw_issue
  import zm_pkg::*;
  import zm_dlw_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic     [NumJobSlot-1:0] job_valid,
    input dlw_job_t [NumJobSlot-1:0] job_record,
    input logic     [NumJobSlot-1:0] job_slot_first,
    input logic     [           1:0] free_buffers,
    input logic                      flush,

    zm_stream_if.source chan_req,
    zm_stream_if.sink   chan_data,
    zm_stream_if.source gram_req,
    zm_stream_if.source gram_rows,

    // Reservations returned by the later stages
    input logic                    slot_release,
    input logic                    bank_release,
    input logic                    slot_record_taken,
    input logic                    release_job,
    input logic [JobSlotWidth-1:0] oldest_job,

    // H store writes
    output logic                                  h_wr_en,
    output logic [$clog2(NumPrbSlot*NUM_ANT)-1:0] h_wr_addr,
    output logic [       NUM_LAYER*CplxWidth-1:0] h_wr_data,

    output prb_meta_t [  NumPrbSlot-1:0] slot_meta,
    output logic                         gram_issued,
    output logic                         prb_start,
    output logic                         skip_start,
    output logic      [JobSlotWidth-1:0] skip_job,
    output logic                         row_error,
    output logic      [JobSlotWidth-1:0] row_error_job
);

  localparam int unsigned AntIndexWidth = $clog2(NUM_ANT);
  localparam int unsigned SlotCountWidth = $clog2(NumPrbSlot + 1);
  localparam int unsigned RowCountWidth = $clog2(NumPrbSlot * NUM_ANT + 1);
  localparam int unsigned RowBytes = AxiDataWidth / 8;
  // Late rows are those of every read outstanding on AXI and held back by a flush
  localparam int unsigned LateWidth = RowCountWidth + 2;

  // --------------------------------------------------------------------------
  // Issue of one PRB
  // --------------------------------------------------------------------------
  logic     [  JobSlotWidth-1:0] job_q;
  logic     [      PrbWidth-1:0] prb_index_q;
  logic     [  PrbSlotWidth-1:0] slot_tail_q;
  logic     [SlotCountWidth-1:0] slots_used_q;
  logic     [               1:0] banks_used_q;
  logic     [               1:0] slots_waiting_q;
  logic                          chan_pending_q;
  logic                          gram_pending_q;
  logic                          start;
  logic                          first_prb;
  logic                          slot_gate;
  logic                          job_end;
  logic                          job_ready;
  logic     [    NumJobSlot-1:0] job_issued_q;
  dlw_job_t                      job;

  assign job = job_record[job_q];
  assign first_prb = prb_index_q == '0;
  assign job_end = prb_index_q == job.prb_count - PrbWidth'(1);
  assign slot_gate = !(first_prb && job_slot_first[job_q]) ||
      (free_buffers != '0 && slots_waiting_q == '0);
  assign job_ready = job_valid[job_q] && !job_issued_q[job_q] && slot_gate && !flush;
  assign start = job_ready && !job.aborted && !chan_pending_q && !gram_pending_q &&
      slots_used_q < SlotCountWidth'(NumPrbSlot) && banks_used_q < 2'(NumGramBank);
  assign prb_start = start;

  // A job that comes aborted sends only its job record. It takes no PRB and waits until every
  // older job has sent its done record, so that the record follows their rows.
  assign skip_start = job_ready && job.aborted && job_q == oldest_job;
  assign skip_job   = job_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_q           <= '0;
      prb_index_q     <= '0;
      slot_tail_q     <= '0;
      slots_used_q    <= '0;
      banks_used_q    <= '0;
      slots_waiting_q <= '0;
      chan_pending_q  <= 1'b0;
      gram_pending_q  <= 1'b0;
    end else begin
      if (skip_start) begin
        job_q <= job_q + JobSlotWidth'(1);
      end
      if (start) begin
        chan_pending_q <= 1'b1;
        gram_pending_q <= 1'b1;
        slot_tail_q    <= slot_tail_q + PrbSlotWidth'(1);
        if (job_end) begin
          prb_index_q <= '0;
          job_q       <= job_q + JobSlotWidth'(1);
        end else begin
          prb_index_q <= prb_index_q + PrbWidth'(1);
        end
      end else begin
        if (chan_req.valid && chan_req.ready) chan_pending_q <= 1'b0;
        if (gram_req.valid && gram_req.ready) gram_pending_q <= 1'b0;
      end
      slots_used_q <= slots_used_q + SlotCountWidth'(start) - SlotCountWidth'(slot_release);
      banks_used_q <= banks_used_q + 2'(start) - 2'(bank_release);
      slots_waiting_q <= slots_waiting_q +
          2'((start || skip_start) && first_prb && job_slot_first[job_q]) -
          2'(slot_record_taken);

      // A flush drops the job records still to be taken and ends every job of the table,
      // so the issue restarts at the oldest entry
      if (flush) begin
        slots_waiting_q <= '0;
        job_q           <= oldest_job;
        prb_index_q     <= '0;
      end
    end
  end

  // An entry stays valid until its done record leaves, which is after the issue has wrapped
  // round the table when jobs are short, so an issued entry waits for its release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_issued_q <= '0;
    end else begin
      if ((start && job_end) || skip_start) begin
        job_issued_q[job_q] <= 1'b1;
      end
      if (release_job) begin
        job_issued_q[oldest_job] <= 1'b0;
      end
    end
  end

  // Request payloads
  rd_req_t                chan_req_q;
  zm_gram_pkg::gram_req_t gram_req_q;

  always_ff @(posedge clk) begin
    if (start) begin
      chan_req_q.addr <= job.chan_addr +
          AxiAddrWidth'(prb_index_q) * AxiAddrWidth'(NUM_ANT * RowBytes);
      chan_req_q.beats <= 8'(NUM_ANT);
      chan_req_q.tag <= job.tag;
      gram_req_q.granule <= '0;
      gram_req_q.num_granules <= GranuleWidth'(1);
      gram_req_q.first_granule <= GranuleWidth'(job.prb_start + prb_index_q);
      gram_req_q.chan_exp <= job.chan_exp;
      gram_req_q.num_layers <= job.num_layers;
      gram_req_q.buffer <= 1'b0;
      gram_req_q.job_tag <= job.tag;
      slot_meta[slot_tail_q] <= '{
          job: job_q,
          prb: job.prb_start + prb_index_q,
          first: first_prb,
          last: job_end,
          num_layers: job.num_layers
      };
    end
  end

  assign chan_req.valid = rst_n && chan_pending_q;
  assign chan_req.last  = 1'b1;
  assign chan_req.data  = chan_req_q;
  assign gram_req.valid = rst_n && gram_pending_q;
  assign gram_req.last  = 1'b1;
  assign gram_req.data  = gram_req_q;
  assign gram_issued    = gram_req.valid && gram_req.ready;

  // --------------------------------------------------------------------------
  // Rows to zm_gram and the H store
  // --------------------------------------------------------------------------
  // Rows owed to zm_gram are counted from the PRB start. Rows without a read outstanding are
  // taken and dropped.
  logic [RowCountWidth-1:0] rows_owed_q;
  logic [    LateWidth-1:0] rows_late_q;
  logic [ PrbSlotWidth-1:0] row_slot_q;
  logic [AntIndexWidth-1:0] row_antenna_q;
  logic                     row_expected;
  logic                     late_due;
  logic                     fill_hold_q;
  logic                     row_fill;
  logic                     row_pass;
  logic                     row_take;
  logic                     fill_take;
  logic                     late_drop;

  assign row_expected = rows_owed_q != '0;
  assign late_due     = rows_late_q != '0;

  // In a flush, a row that has not arrived is sent as a zero row, because its read may be
  // held back until the flush ends. The late row is dropped when it comes.
  assign row_pass = chan_data.valid && row_expected && !late_due && !fill_hold_q;
  assign row_fill = row_expected && (fill_hold_q || (flush && !row_pass));

  assign gram_rows.valid = rst_n && (row_pass || row_fill);
  assign gram_rows.last  = row_fill ? row_antenna_q == AntIndexWidth'(NUM_ANT - 1) : chan_data.last;
  assign gram_rows.data  = row_fill ? '0 : chan_data.data;
  assign chan_data.ready = rst_n && (row_pass ? gram_rows.ready : !row_fill || late_due ||
                                                                  !row_expected);
  assign row_take        = gram_rows.valid && gram_rows.ready;
  assign fill_take       = row_take && row_fill;
  assign late_drop       = chan_data.valid && chan_data.ready && late_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_owed_q   <= '0;
      rows_late_q   <= '0;
      fill_hold_q   <= 1'b0;
      row_slot_q    <= '0;
      row_antenna_q <= '0;
    end else begin
      rows_owed_q <= rows_owed_q + (start ? RowCountWidth'(NUM_ANT) : '0) -
          RowCountWidth'(row_take);
      rows_late_q <= rows_late_q + LateWidth'(fill_take) - LateWidth'(late_drop);
      fill_hold_q <= row_fill && !gram_rows.ready;
      if (row_take) begin
        row_antenna_q <= row_antenna_q + AntIndexWidth'(1);
        if (row_antenna_q == AntIndexWidth'(NUM_ANT - 1)) begin
          row_slot_q <= row_slot_q + PrbSlotWidth'(1);
        end
      end
    end
  end

  assign h_wr_en       = row_take;
  assign h_wr_addr     = {row_slot_q, row_antenna_q};
  assign h_wr_data     = row_fill ? '0 : chan_data.data.data[NUM_LAYER*CplxWidth-1:0];
  assign row_error     = row_take && !row_fill && chan_data.data.error;
  assign row_error_job = slot_meta[row_slot_q].job;

  logic unused_fields;
  assign unused_fields = ^{chan_data.data.tag, chan_data.data.data, job};

endmodule
