// ============================================================================
// zm_ingest_frame.sv : antenna stream framing, slot binding and credits
// ============================================================================

module zm_ingest_frame
  import zm_pkg::*;
  import zm_ingest_pkg::*;
#(
    parameter int unsigned NUM_ANT        = 64,
    parameter int unsigned NUM_SUBCARRIER = NumSubcarrier
) (
    input logic clk,
    input logic rst_n,

    zm_stream_if.sink   ul,
    zm_stream_if.source query,
    zm_stream_if.sink   answer,

    input logic    release_valid,
    input region_t release_region,

    output logic        symbol_done_valid,
    output region_t     symbol_done,
    output logic        slot_event_valid,
    output slot_event_t slot_event,

    output logic                          write_valid,
    output beat_write_t                   write_beat,
    output logic        [  AxisWidth-1:0] write_data     [NumRegion],
    output logic        [  NumRegion-1:0] region_released,
    output logic                          open_valid,
    output logic        [RegionWidth-1:0] open_region
);

  localparam int unsigned NumGroup = NUM_ANT / AntPerBeat;
  localparam int unsigned NumPrbParam = NUM_SUBCARRIER / ScPerPrb;

  typedef enum logic [2:0] {
    ST_IDLE    = 3'd0,
    ST_DISCARD = 3'd1,
    ST_QUERY   = 3'd2,
    ST_ANSWER  = 3'd3,
    ST_FIRST   = 3'd4,
    ST_WRITE   = 3'd5
  } state_e;

  state_e                          state;
  ul_beat_t                        hold_beat;
  logic                            hold_last;
  logic                            buffer_q;
  logic     [    SlotNumWidth-1:0] slot_num_q;
  logic     [     RegionWidth-1:0] region_q;
  logic     [     SymbolWidth-1:0] symbol_q;
  logic     [SampleGroupWidth-1:0] group_q;
  logic     [         ScWidth-1:0] subcarrier_q;
  logic     [        PrbWidth-1:0] prb_q;
  logic     [                 3:0] prb_offset_q;
  logic     [   ExpIndexWidth-1:0] exp_base_q;
  logic                            region_held_q;
  logic     [       NumRegion-1:0] released_q;

  ul_beat_t                        beat;
  logic                            beat_last;
  logic                            beat_valid;
  logic                            symbol_start;
  logic                            region_free;
  logic                            take;
  logic                            error_start;
  logic                            error_last;
  logic                            error;
  logic                            store;
  logic                            group_end;
  logic                            symbol_end;
  logic                            new_slot;
  logic                            slot_begin;
  logic     [     RegionWidth-1:0] release_index;

  // --------------------------------------------------------------------------
  // Beat under test
  // --------------------------------------------------------------------------
  always_comb begin
    beat       = (state == ST_FIRST) ? hold_beat : ul.data;
    beat_last  = (state == ST_FIRST) ? hold_last : ul.last;
    beat_valid = (state == ST_FIRST) || (state == ST_WRITE && ul.valid);
  end

  // A misframed beat is taken and dropped without waiting for its region, so
  // a slot start at a symbol boundary resynchronizes even while the region
  // is still held. The ready path therefore depends on TLAST and TUSER.
  assign symbol_start = subcarrier_q == '0 && group_q == '0;
  assign region_free  = !symbol_start || released_q[region_q];
  assign error_start  = state == ST_WRITE && beat.user.slot_start;
  assign error_last   = beat_last != (subcarrier_q == ScWidth'(NUM_SUBCARRIER - 1));
  assign take         = beat_valid && (region_free || error_start || error_last);
  assign error        = take && (error_start || error_last);
  assign store        = take && !error;
  assign group_end    = subcarrier_q == ScWidth'(NUM_SUBCARRIER - 1);
  assign symbol_end   = group_end && group_q == SampleGroupWidth'(NumGroup - 1);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  always_comb begin
    case (state)
      ST_IDLE, ST_DISCARD: ul.ready = rst_n;
      ST_WRITE:            ul.ready = rst_n && (region_free || error_start || error_last);
      default:             ul.ready = 1'b0;
    endcase
  end

  assign new_slot            = (state == ST_IDLE || state == ST_DISCARD) && ul.valid && ul.data.user.slot_start;
  assign slot_begin = new_slot || (take && error_start);

  assign query.valid = rst_n && state == ST_QUERY;
  assign query.last = 1'b1;
  assign query.data.slot_num = slot_num_q;
  assign answer.ready = rst_n && state == ST_ANSWER;

  logic unused_answer_last;
  assign unused_answer_last = answer.last;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE, ST_DISCARD: begin
          if (new_slot) begin
            state <= ST_QUERY;
          end else if (ul.valid) begin
            state <= ST_DISCARD;
          end
        end
        ST_QUERY: begin
          if (query.ready) state <= ST_ANSWER;
        end
        ST_ANSWER: begin
          if (answer.valid) state <= answer.data.accept ? ST_FIRST : ST_DISCARD;
        end
        default: begin
          if (error) begin
            state <= error_start ? ST_QUERY : ST_DISCARD;
          end else if (store && symbol_end && symbol_q == SymbolWidth'(NumSymbol - 1)) begin
            state <= ST_IDLE;
          end else if (store) begin
            state <= ST_WRITE;
          end
        end
      endcase
    end
  end

  // Slot start beat, kept while the binding is asked for. A slot start that
  // interrupts a slot ends that slot and is kept in the same way.
  always_ff @(posedge clk) begin
    if (slot_begin) begin
      hold_beat  <= ul.data;
      hold_last  <= ul.last;
      slot_num_q <= ul.data.user.slot_num;
    end
  end

  // --------------------------------------------------------------------------
  // Position in the slot
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_q      <= 1'b0;
      region_q      <= '0;
      symbol_q      <= '0;
      group_q       <= '0;
      subcarrier_q  <= '0;
      prb_q         <= '0;
      prb_offset_q  <= '0;
      exp_base_q    <= '0;
      region_held_q <= 1'b0;
    end else if (state == ST_ANSWER && answer.valid) begin
      buffer_q      <= answer.data.buffer;
      region_q      <= answer.data.buffer ? RegionWidth'(NumSymbol) : '0;
      symbol_q      <= '0;
      group_q       <= '0;
      subcarrier_q  <= '0;
      prb_q         <= '0;
      prb_offset_q  <= '0;
      exp_base_q    <= answer.data.buffer ? ExpIndexWidth'(NumSymbol * NumPrbParam) : '0;
      region_held_q <= 1'b0;
    end else if (error) begin
      region_held_q <= 1'b0;
    end else if (store) begin
      if (symbol_start) region_held_q <= 1'b1;
      if (group_end) begin
        subcarrier_q <= '0;
        prb_q        <= '0;
        prb_offset_q <= '0;
        if (symbol_end) begin
          group_q       <= '0;
          symbol_q      <= symbol_q + 1'b1;
          region_q      <= region_q + 1'b1;
          exp_base_q    <= exp_base_q + ExpIndexWidth'(NumPrbParam);
          region_held_q <= 1'b0;
        end else begin
          group_q <= group_q + 1'b1;
        end
      end else begin
        subcarrier_q <= subcarrier_q + 1'b1;
        if (prb_offset_q == 4'(ScPerPrb - 1)) begin
          prb_offset_q <= '0;
          prb_q        <= prb_q + 1'b1;
        end else begin
          prb_offset_q <= prb_offset_q + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Region credits
  // --------------------------------------------------------------------------
  // A region whose symbol was cut short by a framing error was never announced
  // to the readers, so it is returned to the released state here.
  assign release_index = release_region.buffer ?
      RegionWidth'(NumSymbol) + RegionWidth'(release_region.symbol) :
      RegionWidth'(release_region.symbol);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      released_q <= '1;
    end else begin
      if (release_valid && 32'(release_region.symbol) < NumSymbol) begin
        released_q[release_index] <= 1'b1;
      end
      if (error && region_held_q) begin
        released_q[region_q] <= 1'b1;
      end
      if (store && symbol_start) begin
        released_q[region_q] <= 1'b0;
      end
    end
  end

  assign region_released = released_q;
  assign open_valid      = region_held_q;
  assign open_region     = region_q;

  // --------------------------------------------------------------------------
  // Store write
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= store;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      write_beat.region     <= region_q;
      write_beat.group      <= group_q;
      write_beat.subcarrier <= subcarrier_q;
      write_beat.exp_write  <= prb_offset_q == '0;
      write_beat.exp_index  <= exp_base_q + ExpIndexWidth'(prb_q);
      write_beat.exponent   <= beat.user.exponent;
    end
  end

  // Each region has its own copy of the beat data, so that no register
  // drives the data pins of every antenna macro. A copy loads in every cycle
  // its region is current, and the store reads it only after a stored beat.
  for (genvar r = 0; r < NumRegion; r++) begin : g_write_data
    always_ff @(posedge clk) begin
      if (region_q == RegionWidth'(r)) begin
        write_data[r] <= beat.data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      symbol_done_valid <= 1'b0;
      slot_event_valid  <= 1'b0;
    end else begin
      symbol_done_valid <= store && symbol_end;
      slot_event_valid  <= (state == ST_ANSWER && answer.valid) || error ||
          (state == ST_IDLE && ul.valid && !new_slot);
    end
  end

  always_ff @(posedge clk) begin
    if (store && symbol_end) begin
      symbol_done.buffer <= buffer_q;
      symbol_done.symbol <= symbol_q;
    end
    if (state == ST_ANSWER) begin
      slot_event.kind     <= answer.data.accept ? SLOT_ACCEPTED : SLOT_DROPPED;
      slot_event.buffer   <= answer.data.buffer;
      slot_event.slot_num <= slot_num_q;
    end else if (state == ST_IDLE) begin
      slot_event.kind     <= SLOT_STRAY;
      slot_event.buffer   <= 1'b0;
      slot_event.slot_num <= '0;
    end else begin
      slot_event.kind     <= SLOT_CORRUPT;
      slot_event.buffer   <= buffer_q;
      slot_event.slot_num <= slot_num_q;
    end
  end

endmodule
