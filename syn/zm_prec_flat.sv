// ============================================================================
// zm_prec_flat.sv : zm_prec with flat ports for synthesis
// ============================================================================

`include "zm_flat_ports.svh"

module zm_prec_flat
  import zm_pkg::*;
  import zm_prec_pkg::*;
#(
    parameter int unsigned NUM_ANT    = 64,
    parameter int unsigned NUM_LAYER  = 16,
    parameter int unsigned NUM_SYMBOL = NumSymbol
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            weight_in_valid,
    output logic                            weight_in_ready,
    input  logic                            weight_in_last,
    input  weight_beat_t                    weight_in_data,
    input  logic                            dl_in_valid,
    output logic                            dl_in_ready,
    input  logic                            dl_in_last,
    input  dl_beat_t                        dl_in_data,
    output logic                            dliq_out_valid,
    input  logic                            dliq_out_ready,
    output logic                            dliq_out_last,
    output dliq_beat_t                      dliq_out_data,
    output logic                            event_out_valid,
    input  logic                            event_out_ready,
    output logic                            event_out_last,
    output prec_event_t                     event_out_data,
    input  logic                            abort_valid,
    input  logic         [    TagWidth-1:0] abort_tag,
    output logic         [SlotNumWidth-1:0] query_slot,
    input  logic                            query_queued,
    output logic         [             1:0] free_buffers,
    output logic                            slot_seen,
    output logic                            framing_error,
    output logic                            slot_discard,
    input  logic                            flush
);

  `ZM_FLAT_STREAM_IN(weight_in, weight_in, weight_beat_t)
  `ZM_FLAT_STREAM_IN(dl_in, dl_in, dl_beat_t)
  `ZM_FLAT_STREAM_OUT(dliq_out, dliq_out, dliq_beat_t)
  `ZM_FLAT_STREAM_OUT(event_out, event_out, prec_event_t)

  zm_prec #(
      .NUM_ANT(NUM_ANT),
      .NUM_LAYER(NUM_LAYER),
      .NUM_SYMBOL(NUM_SYMBOL)
  ) u_prec (
      .clk          (clk),
      .rst_n        (rst_n),
      .weight_in    (weight_in),
      .dl_in        (dl_in),
      .dliq_out     (dliq_out),
      .event_out    (event_out),
      .abort_valid  (abort_valid),
      .abort_tag    (abort_tag),
      .query_slot   (query_slot),
      .query_queued (query_queued),
      .free_buffers (free_buffers),
      .slot_seen    (slot_seen),
      .framing_error(framing_error),
      .slot_discard (slot_discard),
      .flush        (flush)
  );

endmodule
