// ============================================================================
// zm_dfe_fbfetch.sv : feedback reads, operand loads and array slots
// ============================================================================

module zm_dfe_fbfetch
  import zm_pkg::*;
  import zm_dfe_pkg::*;
#(
    parameter  int unsigned NUM_LAYER  = 16,
    parameter  int unsigned OP_DELAY   = 17,
    localparam int unsigned XWordWidth = 32 * NUM_LAYER + 48,
    localparam int unsigned GAddrWidth = $clog2(UnitCount * NUM_LAYER / 8),
    localparam int unsigned SAddrWidth = $clog2(UnitCount),
    localparam int unsigned ScaleWidth = 16 * NUM_LAYER,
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
           zm_mem_if.requester soft_rd,
           zm_stream_if.source fb_done,
    output logic               loading,

    output logic                             g_rd_en,
    output logic [           GAddrWidth-1:0] g_rd_addr,
    input  logic [           XWordWidth-1:0] g_rd_data[XBanks],
    output logic                             k_rd_en,
    output logic [           SAddrWidth-1:0] k_rd_addr,
    input  logic [           ScaleWidth-1:0] k_rd_data,
    output logic                             x_rd_en,
    output logic [           GAddrWidth-1:0] x_rd_addr,
    input  logic [           XWordWidth-1:0] x_rd_data[XBanks],
    output logic                             s_rd_en,
    output logic [           SAddrWidth-1:0] s_rd_addr,
    input  logic [ScalarWidth*NUM_LAYER-1:0] s_rd_data,

    input  logic [TurnCountWidth-1:0] free_rows,
    output logic                      claim,
    output logic [TurnCountWidth-1:0] claim_rows,

    input  logic fp_want,
    output logic fp_allow,

    output logic                              first_op,
    output mf_word_t                          first_mf,
    output soft_word_t                        first_soft,
    output logic        [NUM_LAYER-1:0][15:0] first_scale,
    output logic signed [          7:0]       first_gram_exp,

    input cplx16_t [NUM_LAYER-1:0] second_vector,
    input exp_t                    second_exp,

    output logic                                                fb_issue,
    output logic                                                fb_plain,
    output cplx16_t [            NUM_LAYER-1:0]                 fb_vector,
    output exp_t                                                fb_exp,
    output logic    [            PairWords-1:0][XWordWidth-1:0] fb_words,
    output logic    [ScalarWidth*NUM_LAYER-1:0]                 fb_scalars,
    output logic    [        LayerCntWidth-1:0]                 fb_layers,
    output logic                                                fb_last,
    output logic                                                second_slot
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned ReadCycles = NUM_LAYER / 8;
  localparam int unsigned CycleWidth = (ReadCycles > 1) ? $clog2(ReadCycles) : 1;
  localparam int unsigned DoneDepth = 4;
  localparam int unsigned CountWidth = 13;
  localparam int unsigned GranuleDepth = 4;

  typedef struct packed {
    logic [GAddrWidth-1:0] x_addr;
    logic [SAddrWidth-1:0] s_addr;
  } granule_t;

  typedef struct packed {
    eq_done_t           record;
    logic [ScWidth-1:0] rows;
  } pending_t;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_LOADING,
    ENTRY_READY
  } entry_state_e;

  // Second operation of an RE, OP_DELAY cycles after its first
  typedef struct packed {
    logic                     valid;
    logic                     entry;
    logic                     last;
    logic                     free;
    logic [LayerCntWidth-1:0] layers;
  } second_t;

  // --------------------------------------------------------------------------
  // mf and soft reads
  // --------------------------------------------------------------------------
  // Each port walks the command's subcarriers on its own grants, so a port
  // that waits does not hold the other, and the RE waits for both words
  logic                                                      command_start;
  logic                                                      read_buffer_q;
  logic       [        SymbolWidth-1:0]                      read_symbol_q;
  logic       [            ScWidth-1:0]                      first_subcarrier;
  logic       [            ScWidth-1:0]                      command_rows;
  logic       [            ScWidth-1:0]                      subcarrier_end_q;
  logic                                                      pending_ready;
  pending_t                                                  pending_in;
  logic                                                      pending_valid;
  pending_t                                                  pending_head;
  logic                                                      pending_pop;
  logic       [$clog2(DoneDepth+1)-1:0]                      unused_pending_count;
  logic       [                    1:0]                      reading_q;
  logic       [                    1:0]                      rest_q;
  logic       [                    1:0][        ScWidth-1:0] subcarrier_q;
  logic       [                    1:0][QueueCountWidth-1:0] in_flight_q;
  logic       [                    1:0][QueueCountWidth-1:0] queue_count;
  logic       [                    1:0]                      request;
  logic       [                    1:0]                      granted;
  logic       [                    1:0]                      returned;
  logic       [                    1:0][     CountWidth-1:0] returned_q;
  logic       [                    1:0]                      queue_valid;
  logic                                                      queue_pop;
  logic       [                    1:0]                      unused_queue_ready;
  mf_word_t                                                  mf_head;
  soft_word_t                                                soft_head;

  // Fields that the reader and the loader do not read
  logic                                                      unused_fields;
  assign unused_fields = ^{read_cmd.final_pass, read_cmd.waveform, read_cmd.num_layers,
                           read_cmd.granule, read_cmd.modulation, load_cmd.tag, load_cmd.symbol,
                           load_cmd.pass, load_cmd.final_pass, load_cmd.erasure,
                           load_cmd.modulation, load_cmd.buffer};

  assign first_subcarrier = ScWidth'(read_cmd.prb_start) * ScWidth'(ScPerPrb);
  assign command_rows = ScWidth'(read_cmd.prb_count) * ScWidth'(ScPerPrb);
  assign command_start = rst_n && (reading_q == '0) && read_cmd_valid && pending_ready;
  assign read_cmd_pop = command_start;
  assign granted[0] = mf_rd.req && mf_rd.gnt;
  assign granted[1] = soft_rd.req && soft_rd.gnt;
  assign returned[0] = mf_rd.rvalid;
  assign returned[1] = soft_rd.rvalid;

  always_comb begin
    pending_in               = '0;
    pending_in.record.tag    = read_cmd.tag;
    pending_in.record.buffer = read_cmd.buffer;
    pending_in.record.symbol = read_cmd.symbol;
    pending_in.record.pass   = read_cmd.pass;
    pending_in.rows          = read_cmd.erasure ? '0 : command_rows;
  end

  for (genvar port = 0; port < 2; port++) begin : g_port
    // At most one read every two cycles, the rate of the array
    assign request[port] = reading_q[port] && !rest_q[port] &&
        (32'(in_flight_q[port]) + 32'(queue_count[port]) < QueueDepth);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reading_q[port]   <= 1'b0;
        rest_q[port]      <= 1'b0;
        in_flight_q[port] <= '0;
        returned_q[port]  <= '0;
      end else begin
        if (command_start && !read_cmd.erasure) begin
          reading_q[port] <= 1'b1;
        end else if (granted[port] && subcarrier_q[port] == subcarrier_end_q) begin
          reading_q[port] <= 1'b0;
        end
        rest_q[port] <= granted[port];
        in_flight_q[port] <= in_flight_q[port] + QueueCountWidth'(granted[port]) -
            QueueCountWidth'(returned[port]);
        returned_q[port] <= returned_q[port] + CountWidth'(returned[port]) -
            (pending_pop ? CountWidth'(pending_head.rows) : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (command_start) begin
        subcarrier_q[port] <= first_subcarrier;
      end else if (granted[port]) begin
        subcarrier_q[port] <= subcarrier_q[port] + ScWidth'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (command_start) begin
      read_buffer_q    <= read_cmd.buffer;
      read_symbol_q    <= read_cmd.symbol;
      subcarrier_end_q <= first_subcarrier + command_rows - ScWidth'(1);
    end
  end

  assign mf_rd.req     = request[0];
  assign mf_rd.write   = 1'b0;
  assign mf_rd.addr    = {read_buffer_q, read_symbol_q, subcarrier_q[0]};
  assign mf_rd.wdata   = '0;
  assign soft_rd.req   = request[1];
  assign soft_rd.write = 1'b0;
  assign soft_rd.addr  = {read_buffer_q, read_symbol_q, subcarrier_q[1]};
  assign soft_rd.wdata = '0;

  zm_fifo #(
      .WIDTH(MfWordWidth),
      .DEPTH(QueueDepth)
  ) u_mf_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mf_rd.rvalid),
      .in_ready (unused_queue_ready[0]),
      .in_data  (mf_rd.rdata),
      .out_valid(queue_valid[0]),
      .out_ready(queue_pop),
      .out_data (mf_head),
      .count    (queue_count[0])
  );

  zm_fifo #(
      .WIDTH(SoftWordWidth),
      .DEPTH(QueueDepth)
  ) u_soft_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (soft_rd.rvalid),
      .in_ready (unused_queue_ready[1]),
      .in_data  (soft_rd.rdata),
      .out_valid(queue_valid[1]),
      .out_ready(queue_pop),
      .out_data (soft_head),
      .count    (queue_count[1])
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
      .in_valid (command_start),
      .in_ready (pending_ready),
      .in_data  (pending_in),
      .out_valid(pending_valid),
      .out_ready(pending_pop),
      .out_data (pending_head),
      .count    (unused_pending_count)
  );

  assign fb_done.valid = rst_n && pending_valid &&
      (returned_q[0] >= CountWidth'(pending_head.rows)) &&
      (returned_q[1] >= CountWidth'(pending_head.rows));
  assign fb_done.last = 1'b1;
  assign fb_done.data = pending_head.record;
  assign pending_pop = fb_done.valid && fb_done.ready;

  // --------------------------------------------------------------------------
  // G loads for the first operation
  // --------------------------------------------------------------------------
  // G and the layer scales are needed until the first operation of a
  // granule's last RE, X and the scalars until its second one, so each has
  // its own pair of entries and its own loader. The X loader follows the
  // granules that the G loader has taken, in the same entry order.
  entry_state_e [1:0] state_q;
  logic [1:0] entry_last_q;
  logic [1:0] entry_long_q;
  logic [1:0][LayerCntWidth-1:0] entry_layers_q;
  logic [1:0][TurnCountWidth-1:0] entry_rows_q;
  logic [1:0][PairWords-1:0][XWordWidth-1:0] g_words_q;
  logic [1:0][ScaleWidth-1:0] scales_q;
  logic loading_q;
  logic load_sel_q;
  logic [CycleWidth-1:0] load_cycle_q;
  logic [UnitWidth-1:0] load_unit_q;
  logic [UnitWidth-1:0] load_first_unit_q;
  logic [GranuleWidth-1:0] load_left_q;
  logic load_long_q;
  logic load_dfts_q;
  logic [LayerCntWidth-1:0] load_layers_q;
  logic [TurnCountWidth-1:0] load_rows_q;
  logic load_issue;
  logic load_granule_end;
  logic capture_q;
  logic capture_sel_q;
  logic [CycleWidth-1:0] capture_cycle_q;
  logic capture_end_q;
  logic capture_last_q;
  logic capture_long_q;
  logic [LayerCntWidth-1:0] capture_layers_q;
  logic [TurnCountWidth-1:0] capture_rows_q;
  logic [SAddrWidth-1:0] scale_addr;
  logic granule_ready;
  logic granule_valid;
  granule_t granule_in;
  granule_t granule_head;
  logic granule_pop;
  logic [$clog2(GranuleDepth+1)-1:0] unused_granule_count;

  assign load_cmd_pop = rst_n && !loading_q && load_cmd_valid;
  assign load_issue       = loading_q && granule_ready &&
      (load_cycle_q != '0 || state_q[load_sel_q] == ENTRY_FREE);
  assign load_granule_end = load_issue && (load_cycle_q == CycleWidth'(ReadCycles - 1));
  assign scale_addr = SAddrWidth'(load_dfts_q ? load_first_unit_q : load_unit_q);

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

  assign g_rd_en = load_issue;
  assign g_rd_addr = GAddrWidth'(load_unit_q) * GAddrWidth'(ReadCycles) + GAddrWidth'(load_cycle_q);
  assign k_rd_en = load_issue && (load_cycle_q == '0);
  assign k_rd_addr = scale_addr;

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
          g_words_q[capture_sel_q][XBanks*int'(capture_cycle_q)+bank] <= g_rd_data[bank];
        end
      end
      if (capture_cycle_q == '0) begin
        scales_q[capture_sel_q] <= k_rd_data;
      end
      if (capture_end_q) begin
        entry_last_q[capture_sel_q]   <= capture_last_q;
        entry_long_q[capture_sel_q]   <= capture_long_q;
        entry_layers_q[capture_sel_q] <= capture_layers_q;
        entry_rows_q[capture_sel_q]   <= capture_rows_q;
      end
    end
  end

  // Granules handed to the X loader
  always_comb begin
    granule_in        = '0;
    granule_in.x_addr = GAddrWidth'(load_unit_q) * GAddrWidth'(ReadCycles);
    granule_in.s_addr = scale_addr;
  end

  zm_fifo #(
      .WIDTH($bits(granule_t)),
      .DEPTH(GranuleDepth)
  ) u_granules (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (load_granule_end),
      .in_ready (granule_ready),
      .in_data  (granule_in),
      .out_valid(granule_valid),
      .out_ready(granule_pop),
      .out_data (granule_head),
      .count    (unused_granule_count)
  );

  // --------------------------------------------------------------------------
  // X loads for the second operation
  // --------------------------------------------------------------------------
  entry_state_e [           1:0]                                            x_state_q;
  logic         [           1:0][            PairWords-1:0][XWordWidth-1:0] x_words_q;
  logic         [           1:0][ScalarWidth*NUM_LAYER-1:0]                 scalars_q;
  logic                                                                     x_sel_q;
  logic         [CycleWidth-1:0]                                            x_cycle_q;
  logic                                                                     x_issue;
  logic                                                                     x_end;
  logic                                                                     x_capture_q;
  logic                                                                     x_capture_sel_q;
  logic         [CycleWidth-1:0]                                            x_capture_cycle_q;
  logic                                                                     x_capture_end_q;

  assign x_issue = granule_valid && (x_cycle_q != '0 || x_state_q[x_sel_q] == ENTRY_FREE);
  assign x_end = x_issue && (x_cycle_q == CycleWidth'(ReadCycles - 1));
  assign granule_pop = x_end;
  assign x_rd_en = x_issue;
  assign x_rd_addr = granule_head.x_addr + GAddrWidth'(x_cycle_q);
  assign s_rd_en = x_issue && (x_cycle_q == '0);
  assign s_rd_addr = granule_head.s_addr;
  assign loading = loading_q || granule_valid || x_capture_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_sel_q     <= 1'b0;
      x_cycle_q   <= '0;
      x_capture_q <= 1'b0;
    end else begin
      x_capture_q <= x_issue;
      if (x_issue) begin
        x_cycle_q <= x_end ? '0 : x_cycle_q + CycleWidth'(1);
      end
      if (x_end) begin
        x_sel_q <= !x_sel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (x_issue) begin
      x_capture_sel_q   <= x_sel_q;
      x_capture_cycle_q <= x_cycle_q;
      x_capture_end_q   <= x_end;
    end
  end

  always_ff @(posedge clk) begin
    if (x_capture_q) begin
      for (int bank = 0; bank < XBanks; bank++) begin
        if (XBanks * int'(x_capture_cycle_q) + bank < PairWords) begin
          x_words_q[x_capture_sel_q][XBanks*int'(x_capture_cycle_q)+bank] <= x_rd_data[bank];
        end
      end
      if (x_capture_cycle_q == '0) begin
        scalars_q[x_capture_sel_q] <= s_rd_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Array slots: whole REs alternate between the contexts
  // --------------------------------------------------------------------------
  logic    [3:0] re_count_q;
  logic          first_re_q;
  logic          issue_sel_q;
  logic          granule_end;
  logic          fb_want;
  logic          free_slot;
  logic          feedback_turn_q;
  logic          first_issue;
  second_t       second_q        [OP_DELAY];
  second_t       second_in;
  second_t       second_now;

  assign granule_end = (re_count_q == (entry_long_q[issue_sel_q] ? 4'd11 : 4'd3));
  assign fb_want = rst_n && (state_q[issue_sel_q] == ENTRY_READY) && (queue_valid == 2'b11) &&
      (!first_re_q || entry_rows_q[issue_sel_q] <= free_rows);
  assign second_now = second_q[OP_DELAY-1];
  assign free_slot = !second_now.valid;
  assign first_issue = free_slot && fb_want && (!fp_want || feedback_turn_q);
  assign fp_allow = free_slot && (!fb_want || !feedback_turn_q);
  assign queue_pop = first_issue;
  assign claim = first_issue && first_re_q;
  assign claim_rows = entry_rows_q[issue_sel_q];
  assign second_slot = second_now.valid;

  // Read by the checker
  logic unused_second_ready;
  assign unused_second_ready = (x_state_q[second_now.entry] == ENTRY_READY);

  always_comb begin
    second_in        = '0;
    second_in.valid  = first_issue;
    second_in.entry  = issue_sel_q;
    second_in.free   = granule_end;
    second_in.last   = granule_end && entry_last_q[issue_sel_q];
    second_in.layers = entry_layers_q[issue_sel_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      re_count_q      <= '0;
      first_re_q      <= 1'b1;
      issue_sel_q     <= 1'b0;
      feedback_turn_q <= 1'b0;
      for (int i = 0; i < OP_DELAY; i++) begin
        second_q[i] <= '0;
      end
    end else begin
      second_q[0] <= second_in;
      for (int i = 1; i < OP_DELAY; i++) begin
        second_q[i] <= second_q[i-1];
      end
      if (first_issue) begin
        feedback_turn_q <= 1'b0;
      end else if (fp_want && fp_allow) begin
        feedback_turn_q <= 1'b1;
      end
      if (first_issue) begin
        re_count_q <= granule_end ? '0 : re_count_q + 4'd1;
        first_re_q <= granule_end && entry_last_q[issue_sel_q];
        if (granule_end) begin
          issue_sel_q <= !issue_sel_q;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operations into the array
  // --------------------------------------------------------------------------
  assign first_op       = first_issue;
  assign first_mf       = mf_head;
  assign first_soft     = soft_head;
  assign first_scale    = scales_q[issue_sel_q];
  assign first_gram_exp = g_words_q[issue_sel_q][0][32*NUM_LAYER+32+:8];

  always_comb begin
    fb_issue   = first_issue || second_now.valid;
    fb_plain   = !second_now.valid;
    fb_last    = second_now.last;
    fb_exp     = second_now.valid ? second_exp : '0;
    fb_words   = second_now.valid ? x_words_q[second_now.entry] : g_words_q[issue_sel_q];
    fb_scalars = scalars_q[second_now.entry];
    fb_layers  = second_now.valid ? second_now.layers : entry_layers_q[issue_sel_q];
    for (int p = 0; p < NUM_LAYER; p++) begin
      fb_vector[p] = second_now.valid ? second_vector[p] : soft_head.layer[p];
    end
  end

  // --------------------------------------------------------------------------
  // Entry states
  // --------------------------------------------------------------------------
  // A G entry is free after the first operation of its granule's last RE, an
  // X entry after the second one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= {ENTRY_FREE, ENTRY_FREE};
      x_state_q <= {ENTRY_FREE, ENTRY_FREE};
    end else begin
      for (int e = 0; e < 2; e++) begin
        if (load_issue && load_cycle_q == '0 && load_sel_q == 1'(e)) begin
          state_q[e] <= ENTRY_LOADING;
        end else if (capture_q && capture_end_q && capture_sel_q == 1'(e)) begin
          state_q[e] <= ENTRY_READY;
        end else if (first_issue && granule_end && issue_sel_q == 1'(e)) begin
          state_q[e] <= ENTRY_FREE;
        end
        if (x_issue && x_cycle_q == '0 && x_sel_q == 1'(e)) begin
          x_state_q[e] <= ENTRY_LOADING;
        end else if (x_capture_q && x_capture_end_q && x_capture_sel_q == 1'(e)) begin
          x_state_q[e] <= ENTRY_READY;
        end else if (second_now.valid && second_now.free && second_now.entry == 1'(e)) begin
          x_state_q[e] <= ENTRY_FREE;
        end
      end
    end
  end

endmodule
