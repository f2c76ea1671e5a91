// ============================================================================
// zm_sched_spill.sv : Gram spill writes and pass-1 Gram reload
// ============================================================================

module zm_sched_spill
  import zm_pkg::*;
  import zm_sched_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [AxiAddrWidth-1:0] spill_base,

    // Spill sets
    input  logic                  set_take_valid,
    input  logic [EntryWidth-1:0] set_take_entry,
    input  logic [  NumEntry-1:0] set_free,
    output logic [  NumEntry-1:0] set_blocked,

    // Gram beats and the job that owns them
          zm_stream_if.sink                  gram_spill,
    input logic                              beat_keep,
    input logic             [  JobWidth-1:0] beat_job,
    input logic             [EntryWidth-1:0] beat_entry,

    // Spill writes
           zm_stream_if.source                spill_wr_req,
           zm_stream_if.source                spill_wr_data,
           zm_stream_if.sink                  spill_wr_rsp,
    output logic                              write_error_valid,
    output logic               [JobWidth-1:0] write_error_job,
    output logic               [NumEntry-1:0] write_pending,

    // Reload
    input  logic                                reload_valid,
    input  logic               [  JobWidth-1:0] reload_job,
    input  logic               [EntryWidth-1:0] reload_entry,
    input  weight_job_t                         reload_rec,
           zm_stream_if.source                  spill_rd_req,
           zm_stream_if.sink                    spill_rd_data,
           zm_stream_if.source                  fb_gram,
    output logic                                read_error_valid,
    output logic               [  JobWidth-1:0] read_error_job,

    output logic busy
);

  import zm_gram_pkg::gram_beat_t;

  localparam int unsigned Entries = NUM_LAYER * (NUM_LAYER + 1) / 2;
  localparam int unsigned PerBeat = NUM_ANT / 8;
  localparam int unsigned GramBeats = Entries / PerBeat;
  localparam int unsigned RecordBeats = 9;
  localparam int unsigned WordsPerRecordBeat = AxiDataWidth / CplxWidth;
  localparam int unsigned RecordBeatWidth = $clog2(RecordBeats);
  localparam int unsigned GramBeatWidth = zm_gram_pkg::BeatIdxWidth;
  localparam int unsigned NumSet = 3;
  localparam int unsigned SetWidth = $clog2(NumSet);
  localparam int unsigned OutstandingWidth = 8;
  localparam int unsigned RspDepth = 32;
  localparam int unsigned TrackDepth = 4;
  localparam int unsigned SetShift = 19;

  typedef cplx16_t [Entries-1:0] record_t;

  // Record beat r of a Gram and its exponent
  function automatic logic [AxiDataWidth-1:0] record_beat(record_t entries, logic signed [7:0] exp,
                                                          logic [RecordBeatWidth-1:0] r);
    logic [AxiDataWidth-1:0] data;
    data = '0;
    for (int w = 0; w < WordsPerRecordBeat; w++) begin
      for (int n = w; n < Entries; n += WordsPerRecordBeat) begin
        if (RecordBeatWidth'(n / WordsPerRecordBeat) == r)
          data[CplxWidth*w+:CplxWidth] = entries[n];
      end
    end
    if (r == RecordBeatWidth'(RecordBeats - 1)) data[263:256] = exp;
    return data;
  endfunction

  // Granule offset 576 u within a set
  function automatic logic [SetShift-1:0] granule_offset(logic [GranuleWidth-1:0] u);
    return (SetShift'(u) << 9) + (SetShift'(u) << 6);
  endfunction

  // --------------------------------------------------------------------------
  // Spill sets
  // --------------------------------------------------------------------------
  // An entry takes the lowest set that no entry holds. A set held by a slot
  // that has not arrived is passed over, which keeps a later slot from
  // waiting for it while that later slot holds the sequencer.
  logic [NumEntry-1:0][SetWidth-1:0] entry_set;
  logic [NumEntry-1:0]               set_held;
  logic [  NumSet-1:0]               set_used;
  logic                              set_found;
  logic [SetWidth-1:0]               set_next;
  logic                              set_take;

  always_comb begin
    set_used = '0;
    for (int e = 0; e < NumEntry; e++) begin
      if (set_held[e]) set_used[entry_set[e]] = 1'b1;
    end
    set_found = 1'b0;
    set_next  = '0;
    for (int k = NumSet - 1; k >= 0; k--) begin
      if (!set_used[k]) begin
        set_found = 1'b1;
        set_next  = SetWidth'(k);
      end
    end
    for (int e = 0; e < NumEntry; e++) set_blocked[e] = !set_held[e] && !set_found;
  end

  assign set_take = set_take_valid && !set_held[set_take_entry] && set_found;

  // A set freed in the cycle of its take is freed, because the entry's jobs
  // fail in that cycle and their Grams are not spilled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_held <= '0;
    end else begin
      if (set_take) set_held[set_take_entry] <= 1'b1;
      for (int e = 0; e < NumEntry; e++) begin
        if (set_free[e]) set_held[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (set_take) entry_set[set_take_entry] <= set_next;
  end

  // --------------------------------------------------------------------------
  // Record assembly
  // --------------------------------------------------------------------------
  gram_beat_t                            beat;
  logic                                  beat_take;
  logic                                  beat_first;
  logic                                  beat_final;
  logic                                  keep_now;
  logic                                  keeping;
  logic                                  sending;
  logic                                  send_req;
  logic        [    RecordBeatWidth-1:0] send_beat;
  record_t                               write_entries;
  logic signed [                    7:0] write_exp;
  logic        [           JobWidth-1:0] write_job;
  logic        [         EntryWidth-1:0] write_entry;
  logic        [       AxiAddrWidth-1:0] write_offset;
  logic        [                   32:0] write_low;
  logic        [       AxiAddrWidth-1:0] write_addr;
  logic        [                    1:0] write_addr_stage;
  logic                                  rsp_room;
  logic                                  rsp_valid;
  logic        [JobWidth+EntryWidth-1:0] rsp_head;
  logic                                  rsp_take;
  logic                                  wr_req_take;

  assign beat             = gram_spill.data;
  assign beat_first       = beat.beat == '0;
  assign beat_final       = beat.beat == GramBeatWidth'(GramBeats - 1);
  assign keep_now         = beat_first ? beat_keep : keeping;

  // A new record waits until the previous one has left
  assign gram_spill.ready = rst_n && !(beat_first && (sending || send_req));
  assign beat_take        = gram_spill.valid && gram_spill.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keeping          <= 1'b0;
      sending          <= 1'b0;
      send_req         <= 1'b0;
      send_beat        <= '0;
      write_addr_stage <= '0;
    end else begin
      write_addr_stage <= {write_addr_stage[0], beat_take && beat_first && beat_keep};
      if (beat_take && beat_first) keeping <= beat_keep;
      if (beat_take && beat_final && keep_now) begin
        sending   <= 1'b1;
        send_req  <= 1'b1;
        send_beat <= '0;
      end else begin
        if (wr_req_take) send_req <= 1'b0;
        if (spill_wr_data.valid && spill_wr_data.ready) begin
          send_beat <= send_beat + 1'b1;
          if (send_beat == RecordBeatWidth'(RecordBeats - 1)) sending <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && keep_now) begin
      for (int b = 0; b < GramBeats; b++) begin
        if (beat.beat == GramBeatWidth'(b))
          write_entries[PerBeat*b+:PerBeat] <= beat.entry[PerBeat-1:0];
      end
      write_exp <= beat.exp;
    end
    if (beat_take && beat_first && beat_keep) begin
      write_job    <= beat_job;
      write_entry  <= beat_entry;
      write_offset <= AxiAddrWidth'({entry_set[beat_entry], granule_offset(beat.tag.granule)});
    end
    if (write_addr_stage[0]) write_low <= {1'b0, spill_base[31:0]} + {1'b0, write_offset[31:0]};
    if (write_addr_stage[1]) begin
      write_addr <= {spill_base[63:32] + write_offset[63:32] + 32'(write_low[32]), write_low[31:0]};
    end
  end

  // --------------------------------------------------------------------------
  // Spill write requests and responses
  // --------------------------------------------------------------------------
  assign spill_wr_req.valid      = send_req && rsp_room;
  assign spill_wr_req.last       = 1'b1;
  assign spill_wr_req.data.addr  = write_addr;
  assign spill_wr_req.data.beats = 8'(RecordBeats);
  assign wr_req_take             = spill_wr_req.valid && spill_wr_req.ready;

  assign spill_wr_data.valid     = sending;
  assign spill_wr_data.last      = send_beat == RecordBeatWidth'(RecordBeats - 1);
  assign spill_wr_data.data.data = record_beat(write_entries, write_exp, send_beat);
  assign spill_wr_data.data.strb = '1;

  zm_fifo #(
      .WIDTH(JobWidth + EntryWidth),
      .DEPTH(RspDepth)
  ) u_rsp_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_req_take),
      .in_ready (rsp_room),
      .in_data  ({write_job, write_entry}),
      .out_valid(rsp_valid),
      .out_ready(rsp_take),
      .out_data (rsp_head),
      .count    ()
  );

  assign spill_wr_rsp.ready = rst_n && rsp_valid;
  assign rsp_take           = spill_wr_rsp.valid && spill_wr_rsp.ready;
  assign write_error_valid  = rsp_take && spill_wr_rsp.data;
  assign write_error_job    = rsp_head[EntryWidth+:JobWidth];

  // Outstanding writes per entry, from the first beat of a record
  logic [NumEntry-1:0][OutstandingWidth-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int e = 0; e < NumEntry; e++) begin
        outstanding[e] <= outstanding[e] +
            OutstandingWidth'(beat_take && beat_first && beat_keep && beat_entry == EntryWidth'(e)) -
            OutstandingWidth'(rsp_take && rsp_head[EntryWidth-1:0] == EntryWidth'(e));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NumEntry; e++) write_pending[e] = outstanding[e] != '0;
  end

  // --------------------------------------------------------------------------
  // Reload queue
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [JobWidth-1:0]      job;
    logic [EntryWidth-1:0]    entry;
    logic [TagWidth-1:0]      tag;
    logic                     buffer;
    logic [LayerCntWidth-1:0] num_layers;
    logic                     wide;
    logic [PrbWidth-1:0]      prb_start;
    logic [PrbWidth-1:0]      prb_count;
  } reload_t;

  typedef struct packed {
    logic [JobWidth-1:0]      job;
    logic [TagWidth-1:0]      tag;
    logic                     buffer;
    logic [LayerCntWidth-1:0] num_layers;
    logic [GranuleWidth-1:0]  granule;
  } track_t;

  typedef enum logic [2:0] {
    RD_IDLE   = 3'd0,
    RD_BOUNDS = 3'd1,
    RD_LIMIT  = 3'd2,
    RD_OFFSET = 3'd3,
    RD_LOW    = 3'd4,
    RD_HIGH   = 3'd5,
    RD_SEND   = 3'd6
  } read_state_e;

  reload_t                        reload_in;
  reload_t                        head;
  logic                           head_valid;
  logic                           reload_room;
  logic                           head_take;
  read_state_e                    read_state;
  reload_t                        current;
  logic        [GranuleWidth-1:0] unit;
  logic        [GranuleWidth-1:0] unit_end;
  logic        [      PrbWidth:0] prb_end;
  logic        [AxiAddrWidth-1:0] read_offset;
  logic        [            32:0] read_low;
  logic        [AxiAddrWidth-1:0] read_addr;
  logic                           track_room;
  logic                           track_valid;
  track_t                         track_head;
  logic                           track_take;
  logic                           rd_req_take;

  assign reload_in = '{
          job: reload_job,
          entry: reload_entry,
          tag: reload_rec.tag,
          buffer: reload_rec.buffer,
          num_layers: reload_rec.num_layers,
          wide: reload_rec.granule == 4'd12,
          prb_start: reload_rec.prb_start,
          prb_count: reload_rec.prb_count
      };

  zm_fifo #(
      .WIDTH($bits(reload_t)),
      .DEPTH(MaxJobPerSlot)
  ) u_reload_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reload_valid && reload_rec.pass == 2'd1),
      .in_ready (reload_room),
      .in_data  (reload_in),
      .out_valid(head_valid),
      .out_ready(head_take),
      .out_data (head),
      .count    ()
  );

  // Reads of an entry follow every spill write response of that entry
  assign head_take   = read_state == RD_IDLE && head_valid && outstanding[head.entry] == '0;
  assign rd_req_take = spill_rd_req.valid && spill_rd_req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= RD_IDLE;
    end else begin
      unique case (read_state)
        RD_IDLE:   if (head_take) read_state <= RD_BOUNDS;
        RD_BOUNDS: read_state <= RD_LIMIT;
        RD_LIMIT:  read_state <= RD_OFFSET;
        RD_OFFSET: read_state <= RD_LOW;
        RD_LOW:    read_state <= RD_HIGH;
        RD_HIGH:   read_state <= RD_SEND;
        RD_SEND: begin
          if (rd_req_take) begin
            read_state <= unit + (current.wide ? GranuleWidth'(3) : GranuleWidth'(1)) >= unit_end ?
                RD_IDLE : RD_OFFSET;
          end
        end
        default:   read_state <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (head_take) current <= head;
    if (read_state == RD_BOUNDS) begin
      unit    <= (GranuleWidth'(current.prb_start) << 1) + GranuleWidth'(current.prb_start);
      prb_end <= {1'b0, current.prb_start} + {1'b0, current.prb_count};
    end
    if (read_state == RD_LIMIT) unit_end <= (GranuleWidth'(prb_end) << 1) + GranuleWidth'(prb_end);
    if (read_state == RD_OFFSET) begin
      read_offset <= AxiAddrWidth'({entry_set[current.entry], granule_offset(unit)});
    end
    if (read_state == RD_LOW) read_low <= {1'b0, spill_base[31:0]} + {1'b0, read_offset[31:0]};
    if (read_state == RD_HIGH) begin
      read_addr <= {spill_base[63:32] + read_offset[63:32] + 32'(read_low[32]), read_low[31:0]};
    end
    if (rd_req_take) unit <= unit + (current.wide ? GranuleWidth'(3) : GranuleWidth'(1));
  end

  assign spill_rd_req.valid      = read_state == RD_SEND && track_room;
  assign spill_rd_req.last       = 1'b1;
  assign spill_rd_req.data.addr  = read_addr;
  assign spill_rd_req.data.beats = 8'(RecordBeats);
  assign spill_rd_req.data.tag   = current.tag;

  zm_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TrackDepth)
  ) u_track_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rd_req_take),
      .in_ready(track_room),
      .in_data(track_t
'{
          job: current.job,
          tag: current.tag,
          buffer: current.buffer,
          num_layers: current.num_layers,
          granule: unit
      }
      ),
      .out_valid(track_valid),
      .out_ready(track_take),
      .out_data(track_head),
      .count()
  );

  // --------------------------------------------------------------------------
  // Record unpacking
  // --------------------------------------------------------------------------
  logic                              read_full;
  logic        [RecordBeatWidth-1:0] read_beat;
  logic                              read_error;
  record_t                           read_entries;
  logic signed [                7:0] read_exp;
  logic        [  GramBeatWidth-1:0] out_beat;
  logic                              data_take;
  logic                              out_take;

  assign spill_rd_data.ready = rst_n && !read_full;
  assign data_take           = spill_rd_data.valid && spill_rd_data.ready;
  assign read_error_valid    = data_take && spill_rd_data.data.error && track_valid;
  assign read_error_job      = track_head.job;
  assign out_take            = fb_gram.valid && fb_gram.ready;
  assign track_take          = out_take && out_beat == GramBeatWidth'(GramBeats - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_full  <= 1'b0;
      read_beat  <= '0;
      read_error <= 1'b0;
      out_beat   <= '0;
    end else begin
      if (data_take) begin
        read_beat <= read_beat == RecordBeatWidth'(RecordBeats - 1) ? '0 : read_beat + 1'b1;
        if (read_beat == '0) read_error <= spill_rd_data.data.error;
        else if (spill_rd_data.data.error) read_error <= 1'b1;
        if (read_beat == RecordBeatWidth'(RecordBeats - 1)) read_full <= 1'b1;
      end
      if (out_take) begin
        out_beat <= track_take ? '0 : out_beat + 1'b1;
        if (track_take) read_full <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_take) begin
      for (int n = 0; n < Entries; n++) begin
        if (RecordBeatWidth'(n / WordsPerRecordBeat) == read_beat) begin
          read_entries[n] <= spill_rd_data.data.data[CplxWidth*(n%WordsPerRecordBeat)+:CplxWidth];
        end
      end
      if (read_beat == RecordBeatWidth'(RecordBeats - 1))
        read_exp <= spill_rd_data.data.data[263:256];
    end
  end

  always_comb begin
    fb_gram.valid               = read_full && track_valid;
    fb_gram.last                = out_beat == GramBeatWidth'(GramBeats - 1);
    fb_gram.data                = '0;
    fb_gram.data.tag.error      = read_error;
    fb_gram.data.tag.num_layers = track_head.num_layers;
    fb_gram.data.tag.buffer     = track_head.buffer;
    fb_gram.data.tag.granule    = track_head.granule;
    fb_gram.data.tag.job_tag    = track_head.tag;
    fb_gram.data.tag.client     = CLIENT_FEEDBACK;
    fb_gram.data.exp            = read_exp;
    fb_gram.data.beat           = out_beat;
    for (int b = 0; b < GramBeats; b++) begin
      if (out_beat == GramBeatWidth'(b))
        fb_gram.data.entry[PerBeat-1:0] = read_entries[PerBeat*b+:PerBeat];
    end
  end

  assign busy = sending || read_state != RD_IDLE || head_valid || track_valid || rsp_valid ||
                read_full || read_beat != '0;

  logic unused_inputs;
  assign unused_inputs = ^{gram_spill.last, spill_wr_rsp.last, spill_rd_data.last,
                           spill_rd_data.data.tag, beat.tag, reload_rec};

endmodule
