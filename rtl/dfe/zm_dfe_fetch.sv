// ============================================================================
// zm_dfe_fetch.sv : mf reads, granule operand loads and RE issue
// ============================================================================

module zm_dfe_fetch
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned XAddrWidth = $clog2(2 * UnitCount * NUM_LAYER / 8),
    localparam int unsigned SWordWidth = ScalarWidth * NUM_LAYER,
    localparam int unsigned PairWords  = NUM_LAYER / 2
) (
    input logic clk,
    input logic rst_n,

    input  logic    read_cmd_valid,
    input  eq_cmd_t read_cmd,
    output logic    read_cmd_pop,
    input  logic    load_cmd_valid,
    input  eq_cmd_t load_cmd,
    output logic    load_cmd_pop,

    zm_mem_if.requester mf_rd,
    zm_stream_if.source eq_done,

    output logic                       x_rd_en,
    output logic [     XAddrWidth-1:0] x_rd_addr,
    input  logic [     XWordWidth-1:0] x_rd_data[XBanks],
    output logic                       s_rd_en,
    output logic [ScalarAddrWidth-1:0] s_rd_addr,
    input  logic [     SWordWidth-1:0] s_rd_data,

    input  logic [TurnCountWidth-1:0] free_rows,
    output logic                      claim,
    output logic [TurnCountWidth-1:0] claim_rows,

    output logic                                              issue_want,
    input  logic                                              array_free,
    output logic                                              issue,
    output logic                                              issue_entry,
    output mf_word_t                                          issue_mf,
    output logic                                              issue_last,
    output logic     [1:0][    PairWords-1:0][XWordWidth-1:0] entry_words,
    output logic     [1:0][   SWordWidth-1:0]                 entry_scalars,
    output logic     [1:0][LayerCntWidth-1:0]                 entry_layers
);

  localparam int unsigned MfDepth = 8;
  localparam int unsigned MfCountWidth = $clog2(MfDepth + 1);
  localparam int unsigned ReadCycles = NUM_LAYER / 8;
  localparam int unsigned CycleWidth = (ReadCycles > 1) ? $clog2(ReadCycles) : 1;
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned CountWidth = 13;

  typedef struct packed {
    eq_done_t           record;
    logic [ScWidth-1:0] rows;
  } pending_t;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_LOADING,
    ENTRY_READY
  } entry_state_e;

  // --------------------------------------------------------------------------
  // mf reads
  // --------------------------------------------------------------------------
  logic                               reading_q;
  logic                               read_buffer_q;
  logic     [        SymbolWidth-1:0] read_symbol_q;
  logic     [            ScWidth-1:0] subcarrier_q;
  logic     [            ScWidth-1:0] subcarrier_end_q;
  logic     [       MfCountWidth-1:0] in_flight_q;
  logic     [       MfCountWidth-1:0] mf_count;
  logic                               credit_ok;
  logic                               read_start;
  logic                               read_granted;
  logic                               pending_ready;
  pending_t                           pending_in;
  logic                               pending_valid;
  pending_t                           pending_head;
  logic                               pending_pop;
  logic     [         CountWidth-1:0] returned_q;
  logic     [$clog2(DoneDepth+1)-1:0] unused_pending_count;
  logic                               mf_valid;
  logic                               mf_pop;
  logic                               unused_mf_ready;
  logic     [            ScWidth-1:0] first_subcarrier;
  logic     [            ScWidth-1:0] command_rows;

  // Fields that the reader and the loader do not read
  logic                               unused_fields;
  assign unused_fields = ^{read_cmd.final_pass, read_cmd.waveform, read_cmd.num_layers,
                           read_cmd.granule, read_cmd.modulation, load_cmd.tag, load_cmd.symbol,
                           load_cmd.pass, load_cmd.final_pass, load_cmd.erasure,
                           load_cmd.modulation};

  assign first_subcarrier = ScWidth'(read_cmd.prb_start) * ScWidth'(ScPerPrb);
  assign command_rows = ScWidth'(read_cmd.prb_count) * ScWidth'(ScPerPrb);
  assign credit_ok = (32'(in_flight_q) + 32'(mf_count) < MfDepth);
  assign read_start = rst_n && !reading_q && read_cmd_valid && pending_ready;
  assign read_cmd_pop = read_start;
  assign read_granted = mf_rd.req && mf_rd.gnt;

  always_comb begin
    pending_in               = '0;
    pending_in.record.tag    = read_cmd.tag;
    pending_in.record.buffer = read_cmd.buffer;
    pending_in.record.symbol = read_cmd.symbol;
    pending_in.record.pass   = read_cmd.pass;
    pending_in.rows          = read_cmd.erasure ? '0 : command_rows;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q   <= 1'b0;
      in_flight_q <= '0;
    end else begin
      if (read_start && !read_cmd.erasure) begin
        reading_q <= 1'b1;
      end else if (read_granted && subcarrier_q == subcarrier_end_q) begin
        reading_q <= 1'b0;
      end
      in_flight_q <= in_flight_q + MfCountWidth'(read_granted) - MfCountWidth'(mf_rd.rvalid);
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      read_buffer_q    <= read_cmd.buffer;
      read_symbol_q    <= read_cmd.symbol;
      subcarrier_q     <= first_subcarrier;
      subcarrier_end_q <= first_subcarrier + command_rows - ScWidth'(1);
    end else if (read_granted) begin
      subcarrier_q <= subcarrier_q + ScWidth'(1);
    end
  end

  assign mf_rd.req   = reading_q && credit_ok;
  assign mf_rd.write = 1'b0;
  assign mf_rd.addr  = {read_buffer_q, read_symbol_q, subcarrier_q};
  assign mf_rd.wdata = '0;

  zm_fifo #(
      .WIDTH(MfWordWidth),
      .DEPTH(MfDepth)
  ) u_mf_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mf_rd.rvalid),
      .in_ready (unused_mf_ready),
      .in_data  (mf_rd.rdata),
      .out_valid(mf_valid),
      .out_ready(mf_pop),
      .out_data (issue_mf),
      .count    (mf_count)
  );

  // --------------------------------------------------------------------------
  // Completion records
  // --------------------------------------------------------------------------
  zm_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(DoneDepth)
  ) u_pending (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_start),
      .in_ready (pending_ready),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(pending_pop),
      .out_data (pending_head),
      .count    (unused_pending_count)
  );

  assign eq_done.valid = rst_n && pending_valid && (returned_q >= CountWidth'(pending_head.rows));
  assign eq_done.last  = 1'b1;
  assign eq_done.data  = pending_head.record;
  assign pending_pop   = eq_done.valid && eq_done.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      returned_q <= '0;
    end else begin
      returned_q <= returned_q + CountWidth'(mf_rd.rvalid) -
          (pending_pop ? CountWidth'(pending_head.rows) : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Granule loads
  // --------------------------------------------------------------------------
  entry_state_e [                1:0]                     state_q;
  logic         [                1:0]                     entry_last_q;
  logic         [                1:0]                     entry_long_q;
  logic                                                   loading_q;
  logic                                                   load_sel_q;
  logic         [     CycleWidth-1:0]                     load_cycle_q;
  logic         [      UnitWidth-1:0]                     load_unit_q;
  logic         [      UnitWidth-1:0]                     load_first_unit_q;
  logic         [   GranuleWidth-1:0]                     load_left_q;
  logic                                                   load_buffer_q;
  logic                                                   load_long_q;
  logic                                                   load_dfts_q;
  logic         [  LayerCntWidth-1:0]                     load_layers_q;
  logic         [ TurnCountWidth-1:0]                     load_rows_q;
  logic                                                   load_issue;
  logic                                                   load_granule_end;
  logic         [ScalarAddrWidth-1:0]                     unit_base;
  logic                                                   capture_q;
  logic                                                   capture_sel_q;
  logic         [     CycleWidth-1:0]                     capture_cycle_q;
  logic                                                   capture_end_q;
  logic                                                   capture_last_q;
  logic                                                   capture_long_q;
  logic         [  LayerCntWidth-1:0]                     capture_layers_q;
  logic         [ TurnCountWidth-1:0]                     capture_rows_q;
  logic         [                1:0][TurnCountWidth-1:0] entry_rows_q;
  logic                                                   issue_free;
  logic                                                   issue_sel_q;

  assign load_cmd_pop     = rst_n && !loading_q && load_cmd_valid;
  assign load_issue       = loading_q && (load_cycle_q != '0 || state_q[load_sel_q] == ENTRY_FREE);
  assign load_granule_end = load_issue && (load_cycle_q == CycleWidth'(ReadCycles - 1));
  assign unit_base        = load_buffer_q ? ScalarAddrWidth'(UnitCount) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading_q    <= 1'b0;
      load_sel_q   <= 1'b0;
      load_cycle_q <= '0;
    end else begin
      if (load_cmd_pop) begin
        loading_q <= 1'b1;
      end else if (load_granule_end && load_left_q == GranuleWidth'(1)) begin
        loading_q <= 1'b0;
      end
      if (load_issue) begin
        load_cycle_q <= load_granule_end ? '0 : load_cycle_q + CycleWidth'(1);
      end
      if (load_granule_end) begin
        load_sel_q <= !load_sel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load_cmd_pop) begin
      load_buffer_q <= load_cmd.buffer;
      load_long_q <= (load_cmd.granule == 4'd12);
      load_dfts_q <= (load_cmd.waveform == WAVE_DFTS);
      load_layers_q <= load_cmd.num_layers;
      load_rows_q <= TurnCountWidth'(3 * load_cmd.prb_count);
      load_unit_q <= UnitWidth'(3 * load_cmd.prb_start);
      load_first_unit_q <= UnitWidth'(3 * load_cmd.prb_start);
      load_left_q       <= (load_cmd.granule == 4'd12) ? GranuleWidth'(load_cmd.prb_count) :
          GranuleWidth'(3 * load_cmd.prb_count);
    end else if (load_granule_end) begin
      load_unit_q <= load_unit_q + (load_long_q ? UnitWidth'(3) : UnitWidth'(1));
      load_left_q <= load_left_q - GranuleWidth'(1);
    end
  end

  assign x_rd_en = load_issue;
  assign x_rd_addr = XAddrWidth'(unit_base + ScalarAddrWidth'(load_unit_q)) *
      XAddrWidth'(ReadCycles) + XAddrWidth'(load_cycle_q);
  assign s_rd_en = load_issue && (load_cycle_q == '0);
  assign s_rd_addr = unit_base + ScalarAddrWidth'(load_dfts_q ? load_first_unit_q : load_unit_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_q <= 1'b0;
    end else begin
      capture_q <= load_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (load_issue) begin
      capture_sel_q    <= load_sel_q;
      capture_cycle_q  <= load_cycle_q;
      capture_end_q    <= load_granule_end;
      capture_last_q   <= (load_left_q == GranuleWidth'(1));
      capture_long_q   <= load_long_q;
      capture_layers_q <= load_layers_q;
      capture_rows_q   <= load_rows_q;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_q) begin
      for (int bank = 0; bank < XBanks; bank++) begin
        if (XBanks * int'(capture_cycle_q) + bank < PairWords) begin
          entry_words[capture_sel_q][XBanks*int'(capture_cycle_q)+bank] <= x_rd_data[bank];
        end
      end
      if (capture_cycle_q == '0) begin
        entry_scalars[capture_sel_q] <= s_rd_data;
      end
      if (capture_end_q) begin
        entry_last_q[capture_sel_q] <= capture_last_q;
        entry_long_q[capture_sel_q] <= capture_long_q;
        entry_layers[capture_sel_q] <= capture_layers_q;
        entry_rows_q[capture_sel_q] <= capture_rows_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RE issue
  // --------------------------------------------------------------------------
  logic [3:0] re_count_q;
  logic       first_re_q;
  logic       granule_end;

  // A command's first RE waits until the turn buffer has room for all its rows
  assign issue_want = rst_n && (state_q[issue_sel_q] == ENTRY_READY) && mf_valid &&
      (!first_re_q || entry_rows_q[issue_sel_q] <= free_rows);
  assign issue = issue_want && array_free;
  assign mf_pop = issue;
  assign granule_end = (re_count_q == (entry_long_q[issue_sel_q] ? 4'd11 : 4'd3));
  assign issue_free = issue && granule_end;
  assign issue_entry = issue_sel_q;
  assign issue_last = issue_free && entry_last_q[issue_sel_q];
  assign claim = issue && first_re_q;
  assign claim_rows = entry_rows_q[issue_sel_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_count_q  <= '0;
      first_re_q  <= 1'b1;
      issue_sel_q <= 1'b0;
    end else if (issue) begin
      re_count_q <= granule_end ? '0 : re_count_q + 4'd1;
      first_re_q <= issue_last;
      if (granule_end) begin
        issue_sel_q <= !issue_sel_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry states
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= {ENTRY_FREE, ENTRY_FREE};
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (load_issue && load_cycle_q == '0 && load_sel_q == 1'(e)) begin
          state_q[e] <= ENTRY_LOADING;
        end else if (capture_q && capture_end_q && capture_sel_q == 1'(e)) begin
          state_q[e] <= ENTRY_READY;
        end else if (issue_free && issue_sel_q == 1'(e)) begin
          state_q[e] <= ENTRY_FREE;
        end
      end
    end
  end

endmodule
