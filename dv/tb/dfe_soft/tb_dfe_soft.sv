// ============================================================================
// tb_dfe_soft.sv : zm_dfe soft return unit testbench
// ============================================================================

module tb_dfe_soft
  import zm_pkg::*;
#(
    parameter int unsigned NUM_LAYER = 16
);

  localparam int unsigned MaxWords = 1 << 17;
  localparam int unsigned MaxCmds = 4096;
  localparam int unsigned SoftWidth = $bits(zm_demap_pkg::soft_beat_t);

  logic clk;
  logic rst_n;

  // --------------------------------------------------------------------------
  // Settings and input images
  // --------------------------------------------------------------------------
  int unsigned setting[string];
  int unsigned gap;
  int unsigned stall;
  int unsigned gnt_stall;
  int unsigned max_cycles;
  int unsigned reset_at;
  int unsigned beat_count, cmd0_count, cmd1_count, done_expect;

  logic [SoftWidth:0]        soft_mem[MaxWords];
  logic [$bits(eq_cmd_t)-1:0] cmd0_mem[MaxCmds];
  logic [$bits(eq_cmd_t)-1:0] cmd1_mem[MaxCmds];

  function automatic int unsigned get(input string name, input int unsigned fallback);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    if (setting.exists(name)) return setting[name];
    return fallback;
  endfunction

  initial begin
    int          file;
    string       name;
    int unsigned value;
    file = $fopen("tb_config.txt", "r");
    if (file != 0) begin
      while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
      $fclose(file);
    end
    gap         = get("gap", 0);
    stall       = get("stall", 0);
    gnt_stall   = get("gnt_stall", 0);
    max_cycles  = get("max_cycles", 200000);
    reset_at    = get("reset_at", 0);
    beat_count  = get("beats", 0);
    cmd0_count  = get("cmds0", 0);
    cmd1_count  = get("cmds1", 0);
    done_expect = get("dones", 0);
    $readmemh("soft.hex", soft_mem);
    $readmemh("cmds0.hex", cmd0_mem);
    $readmemh("cmds1.hex", cmd1_mem);
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Unit under test and zm_dft #1
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(zm_demap_pkg::soft_beat_t)) soft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) cmd_lane0 (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) cmd_lane1 (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) soft_dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) soft_dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) soft_done (.clk(clk), .rst_n(rst_n));
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(SoftWordWidth)
  ) soft_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_dfe_soft #(
      .NUM_LAYER(NUM_LAYER)
  ) u_soft (
      .clk         (clk),
      .rst_n       (rst_n),
      .soft_in     (soft_in),
      .cmd_lane0   (cmd_lane0),
      .cmd_lane1   (cmd_lane1),
      .soft_dft_in (soft_dft_in),
      .soft_dft_out(soft_dft_out),
      .soft_wr     (soft_wr),
      .soft_done   (soft_done)
  );

  zm_dft u_dft (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_stream (dft_in),
      .out_stream(dft_out)
  );

  // Random stalls on both sides of zm_dft. The stall into zm_dft is drawn
  // only between transfers, so its valid holds until ready.
  logic dft_in_stall;
  logic dft_out_stall;

  assign dft_in.valid       = soft_dft_in.valid && !dft_in_stall;
  assign dft_in.last        = soft_dft_in.last;
  assign dft_in.data        = soft_dft_in.data;
  assign soft_dft_in.ready  = dft_in.ready && !dft_in_stall;
  assign soft_dft_out.valid = dft_out.valid && !dft_out_stall;
  assign soft_dft_out.last  = dft_out.last;
  assign soft_dft_out.data  = dft_out.data;
  assign dft_out.ready      = soft_dft_out.ready && !dft_out_stall;

  always_ff @(posedge clk) begin
    if (!dft_in.valid || dft_in.ready) dft_in_stall <= ($urandom_range(99) < stall);
    dft_out_stall <= ($urandom_range(99) < stall);
  end

  // --------------------------------------------------------------------------
  // Input drivers with random gaps
  // --------------------------------------------------------------------------
  int unsigned                beat_index;
  int unsigned                cmd0_index;
  int unsigned                cmd1_index;
  int unsigned                beat_next, cmd0_next, cmd1_next;
  int unsigned                cycle;
  logic                       beat_gap, cmd0_gap, cmd1_gap;
  logic       [SoftWidth:0]   beat_data_q;
  eq_cmd_t                    cmd0_data_q;
  eq_cmd_t                    cmd1_data_q;

  assign soft_in.valid   = rst_n && !beat_gap && (beat_index < beat_count);
  assign soft_in.last    = beat_data_q[SoftWidth];
  assign soft_in.data    = beat_data_q[SoftWidth-1:0];
  assign cmd_lane0.valid = rst_n && !cmd0_gap && (cmd0_index < cmd0_count);
  assign cmd_lane0.last  = 1'b1;
  assign cmd_lane0.data  = cmd0_data_q;
  assign cmd_lane1.valid = rst_n && !cmd1_gap && (cmd1_index < cmd1_count);
  assign cmd_lane1.last  = 1'b1;
  assign cmd_lane1.data  = cmd1_data_q;

  assign beat_next = !rst_n ? 0 : beat_index + int'(soft_in.valid && soft_in.ready);
  assign cmd0_next = !rst_n ? 0 : cmd0_index + int'(cmd_lane0.valid && cmd_lane0.ready);
  assign cmd1_next = !rst_n ? 0 : cmd1_index + int'(cmd_lane1.valid && cmd_lane1.ready);

  always_ff @(posedge clk) begin
    beat_data_q <= soft_mem[beat_next];
    cmd0_data_q <= cmd0_mem[cmd0_next];
    cmd1_data_q <= cmd1_mem[cmd1_next];
  end

  always_ff @(posedge clk) begin
    if (!soft_in.valid || soft_in.ready) beat_gap <= ($urandom_range(99) < gap);
    if (!cmd_lane0.valid || cmd_lane0.ready) cmd0_gap <= ($urandom_range(99) < gap);
    if (!cmd_lane1.valid || cmd_lane1.ready) cmd1_gap <= ($urandom_range(99) < gap);
    if (!rst_n) begin
      beat_index <= 0;
      cmd0_index <= 0;
      cmd1_index <= 0;
    end else begin
      beat_index <= beat_next;
      cmd0_index <= cmd0_next;
      cmd1_index <= cmd1_next;
    end
  end

  // --------------------------------------------------------------------------
  // Slot store write port and completion records
  // --------------------------------------------------------------------------
  int          out_file;
  int unsigned done_seen;
  logic        gnt_hold;
  logic        done_stall;

  assign soft_wr.gnt     = rst_n && !gnt_hold;
  assign soft_wr.rvalid  = 1'b0;
  assign soft_wr.rdata   = '0;
  assign soft_done.ready = rst_n && !done_stall;

  initial out_file = $fopen("out.txt", "w");

  always_ff @(posedge clk) begin
    gnt_hold   <= ($urandom_range(99) < gnt_stall);
    done_stall <= ($urandom_range(99) < stall);
    if (!rst_n) begin
      done_seen <= 0;
    end else begin
      if (soft_wr.req && soft_wr.gnt) begin
        if (!soft_wr.write) $error("tb_dfe_soft: read request on the soft write port");
        $fdisplay(out_file, "row %0d %h %h", cycle, soft_wr.addr, soft_wr.wdata);
      end
      if (soft_done.valid && soft_done.ready) begin
        $fdisplay(out_file, "done %0d %h", cycle, soft_done.data);
        done_seen <= done_seen + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Intake rate and the longest hold of each lane
  // --------------------------------------------------------------------------
  int unsigned beats_taken;
  int unsigned first_beat_cycle;
  int unsigned last_beat_cycle;
  int unsigned hold_run  [2];
  int unsigned hold_max  [2];
  logic        beat_lane;

  assign beat_lane = (soft_in.data.block.pass != 2'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_taken <= 0;
      hold_run    <= '{0, 0};
      hold_max    <= '{0, 0};
    end else begin
      if (soft_in.valid && soft_in.ready) begin
        if (beats_taken == 0) first_beat_cycle <= cycle;
        last_beat_cycle <= cycle;
        beats_taken     <= beats_taken + 1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (soft_in.valid && !soft_in.ready && beat_lane == 1'(lane)) begin
          hold_run[lane] <= hold_run[lane] + 1;
          if (hold_run[lane] + 1 > hold_max[lane]) hold_max[lane] <= hold_run[lane] + 1;
        end else if (soft_in.valid && soft_in.ready && beat_lane == 1'(lane)) begin
          hold_run[lane] <= 0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence and watchdog
  // --------------------------------------------------------------------------
  // A reset in mid-traffic restarts every input from its first word, and the
  // output file marks it, so only the outputs after the mark are checked
  initial begin
    rst_n = 1'b0;
    cycle = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < max_cycles) begin
      @(posedge clk);
      cycle++;
      if (reset_at != 0 && cycle == reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        $fdisplay(out_file, "reset");
        rst_n <= 1'b1;
        continue;
      end
      if (done_seen == done_expect && beat_index == beat_count && cmd0_index == cmd0_count &&
          cmd1_index == cmd1_count) begin
        break;
      end
    end
    repeat (50) @(posedge clk);
    $fclose(out_file);
    if (cycle >= max_cycles) begin
      $display("tb_dfe_soft: watchdog after %0d cycles: beats %0d of %0d, done %0d of %0d",
               cycle, beat_index, beat_count, done_seen, done_expect);
      $display("TEST FAILED");
    end else begin
      $display("tb_dfe_soft: all outputs seen after %0d cycles", cycle);
      $display("tb_dfe_soft: rate %0d beats in %0d cycles", beats_taken,
               last_beat_cycle - first_beat_cycle + 1);
      $display("tb_dfe_soft: hold lane 0 %0d cycles lane 1 %0d cycles", hold_max[0], hold_max[1]);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
