// ============================================================================
// zm_gram_outq.sv : Gram beat queues per direction
// ============================================================================

module zm_gram_outq #(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    // Reservation at the grant
    input  logic [1:0] reserve,
    output logic [1:0] room,

    // Beats from the read-out
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic                    in_last,
    input  zm_gram_pkg::gram_beat_t in_beat,

    zm_stream_if.source ul_out,
    zm_stream_if.source spill_out,
    zm_stream_if.source dl_out
);

  import zm_pkg::*;
  import zm_gram_pkg::*;

  localparam int unsigned Ul = 0;
  localparam int unsigned Dl = 1;
  localparam int unsigned EntryBeat = NUM_ANT / AntPerGroup;
  localparam int unsigned NumEntry = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned MatrixBeats = NumEntry / EntryBeat;
  localparam int unsigned MatricesPerQueue = 3;
  localparam int unsigned QueueDepth = MatricesPerQueue * MatrixBeats;
  localparam int unsigned CreditWidth = $clog2(QueueDepth + 1);
  localparam int unsigned BeatWidth = $bits(gram_beat_t);

  logic                         in_downlink;
  logic       [            1:0] push;
  logic       [            1:0] queue_in_ready;
  logic       [            1:0] head_valid;
  logic       [            1:0] head_last;
  gram_beat_t                   head_beat      [2];
  logic       [            1:0] pop;
  logic       [CreditWidth-1:0] credit_q       [2];
  logic       [CreditWidth-1:0] count          [2];

  assign in_downlink = in_beat.tag.client == CLIENT_DOWNLINK;
  assign push[Ul]    = in_valid && !in_downlink;
  assign push[Dl]    = in_valid && in_downlink;
  assign in_ready    = in_downlink ? queue_in_ready[Dl] : queue_in_ready[Ul];

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  for (genvar d = 0; d < 2; d++) begin : g_queue
    logic [BeatWidth:0] head_word;

    zm_fifo #(
        .WIDTH(BeatWidth + 1),
        .DEPTH(QueueDepth)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[d]),
        .in_ready (queue_in_ready[d]),
        .in_data  ({in_last, in_beat}),
        .out_valid(head_valid[d]),
        .out_ready(pop[d]),
        .out_data (head_word),
        .count    (count[d])
    );

    assign head_last[d] = head_word[BeatWidth];
    assign head_beat[d] = head_word[BeatWidth-1:0];
  end

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  // A grant reserves the beats of one matrix, returned one by one as they leave
  for (genvar d = 0; d < 2; d++) begin : g_credit
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit_q[d] <= CreditWidth'(QueueDepth);
      end else begin
        credit_q[d] <= credit_q[d] - (reserve[d] ? CreditWidth'(MatrixBeats) : '0)
                     + CreditWidth'(pop[d]);
      end
    end

    assign room[d] = rst_n && (credit_q[d] >= CreditWidth'(MatrixBeats));
  end

  // --------------------------------------------------------------------------
  // Uplink fork to the inverter feed and the spill writer
  // --------------------------------------------------------------------------
  logic gram_sent_q;
  logic spill_sent_q;

  assign pop[Ul] = rst_n && head_valid[Ul] && (gram_sent_q || ul_out.ready)
                && (spill_sent_q || spill_out.ready);

  assign ul_out.valid = rst_n && head_valid[Ul] && !gram_sent_q;
  assign ul_out.last = head_last[Ul];
  assign ul_out.data = head_beat[Ul];
  assign spill_out.valid = rst_n && head_valid[Ul] && !spill_sent_q;
  assign spill_out.last = head_last[Ul];
  assign spill_out.data = head_beat[Ul];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gram_sent_q  <= 1'b0;
      spill_sent_q <= 1'b0;
    end else if (pop[Ul]) begin
      gram_sent_q  <= 1'b0;
      spill_sent_q <= 1'b0;
    end else begin
      gram_sent_q  <= gram_sent_q || (ul_out.valid && ul_out.ready);
      spill_sent_q <= spill_sent_q || (spill_out.valid && spill_out.ready);
    end
  end

  // --------------------------------------------------------------------------
  // Downlink
  // --------------------------------------------------------------------------
  assign pop[Dl]      = rst_n && head_valid[Dl] && dl_out.ready;
  assign dl_out.valid = rst_n && head_valid[Dl];
  assign dl_out.last  = head_last[Dl];
  assign dl_out.data  = head_beat[Dl];

endmodule
