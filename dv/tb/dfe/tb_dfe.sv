// ============================================================================
// tb_dfe.sv : zm_dfe unit testbench
// ============================================================================

module tb_dfe
  import zm_pkg::*;
#(
    parameter int unsigned NUM_ANT   = 64,
    parameter int unsigned NUM_LAYER = 16,
    parameter bit          USE_DFT   = 1'b0
);

  localparam int unsigned MaxWords = 65536;
  localparam int unsigned MaxLatency = 8;

  logic clk;
  logic rst_n;

  // --------------------------------------------------------------------------
  // Settings and input images
  // --------------------------------------------------------------------------
  int unsigned setting[string];
  int unsigned gap;
  int unsigned stall;
  int unsigned gnt_stall;
  int unsigned mf_latency;
  int unsigned max_cycles;
  int unsigned reset_at;
  int unsigned job_count, gram_count, resp_count, cmd_count;
  int unsigned req_expect, stats_expect, done_expect, dft_expect, demap_expect;
  int unsigned fb_job_count, fb_gram_count, fb_resp_count, fb_cmd_count;
  int unsigned fb_req_expect, fb_stats_expect, fb_done_expect, fb_dft_expect, fb_demap_expect;
  int unsigned fb_job_gate[4];
  int unsigned fb_cmd_gate[4];

  logic [$bits(weight_job_t)-1:0]              job_mem   [MaxWords];
  logic [$bits(zm_gram_pkg::gram_beat_t)-1:0]  gram_mem  [MaxWords];
  logic [$bits(zm_inv_pkg::inv_resp_t)-1:0]    resp_mem  [MaxWords];
  logic [$bits(eq_cmd_t)-1:0]                  cmd_mem   [MaxWords];
  logic [MfWordWidth-1:0]                      mf_mem    [int];
  logic [$bits(weight_job_t)-1:0]              fb_job_mem [MaxWords];
  logic [$bits(zm_gram_pkg::gram_beat_t)-1:0]  fb_gram_mem[MaxWords];
  logic [$bits(zm_inv_pkg::inv_resp_t)-1:0]    fb_resp_mem[MaxWords];
  logic [$bits(eq_cmd_t)-1:0]                  fb_cmd_mem [MaxWords];
  logic [SoftWordWidth-1:0]                    soft_mem   [int];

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
    int unsigned address;
    logic [MfWordWidth-1:0] word;
    logic [SoftWordWidth-1:0] soft_word;
    file = $fopen("tb_config.txt", "r");
    if (file != 0) begin
      while ($fscanf(file, "%s %d", name, value) == 2) setting[name] = value;
      $fclose(file);
    end
    gap        = get("gap", 0);
    stall      = get("stall", 0);
    gnt_stall  = get("gnt_stall", 0);
    mf_latency = get("mf_latency", 2);
    max_cycles = get("max_cycles", 100000);
    reset_at   = get("reset_at", 0);
    job_count    = get("jobs", 0);
    gram_count   = get("grams", 0);
    resp_count   = get("results", 0);
    cmd_count    = get("cmds", 0);
    req_expect   = get("reqs", 0);
    stats_expect = get("stats", 0);
    done_expect  = get("dones", 0);
    dft_expect   = get("dfts", 0);
    demap_expect = get("demaps", 0);
    fb_job_count    = get("fb_jobs", 0);
    fb_gram_count   = get("fb_grams", 0);
    fb_resp_count   = get("fb_results", 0);
    fb_cmd_count    = get("fb_cmds", 0);
    fb_req_expect   = get("fb_reqs", 0);
    fb_stats_expect = get("fb_stats", 0);
    fb_done_expect  = get("fb_dones", 0);
    fb_dft_expect   = get("fb_dfts", 0);
    fb_demap_expect = get("fb_demaps", 0);
    soft_done_expect = get("soft_dones", 0);
    for (int pass = 1; pass < 4; pass++) begin
      fb_job_gate[pass] = get($sformatf("fb_job_gate%0d", pass), 0);
      fb_cmd_gate[pass] = get($sformatf("fb_cmd_gate%0d", pass), 0);
    end
    $readmemh("jobs.hex", job_mem);
    $readmemh("grams.hex", gram_mem);
    $readmemh("results.hex", resp_mem);
    $readmemh("cmds.hex", cmd_mem);
    if (fb_job_count != 0) begin
      $readmemh("fbjobs.hex", fb_job_mem);
      $readmemh("fbgrams.hex", fb_gram_mem);
      $readmemh("fbresults.hex", fb_resp_mem);
      $readmemh("fbcmds.hex", fb_cmd_mem);
    end
    // Soft rows are keyed by pass and address, pass in bits 19 and up
    file = $fopen("soft.hex", "r");
    if (file != 0) begin
      while ($fscanf(file, "%d %h", address, soft_word) == 2) soft_mem[address] = soft_word;
      $fclose(file);
    end
    file = $fopen("mf.hex", "r");
    if (file != 0) begin
      while ($fscanf(file, "%d %h", address, word) == 2) mf_mem[address] = word;
      $fclose(file);
    end
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(weight_job_t)) weight_job (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) gram_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) inv_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_resp_t)) inv_resp (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_stats_t)) weight_stats (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) eq_cmd (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) eq_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(sym_beat_t)) demap_out (.clk(clk), .rst_n(rst_n));
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) mf_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_stream_if #(.payload_t(weight_job_t)) fb_weight_job (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_gram_pkg::gram_beat_t)) fb_gram_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_inv_pkg::inv_req_t)) fb_inv_req (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(weight_stats_t)) fb_weight_stats (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_cmd_t)) fb_cmd (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) fb_done (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) fb_dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) fb_dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(sym_beat_t)) fb_demap_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(zm_demap_pkg::soft_beat_t)) soft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) soft_dft_in (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(dft_beat_t)) soft_dft_out (.clk(clk), .rst_n(rst_n));
  zm_stream_if #(.payload_t(eq_done_t)) soft_done (.clk(clk), .rst_n(rst_n));
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(MfWordWidth)
  ) fb_mf_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(SoftWordWidth)
  ) soft_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  zm_mem_if #(
      .ADDR_WIDTH(SlotRowAddrWidth),
      .DATA_WIDTH(SoftWordWidth)
  ) soft_wr (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zm_dfe #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LAYER(NUM_LAYER)
  ) u_dfe (
      .clk            (clk),
      .rst_n          (rst_n),
      .weight_job     (weight_job),
      .gram_in        (gram_in),
      .inv_req        (inv_req),
      .inv_resp       (inv_resp),
      .weight_stats   (weight_stats),
      .eq_cmd         (eq_cmd),
      .eq_done        (eq_done),
      .mf_rd          (mf_rd),
      .dft_in         (dft_in),
      .dft_out        (dft_out),
      .demap_out      (demap_out),
      .fb_weight_job  (fb_weight_job),
      .fb_gram_in     (fb_gram_in),
      .fb_inv_req     (fb_inv_req),
      .fb_weight_stats(fb_weight_stats),
      .fb_cmd         (fb_cmd),
      .fb_done        (fb_done),
      .fb_mf_rd       (fb_mf_rd),
      .soft_rd        (soft_rd),
      .fb_dft_in      (fb_dft_in),
      .fb_dft_out     (fb_dft_out),
      .fb_demap_out   (fb_demap_out),
      .soft_in        (soft_in),
      .soft_dft_in    (soft_dft_in),
      .soft_dft_out   (soft_dft_out),
      .soft_wr        (soft_wr),
      .soft_done      (soft_done)
  );

  // --------------------------------------------------------------------------
  // Demapper stand-in for the soft return
  // --------------------------------------------------------------------------
  // Every block of a non-final pass that leaves on either demapper lane comes
  // back on soft_in with its samples as means, whole blocks at a time, and
  // the DFT-spread ones pass an echo in place of zm_dft #1. The rows written
  // are granted and not checked here.
  zm_demap_pkg::soft_beat_t soft_queue     [$];
  logic                     soft_last_queue[$];
  logic                     soft_block_q;
  logic                     soft_lane_q;
  dft_beat_t                soft_echo_queue[$];
  logic                     soft_echo_last [$];
  logic                     lane0_soft, lane1_soft;

  assign lane0_soft = demap_out.valid && demap_out.ready && !demap_out.data.block.final_pass;
  assign lane1_soft = fb_demap_out.valid && fb_demap_out.ready &&
      !fb_demap_out.data.block.final_pass;

  assign soft_in.valid      = rst_n && (soft_queue.size() != 0);
  assign soft_in.data       = (soft_queue.size() != 0) ? soft_queue[0] : '0;
  assign soft_in.last       = (soft_last_queue.size() != 0) ? soft_last_queue[0] : 1'b0;
  assign soft_dft_in.ready  = rst_n;
  assign soft_dft_out.valid = rst_n && (soft_echo_queue.size() != 0);
  assign soft_dft_out.data  = (soft_echo_queue.size() != 0) ? soft_echo_queue[0] : '0;
  assign soft_dft_out.last  = (soft_echo_last.size() != 0) ? soft_echo_last[0] : 1'b0;
  assign soft_wr.gnt        = rst_n;
  assign soft_wr.rvalid     = 1'b0;
  assign soft_wr.rdata      = '0;
  assign soft_done.ready    = rst_n;

  // The demapper blocks of one lane stay whole, so a block of the other lane
  // that starts meanwhile is queued after it
  zm_demap_pkg::soft_beat_t lane_hold[2][$];
  logic                     lane_hold_last[2][$];

  task automatic soft_push(input int lane, input sym_beat_t beat, input logic last);
    zm_demap_pkg::soft_beat_t word;
    word       = '0;
    word.mean  = beat.sample;
    word.block = beat.block;
    lane_hold[lane].push_back(word);
    lane_hold_last[lane].push_back(last);
    if (last) begin
      while (lane_hold[lane].size() != 0) begin
        soft_queue.push_back(lane_hold[lane].pop_front());
        soft_last_queue.push_back(lane_hold_last[lane].pop_front());
      end
    end
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_queue.delete();
      soft_last_queue.delete();
      soft_echo_queue.delete();
      soft_echo_last.delete();
      for (int lane = 0; lane < 2; lane++) begin
        lane_hold[lane].delete();
        lane_hold_last[lane].delete();
      end
    end else begin
      if (soft_in.valid && soft_in.ready) begin
        void'(soft_queue.pop_front());
        void'(soft_last_queue.pop_front());
      end
      if (lane0_soft) soft_push(0, demap_out.data, demap_out.last);
      if (lane1_soft) soft_push(1, fb_demap_out.data, fb_demap_out.last);
      if (soft_dft_out.valid && soft_dft_out.ready) begin
        void'(soft_echo_queue.pop_front());
        void'(soft_echo_last.pop_front());
      end
      if (soft_dft_in.valid && soft_dft_in.ready) begin
        soft_echo_queue.push_back(soft_dft_in.data);
        soft_echo_last.push_back(soft_dft_in.last);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Input drivers with random gaps
  // --------------------------------------------------------------------------
  int unsigned job_index;
  int unsigned gram_index;
  int unsigned resp_index;
  int unsigned cmd_index;
  int unsigned stats_seen;
  int unsigned cycle;
  logic        job_gap, gram_gap, resp_gap, cmd_gap;
  int unsigned fb_job_index, fb_gram_index, fb_resp_index, fb_cmd_index;
  int unsigned fb_req_seen, fb_stats_seen, fb_done_seen, fb_dft_seen, fb_demap_seen;
  logic        fb_job_gap, fb_gram_gap, fb_resp_gap, fb_cmd_gap;
  logic        fp_resp_avail, fb_resp_avail, fp_resp_take, fb_resp_take;
  logic        resp_sel_q, in_granule_q;
  logic [1:0]  read_pass_q;

  // The payloads are registered copies of the next words, because an
  // assertion that samples a payload read straight from an image makes the
  // simulator copy the whole image every cycle
  weight_job_t               job_data_q;
  zm_gram_pkg::gram_beat_t   gram_data_q;
  zm_inv_pkg::inv_resp_t     resp_data_q;
  eq_cmd_t                   cmd_data_q;
  int unsigned               job_next, gram_next, resp_next, cmd_next;
  weight_job_t               fb_job_data_q;
  zm_gram_pkg::gram_beat_t   fb_gram_data_q;
  zm_inv_pkg::inv_resp_t     fb_resp_data_q;
  eq_cmd_t                   fb_cmd_data_q;
  int unsigned               fb_job_next, fb_gram_next, fb_resp_next, fb_cmd_next;

  assign weight_job.valid = rst_n && !job_gap && (job_index < job_count);
  assign weight_job.data  = job_data_q;
  assign weight_job.last  = 1'b1;
  assign gram_in.valid    = rst_n && !gram_gap && (gram_index < gram_count);
  assign gram_in.data     = gram_data_q;
  assign gram_in.last     = 1'b0;
  // Both result images share inv_resp, one whole granule at a time
  assign fp_resp_avail    = rst_n && !resp_gap && (resp_index < resp_count);
  assign fb_resp_avail    = rst_n && !fb_resp_gap && (fb_resp_index < fb_resp_count) &&
      (fb_req_seen > fb_resp_index);
  assign inv_resp.valid   = resp_sel_q ? fb_resp_avail : fp_resp_avail;
  assign inv_resp.data    = resp_sel_q ? fb_resp_data_q : resp_data_q;
  assign inv_resp.last    = (inv_resp.data.row == '0);
  assign fp_resp_take     = inv_resp.valid && inv_resp.ready && !resp_sel_q;
  assign fb_resp_take     = inv_resp.valid && inv_resp.ready && resp_sel_q;
  // Commands follow every stats record, as zm_sched orders them
  assign eq_cmd.valid     = rst_n && !cmd_gap && (cmd_index < cmd_count) &&
      (stats_seen == stats_expect);
  assign eq_cmd.data      = cmd_data_q;
  assign eq_cmd.last      = 1'b1;

  assign job_next  = !rst_n ? 0 : job_index + int'(weight_job.valid && weight_job.ready);
  assign gram_next = !rst_n ? 0 : gram_index + int'(gram_in.valid && gram_in.ready);
  assign resp_next = !rst_n ? 0 : resp_index + int'(fp_resp_take);
  assign cmd_next  = !rst_n ? 0 : cmd_index + int'(eq_cmd.valid && eq_cmd.ready);

  always_ff @(posedge clk) begin
    job_data_q  <= job_mem[job_next];
    gram_data_q <= gram_mem[gram_next];
    resp_data_q <= resp_mem[resp_next];
    cmd_data_q  <= cmd_mem[cmd_next];
    fb_job_data_q  <= fb_job_mem[fb_job_next];
    fb_gram_data_q <= fb_gram_mem[fb_gram_next];
    fb_resp_data_q <= fb_resp_mem[fb_resp_next];
    fb_cmd_data_q  <= fb_cmd_mem[fb_cmd_next];
  end

  // --------------------------------------------------------------------------
  // Feedback inputs, ordered as zm_sched orders them
  // --------------------------------------------------------------------------
  // A pass's job records wait for every completion record of the passes
  // before it, and its commands for every stats record up to that pass
  assign fb_weight_job.valid = rst_n && !fb_job_gap && (fb_job_index < fb_job_count) &&
      (fb_done_seen >= fb_job_gate[fb_weight_job.data.pass]);
  assign fb_weight_job.data  = fb_job_data_q;
  assign fb_weight_job.last  = 1'b1;
  assign fb_gram_in.valid    = rst_n && !fb_gram_gap && (fb_gram_index < fb_gram_count);
  assign fb_gram_in.data     = fb_gram_data_q;
  assign fb_gram_in.last     = 1'b0;
  assign fb_cmd.valid        = rst_n && !fb_cmd_gap && (fb_cmd_index < fb_cmd_count) &&
      (fb_stats_seen >= fb_cmd_gate[fb_cmd.data.pass]);
  assign fb_cmd.data         = fb_cmd_data_q;
  assign fb_cmd.last         = 1'b1;

  assign fb_job_next  = !rst_n ? 0 : fb_job_index + int'(fb_weight_job.valid && fb_weight_job.ready);
  assign fb_gram_next = !rst_n ? 0 : fb_gram_index + int'(fb_gram_in.valid && fb_gram_in.ready);
  assign fb_resp_next = !rst_n ? 0 : fb_resp_index + int'(fb_resp_take);
  assign fb_cmd_next  = !rst_n ? 0 : fb_cmd_index + int'(fb_cmd.valid && fb_cmd.ready);

  always_ff @(posedge clk) begin
    if (!fb_weight_job.valid || fb_weight_job.ready) fb_job_gap <= ($urandom_range(99) < gap);
    if (!fb_gram_in.valid || fb_gram_in.ready) fb_gram_gap <= ($urandom_range(99) < gap);
    if (!(inv_resp.valid && resp_sel_q) || inv_resp.ready) fb_resp_gap <= ($urandom_range(99) < gap);
    if (!fb_cmd.valid || fb_cmd.ready) fb_cmd_gap <= ($urandom_range(99) < gap);
    if (!rst_n) begin
      fb_job_index  <= 0;
      fb_gram_index <= 0;
      fb_resp_index <= 0;
      fb_cmd_index  <= 0;
      resp_sel_q    <= 1'b0;
      in_granule_q  <= 1'b0;
      read_pass_q   <= 2'd1;
    end else begin
      if (fb_weight_job.valid && fb_weight_job.ready) fb_job_index <= fb_job_index + 1;
      if (fb_gram_in.valid && fb_gram_in.ready) fb_gram_index <= fb_gram_index + 1;
      if (fb_resp_take) fb_resp_index <= fb_resp_index + 1;
      if (fb_cmd.valid && fb_cmd.ready) begin
        fb_cmd_index <= fb_cmd_index + 1;
        read_pass_q  <= fb_cmd.data.pass;
      end
      if (inv_resp.valid && inv_resp.ready) begin
        in_granule_q <= !inv_resp.last;
        if (inv_resp.last && (resp_sel_q ? resp_index < resp_count :
                              fb_resp_index < fb_resp_count)) begin
          resp_sel_q <= !resp_sel_q;
        end
      end else if (!inv_resp.valid && !in_granule_q &&
                   (resp_sel_q ? fp_resp_avail : fb_resp_avail)) begin
        resp_sel_q <= !resp_sel_q;
      end
    end
  end

  // A gap is drawn only between transfers, so valid holds until ready
  always_ff @(posedge clk) begin
    if (!weight_job.valid || weight_job.ready) job_gap <= ($urandom_range(99) < gap);
    if (!gram_in.valid || gram_in.ready) gram_gap <= ($urandom_range(99) < gap);
    if (!(inv_resp.valid && !resp_sel_q) || inv_resp.ready) resp_gap <= ($urandom_range(99) < gap);
    if (!eq_cmd.valid || eq_cmd.ready) cmd_gap <= ($urandom_range(99) < gap);
    if (!rst_n) begin
      job_index  <= 0;
      gram_index <= 0;
      resp_index <= 0;
      cmd_index  <= 0;
    end else begin
      if (weight_job.valid && weight_job.ready) job_index <= job_index + 1;
      if (gram_in.valid && gram_in.ready) gram_index <= gram_index + 1;
      if (fp_resp_take) resp_index <= resp_index + 1;
      if (eq_cmd.valid && eq_cmd.ready) cmd_index <= cmd_index + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Slot store read port: random grants, fixed latency, in order
  // --------------------------------------------------------------------------
  logic                   return_valid [MaxLatency];
  logic [MfWordWidth-1:0] return_data  [MaxLatency];
  logic                   gnt_hold;

  assign mf_rd.gnt    = !gnt_hold;
  assign mf_rd.rvalid = return_valid[mf_latency-1];
  assign mf_rd.rdata  = return_data[mf_latency-1];

  always_ff @(posedge clk) begin
    gnt_hold <= ($urandom_range(99) < gnt_stall);
    if (!rst_n) begin
      for (int i = 0; i < MaxLatency; i++) return_valid[i] <= 1'b0;
    end else begin
      return_valid[0] <= mf_rd.req && mf_rd.gnt;
      if (mf_rd.req && mf_rd.gnt) begin
        if (mf_rd.write) $error("tb_dfe: write on the mf read port");
        if (!mf_mem.exists(int'(mf_rd.addr))) begin
          $error("tb_dfe: read of mf row %0d, which the test did not load", mf_rd.addr);
          return_data[0] <= 'x;
        end else begin
          return_data[0] <= mf_mem[int'(mf_rd.addr)];
        end
      end
      for (int i = 1; i < MaxLatency; i++) begin
        return_valid[i] <= return_valid[i-1];
        return_data[i]  <= return_data[i-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Feedback mf and soft-symbol read ports, each with its own grants
  // --------------------------------------------------------------------------
  logic                     fb_return_valid  [MaxLatency];
  logic [  MfWordWidth-1:0] fb_return_data   [MaxLatency];
  logic                     soft_return_valid[MaxLatency];
  logic [SoftWordWidth-1:0] soft_return_data [MaxLatency];
  logic                     fb_gnt_hold, soft_gnt_hold;
  int                       soft_key;

  assign fb_mf_rd.gnt    = !fb_gnt_hold;
  assign fb_mf_rd.rvalid = fb_return_valid[mf_latency-1];
  assign fb_mf_rd.rdata  = fb_return_data[mf_latency-1];
  assign soft_rd.gnt     = !soft_gnt_hold;
  assign soft_rd.rvalid  = soft_return_valid[mf_latency-1];
  assign soft_rd.rdata   = soft_return_data[mf_latency-1];
  assign soft_key        = (int'(read_pass_q) << 17) | int'(soft_rd.addr);

  always_ff @(posedge clk) begin
    fb_gnt_hold   <= ($urandom_range(99) < gnt_stall);
    soft_gnt_hold <= ($urandom_range(99) < gnt_stall);
    if (!rst_n) begin
      for (int i = 0; i < MaxLatency; i++) begin
        fb_return_valid[i]   <= 1'b0;
        soft_return_valid[i] <= 1'b0;
      end
    end else begin
      fb_return_valid[0]   <= fb_mf_rd.req && fb_mf_rd.gnt;
      soft_return_valid[0] <= soft_rd.req && soft_rd.gnt;
      if (fb_mf_rd.req && fb_mf_rd.gnt) begin
        if (fb_mf_rd.write) $error("tb_dfe: write on the feedback mf read port");
        if (!mf_mem.exists(int'(fb_mf_rd.addr))) begin
          $error("tb_dfe: feedback read of mf row %0d, which the test did not load",
                 fb_mf_rd.addr);
          fb_return_data[0] <= 'x;
        end else begin
          fb_return_data[0] <= mf_mem[int'(fb_mf_rd.addr)];
        end
      end
      if (soft_rd.req && soft_rd.gnt) begin
        if (soft_rd.write) $error("tb_dfe: write on the soft read port");
        if (!soft_mem.exists(soft_key)) begin
          $error("tb_dfe: read of soft row %0d in pass %0d, which the test did not load",
                 soft_rd.addr, read_pass_q);
          soft_return_data[0] <= 'x;
        end else begin
          soft_return_data[0] <= soft_mem[soft_key];
        end
      end
      for (int i = 1; i < MaxLatency; i++) begin
        fb_return_valid[i]   <= fb_return_valid[i-1];
        fb_return_data[i]    <= fb_return_data[i-1];
        soft_return_valid[i] <= soft_return_valid[i-1];
        soft_return_data[i]  <= soft_return_data[i-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Feedback transform stand-in: every block returns unchanged
  // --------------------------------------------------------------------------
  dft_beat_t fb_echo_queue[$];
  logic      fb_echo_last [$];
  logic      fb_dft_in_stall, fb_dft_out_stall;

  assign fb_dft_in.ready  = rst_n && !fb_dft_in_stall;
  assign fb_dft_out.valid = rst_n && !fb_dft_out_stall && (fb_echo_queue.size() != 0);
  assign fb_dft_out.data  = (fb_echo_queue.size() != 0) ? fb_echo_queue[0] : '0;
  assign fb_dft_out.last  = (fb_echo_last.size() != 0) ? fb_echo_last[0] : 1'b0;

  always_ff @(posedge clk) begin
    fb_dft_in_stall <= ($urandom_range(99) < stall);
    if (!fb_dft_out.valid || fb_dft_out.ready) fb_dft_out_stall <= ($urandom_range(99) < stall);
    if (!rst_n) begin
      fb_echo_queue.delete();
      fb_echo_last.delete();
    end else begin
      if (fb_dft_out.valid && fb_dft_out.ready) begin
        void'(fb_echo_queue.pop_front());
        void'(fb_echo_last.pop_front());
      end
      if (fb_dft_in.valid && fb_dft_in.ready) begin
        fb_echo_queue.push_back(fb_dft_in.data);
        fb_echo_last.push_back(fb_dft_in.last);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transform: zm_dft, or a stand-in that returns every block unchanged
  // --------------------------------------------------------------------------
  if (USE_DFT) begin : g_dft
    zm_dft u_dft (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_stream (dft_in),
        .out_stream(dft_out)
    );
  end else begin : g_echo
    dft_beat_t echo_queue[$];
    logic      echo_last [$];
    logic      dft_in_stall, dft_out_stall;

    assign dft_in.ready  = rst_n && !dft_in_stall;
    assign dft_out.valid = rst_n && !dft_out_stall && (echo_queue.size() != 0);
    assign dft_out.data  = (echo_queue.size() != 0) ? echo_queue[0] : '0;
    assign dft_out.last  = (echo_last.size() != 0) ? echo_last[0] : 1'b0;

    always_ff @(posedge clk) begin
      dft_in_stall <= ($urandom_range(99) < stall);
      if (!dft_out.valid || dft_out.ready) dft_out_stall <= ($urandom_range(99) < stall);
      if (!rst_n) begin
        echo_queue.delete();
        echo_last.delete();
      end else begin
        if (dft_out.valid && dft_out.ready) begin
          void'(echo_queue.pop_front());
          void'(echo_last.pop_front());
        end
        if (dft_in.valid && dft_in.ready) begin
          echo_queue.push_back(dft_in.data);
          echo_last.push_back(dft_in.last);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output sinks with random backpressure
  // --------------------------------------------------------------------------
  int          req_file, stats_file, done_file, dft_file, demap_file;
  int          fb_req_file, fb_stats_file, fb_done_file, fb_dft_file, fb_demap_file;
  int          soft_done_file;
  int unsigned soft_done_seen, soft_done_expect;
  logic        fb_req_stall, fb_stats_stall, fb_done_stall, fb_demap_stall;
  int unsigned req_seen, done_seen, dft_seen, demap_seen;
  logic        req_stall, stats_stall, done_stall, demap_stall;

  assign inv_req.ready      = rst_n && !req_stall;
  assign weight_stats.ready = rst_n && !stats_stall;
  assign eq_done.ready      = rst_n && !done_stall;
  assign demap_out.ready    = rst_n && !demap_stall;
  assign fb_inv_req.ready      = rst_n && !fb_req_stall;
  assign fb_weight_stats.ready = rst_n && !fb_stats_stall;
  assign fb_done.ready         = rst_n && !fb_done_stall;
  assign fb_demap_out.ready    = rst_n && !fb_demap_stall;

  initial begin
    req_file   = $fopen("req.txt", "w");
    stats_file = $fopen("stats.txt", "w");
    done_file  = $fopen("done.txt", "w");
    dft_file   = $fopen("dft.txt", "w");
    demap_file = $fopen("demap.txt", "w");
    fb_req_file   = $fopen("fbreq.txt", "w");
    fb_stats_file = $fopen("fbstats.txt", "w");
    fb_done_file  = $fopen("fbdone.txt", "w");
    fb_dft_file   = $fopen("fbdft.txt", "w");
    fb_demap_file = $fopen("fbdemap.txt", "w");
    soft_done_file = $fopen("softdone.txt", "w");
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_done_seen <= 0;
    end else if (soft_done.valid && soft_done.ready) begin
      $fdisplay(soft_done_file, "%0d %h", soft_done.last, soft_done.data);
      soft_done_seen <= soft_done_seen + 1;
    end
  end

  always_ff @(posedge clk) begin
    fb_req_stall   <= ($urandom_range(99) < stall);
    fb_stats_stall <= ($urandom_range(99) < stall);
    fb_done_stall  <= ($urandom_range(99) < stall);
    fb_demap_stall <= ($urandom_range(99) < stall);
    if (!rst_n) begin
      fb_req_seen   <= 0;
      fb_stats_seen <= 0;
      fb_done_seen  <= 0;
      fb_dft_seen   <= 0;
      fb_demap_seen <= 0;
    end else begin
      if (fb_inv_req.valid && fb_inv_req.ready) begin
        $fdisplay(fb_req_file, "%0d %h", fb_inv_req.last, fb_inv_req.data);
        fb_req_seen <= fb_req_seen + 1;
      end
      if (fb_weight_stats.valid && fb_weight_stats.ready) begin
        $fdisplay(fb_stats_file, "%0d %h", fb_weight_stats.last, fb_weight_stats.data);
        fb_stats_seen <= fb_stats_seen + 1;
      end
      if (fb_done.valid && fb_done.ready) begin
        $fdisplay(fb_done_file, "%0d %h", fb_done.last, fb_done.data);
        fb_done_seen <= fb_done_seen + 1;
      end
      if (fb_dft_in.valid && fb_dft_in.ready) begin
        $fdisplay(fb_dft_file, "%0d %h", fb_dft_in.last, fb_dft_in.data);
        fb_dft_seen <= fb_dft_seen + 1;
      end
      if (fb_demap_out.valid && fb_demap_out.ready) begin
        $fdisplay(fb_demap_file, "%0d %h", fb_demap_out.last, fb_demap_out.data);
        fb_demap_seen <= fb_demap_seen + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    req_stall   <= ($urandom_range(99) < stall);
    stats_stall <= ($urandom_range(99) < stall);
    done_stall  <= ($urandom_range(99) < stall);
    demap_stall <= ($urandom_range(99) < stall);
    if (!rst_n) begin
      req_seen   <= 0;
      stats_seen <= 0;
      done_seen  <= 0;
      dft_seen   <= 0;
      demap_seen <= 0;
    end else begin
      if (inv_req.valid && inv_req.ready) begin
        $fdisplay(req_file, "%0d %h", inv_req.last, inv_req.data);
        req_seen <= req_seen + 1;
      end
      if (weight_stats.valid && weight_stats.ready) begin
        $fdisplay(stats_file, "%0d %h", weight_stats.last, weight_stats.data);
        stats_seen <= stats_seen + 1;
      end
      if (eq_done.valid && eq_done.ready) begin
        $fdisplay(done_file, "%0d %h", eq_done.last, eq_done.data);
        done_seen <= done_seen + 1;
      end
      if (dft_in.valid && dft_in.ready) begin
        $fdisplay(dft_file, "%0d %h", dft_in.last, dft_in.data);
        dft_seen <= dft_seen + 1;
      end
      if (demap_out.valid && demap_out.ready) begin
        $fdisplay(demap_file, "%0d %h", demap_out.last, demap_out.data);
        demap_seen <= demap_seen + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Equalizer rate: rows written into the turn buffer and the cycles they span
  // --------------------------------------------------------------------------
  int unsigned rows_written;
  int unsigned first_row_cycle;
  int unsigned last_row_cycle;
  int unsigned fb_rows_written;
  int unsigned fb_first_row_cycle;
  int unsigned fb_last_row_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_rows_written <= 0;
    end else if (u_dfe.u_fb.row_valid) begin
      if (fb_rows_written == 0) fb_first_row_cycle <= cycle;
      fb_last_row_cycle <= cycle;
      fb_rows_written   <= fb_rows_written + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_written <= 0;
    end else if (u_dfe.row_valid) begin
      if (rows_written == 0) first_row_cycle <= cycle;
      last_row_cycle <= cycle;
      rows_written   <= rows_written + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence and watchdog
  // --------------------------------------------------------------------------
  // A reset in mid-traffic restarts every input from its first word, and the
  // output files mark it, so only the outputs after the last mark are checked
  task automatic mark_reset();
    $fdisplay(req_file, "reset");
    $fdisplay(stats_file, "reset");
    $fdisplay(done_file, "reset");
    $fdisplay(dft_file, "reset");
    $fdisplay(demap_file, "reset");
    $fdisplay(fb_req_file, "reset");
    $fdisplay(fb_stats_file, "reset");
    $fdisplay(fb_done_file, "reset");
    $fdisplay(fb_dft_file, "reset");
    $fdisplay(fb_demap_file, "reset");
    $fdisplay(soft_done_file, "reset");
  endtask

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
        mark_reset();
        rst_n <= 1'b1;
        continue;
      end
      if (req_seen == req_expect && stats_seen == stats_expect &&
          done_seen == done_expect && dft_seen == dft_expect &&
          demap_seen == demap_expect && cmd_index == cmd_count &&
          fb_req_seen == fb_req_expect && fb_stats_seen == fb_stats_expect &&
          fb_done_seen == fb_done_expect && fb_dft_seen == fb_dft_expect &&
          fb_demap_seen == fb_demap_expect && fb_cmd_index == fb_cmd_count &&
          soft_done_seen == soft_done_expect) begin
        break;
      end
    end
    repeat (50) @(posedge clk);
    $fclose(req_file);
    $fclose(stats_file);
    $fclose(done_file);
    $fclose(dft_file);
    $fclose(demap_file);
    $fclose(fb_req_file);
    $fclose(fb_stats_file);
    $fclose(fb_done_file);
    $fclose(fb_dft_file);
    $fclose(fb_demap_file);
    $fclose(soft_done_file);
    if (cycle >= max_cycles) begin
      $display("tb_dfe: watchdog after %0d cycles: req %0d stats %0d done %0d dft %0d demap %0d",
               cycle, req_seen, stats_seen, done_seen, dft_seen, demap_seen);
      $display("tb_dfe: feedback req %0d stats %0d done %0d dft %0d demap %0d soft %0d",
               fb_req_seen, fb_stats_seen, fb_done_seen, fb_dft_seen, fb_demap_seen,
               soft_done_seen);
      $display("TEST FAILED");
    end else begin
      $display("tb_dfe: all outputs seen after %0d cycles", cycle);
      $display("tb_dfe: rate %0d rows in %0d cycles", rows_written,
               last_row_cycle - first_row_cycle + 1);
      $display("tb_dfe: feedback rate %0d rows in %0d cycles", fb_rows_written,
               fb_last_row_cycle - fb_first_row_cycle + 1);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
