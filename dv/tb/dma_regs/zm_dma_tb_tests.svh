// ============================================================================
// zm_dma_tb_tests.svh : DMA and register unit tests
// ============================================================================

// ==========================================================================
// Reference descriptor checks
// ==========================================================================
// Written from the word layout of the descriptor tables, independent of the
// package structs
int unsigned dft_prb_counts[] = '{
    1,
    2,
    3,
    4,
    5,
    6,
    8,
    9,
    10,
    12,
    15,
    16,
    18,
    20,
    24,
    25,
    27,
    30,
    32,
    36,
    40,
    45,
    48,
    50,
    54,
    60,
    64,
    72,
    75,
    80,
    81,
    90,
    96,
    100,
    108,
    120,
    125,
    128,
    135,
    144,
    150,
    160,
    162,
    180,
    192,
    200,
    216,
    225,
    240,
    243,
    250,
    256,
    270
};

function automatic logic [31:0] word_of(logic [DescBits-1:0] desc, int w);
  return desc[32*w+:32];
endfunction

function automatic logic [7:0] model_status(logic [DescBits-1:0] desc, bit downlink);
  logic        [31:0] w0 = word_of(desc, 0);
  logic        [31:0] w1 = word_of(desc, 1);
  logic        [31:0] w2 = word_of(desc, 2);
  logic        [63:0] mods = {word_of(desc, 5), word_of(desc, 4)};
  int unsigned        start = w1[8:0];
  int unsigned        count = w1[24:16];
  int unsigned        layers = w2[4:0];
  int unsigned        passes = w2[10:8];
  int unsigned        granule = w2[19:16];
  int unsigned        factors = w2[26:24];
  bit                 neumann = downlink ? w0[25] : w0[26];
  bit                 dfts = !downlink && w0[25];
  bit                 smooth = 0;
  if (downlink) begin
    if (w0[7:0] != 8'h11) return 8'h10;
  end else begin
    if (w0[7:0] == 8'h02) return 8'h00;
    if (w0[7:0] != 8'h01) return 8'h10;
  end
  foreach (dft_prb_counts[i]) if (dft_prb_counts[i] == count) smooth = 1;
  if (count < 1 || start + count > 273 || (dfts && !smooth)) return 8'h11;
  if (layers < 1 || layers > NUM_LAYER) return 8'h12;
  if (!downlink) begin
    if (passes < 1 || passes > 4) return 8'h13;
    if (granule != 4 && granule != 12) return 8'h14;
    for (int l = 0; l < layers; l++) begin
      int unsigned m = mods[4*l+:4];
      if (m != 2 && m != 4 && m != 6 && m != 8) return 8'h15;
    end
  end
  if (neumann && (factors < 1 || factors > 4)) return 8'h1a;
  return 8'h00;
endfunction

// Random descriptor, valid unless one field is spoiled
function automatic logic [DescBits-1:0] random_desc(bit downlink, int unsigned spoil_pct);
  logic [DescBits-1:0] d;
  int unsigned layers = 1 + $urandom % NUM_LAYER;
  int unsigned count = 1 + $urandom % 100;
  int unsigned start = $urandom % (274 - count);
  int unsigned mods[4] = '{2, 4, 6, 8};
  for (int w = 0; w < 16; w++) d[32*w+:32] = $urandom;
  d[7:0]   = downlink ? 8'h11 : (($urandom % 8 == 0) ? 8'h02 : 8'h01);
  d[27:25] = {1'b0, 2'($urandom)};
  if (!downlink && d[25]) count = dft_prb_counts[$urandom%40];
  start = $urandom % (274 - count);
  d[63:32] = {7'd0, 9'(count), 7'd0, 9'(start)};
  d[95:64] = {
    5'd0,
    3'(1 + $urandom % 4),
    4'd0,
    (($urandom % 2) ? 4'd4 : 4'd12),
    5'd0,
    3'(1 + $urandom % 4),
    3'd0,
    5'(layers)
  };
  for (int l = 0; l < 16; l++) d[128+4*l+:4] = 4'(mods[$urandom%4]);
  if (($urandom % 100) < spoil_pct) begin
    case ($urandom % 9)
      0: d[7:0] = 8'($urandom);
      1: d[56:48] = 9'd0;
      2: d[40:32] = 9'(274 - 1 - ($urandom % 5));
      3: d[68:64] = ($urandom % 2) ? 5'd0 : 5'(NUM_LAYER + 1 + $urandom % 8);
      4: d[74:72] = ($urandom % 2) ? 3'd0 : 3'(5 + $urandom % 3);
      5: d[83:80] = 4'($urandom);
      6: d[128+4*($urandom%layers)+:4] = 4'($urandom % 2 ? 0 : 5);
      7: begin
        d[26:25] = 2'b11;
        d[90:88] = ($urandom % 2) ? 3'd0 : 3'(5 + $urandom % 3);
      end
      default: begin
        d[25] = 1'b1;
        d[56:48] = 9'(7 * (1 + $urandom % 30));
      end
    endcase
  end
  return d;
endfunction

// ==========================================================================
// Ring helpers
// ==========================================================================
function automatic logic [ApbAddrWidth-1:0] ring_reg(int ring, int offset);
  return ApbAddrWidth'(12'h040 + 12'h020 * ring + offset);
endfunction

task automatic setup_ring(int ring, longint unsigned base, int unsigned size);
  apb_write(ring_reg(ring, 0), base[31:0]);
  apb_write(ring_reg(ring, 4), base[63:32]);
  apb_write(ring_reg(ring, 8), size);
endtask

function automatic longint unsigned random_base(longint unsigned region);
  return region + (longint'($urandom % 4096) << 6);
endfunction

// Software producer for a job ring with an independent status model
task automatic run_job_ring(int ring, int unsigned size, longint unsigned base, int unsigned total,
                            int unsigned spoil_pct, ref logic [7:0] expected_status[$],
                            ref logic [DescBits-1:0] expected_desc[$]);
  int unsigned posted = 0;
  logic [31:0] head;
  while (posted < total) begin
    apb_read(ring_reg(ring, 12), head);
    if (16'(posted - head) < size) begin
      int unsigned room = size - 16'(posted - head);
      int unsigned chunk = 1 + $urandom % room;
      if (chunk > total - posted) chunk = total - posted;
      for (int i = 0; i < chunk; i++) begin
        logic [DescBits-1:0] d = random_desc(ring == 1, spoil_pct);
        u_mem.write_beat((base >> 6) + (posted % size), d);
        expected_desc.push_back(d);
        expected_status.push_back(model_status(d, ring == 1));
        posted++;
      end
      apb_write(ring_reg(ring, 16), 32'(16'(posted)));
    end
    repeat ($urandom % 40) @(posedge clk);
  end
endtask

task automatic compare_ring(string name, ref desc_item_t got[$], ref logic [7:0] status[$],
                            ref logic [DescBits-1:0] desc[$]);
  if (got.size() != desc.size()) begin
    fail($sformatf("%s: %0d descriptors out, %0d posted", name, got.size(), desc.size()));
  end
  for (int i = 0; i < got.size() && i < desc.size(); i++) begin
    if (got[i].desc !== desc[i]) fail($sformatf("%s: descriptor %0d differs", name, i));
    if (8'(got[i].status) !== status[i]) begin
      fail($sformatf(
           "%s: descriptor %0d status 0x%02x, model 0x%02x", name, i, got[i].status, status[i]));
    end
  end
endtask

task automatic wait_cycles_until_idle(int unsigned limit);
  int unsigned n = 0;
  while (n < limit && !(clients_drained() && u_mem.outstanding == 0)) begin
    @(posedge clk);
    n++;
  end
endtask

// ==========================================================================
// Test: registers
// ==========================================================================
task automatic test_regs();
  logic [31:0] value;
  logic [31:0] version = {8'(NUM_LAYER), 8'(NUM_ANT), 16'h0001};
  logic [ApbAddrWidth-1:0] zero_regs[] = '{
      12'h008,
      12'h010,
      12'h014,
      12'h018,
      12'h01c,
      12'h020,
      12'h040,
      12'h044,
      12'h048,
      12'h04c,
      12'h050,
      12'h060,
      12'h064,
      12'h068,
      12'h06c,
      12'h070,
      12'h080,
      12'h084,
      12'h088,
      12'h08c,
      12'h090,
      12'h0a0,
      12'h0a4,
      12'h100,
      12'h104,
      12'h108,
      12'h10c,
      12'h110
  };
  logic [ApbAddrWidth-1:0] unmapped[] = '{
      12'h024,
      12'h03c,
      12'h054,
      12'h0a8,
      12'h0cc,
      12'h0fc,
      12'h114,
      12'h800,
      12'hffc
  };

  // Reset values
  check_reg(12'h000, 32'h5a4d_494d, "ID");
  check_reg(12'h004, version, "VERSION");
  check_reg(12'h00c, 32'h0000_0010, "STATUS");
  check_reg(12'h0c0, 32'h0000_0100, "RESID_BOUND");
  check_reg(12'h0c4, 32'h0000_0010, "PIVOT_MIN");
  check_reg(12'h0c8, 32'h0000_0004, "DL_SHARE");
  foreach (zero_regs[i]) check_reg(zero_regs[i], '0, "reset value");

  // Read and write with byte strobes
  begin
    logic [ApbAddrWidth-1:0] rw_regs[] = '{
        12'h040,
        12'h044,
        12'h048,
        12'h050,
        12'h060,
        12'h064,
        12'h068,
        12'h070,
        12'h080,
        12'h084,
        12'h088,
        12'h090,
        12'h0a0,
        12'h0a4,
        12'h0c0,
        12'h0c4,
        12'h0c8,
        12'h014
    };
    logic [31:0] masks[] = '{
        32'hffff_ffc0,
        '1,
        '1,
        32'h0000_ffff,
        32'hffff_ffc0,
        '1,
        '1,
        32'h0000_ffff,
        32'hffff_ffc0,
        '1,
        '1,
        32'h0000_ffff,
        32'hffff_ffc0,
        '1,
        32'h0000_ffff,
        32'h0000_ffff,
        32'h0000_000f,
        32'h0000_00ff
    };
    foreach (rw_regs[i]) begin
      logic [31:0] first = $urandom;
      logic [31:0] second = $urandom;
      logic [ 3:0] strb = 4'($urandom);
      logic [31:0] merged;
      apb_write(rw_regs[i], first);
      check_reg(rw_regs[i], first & masks[i], "written value");
      apb_write(rw_regs[i], second, strb);
      for (int b = 0; b < 4; b++) merged[8*b+:8] = strb[b] ? second[8*b+:8] : first[8*b+:8];
      // DL_SHARE and INT_ENABLE live in byte 0 only
      check_reg(rw_regs[i], merged & masks[i], "strobed write");
      apb_write(rw_regs[i], '0);
    end
  end
  apb_write(12'h0c0, 32'h0000_0100);
  apb_write(12'h0c4, 32'h0000_0010);
  apb_write(12'h0c8, 32'h0000_0004);
  @(posedge clk);
  if (resid_bound != 16'h0100 || pivot_min != 16'h0010 || dl_share != 4'd4) begin
    fail("setting outputs do not follow the registers");
  end
  apb_write(12'h0a0, 32'h1234_5678);
  apb_write(12'h0a4, 32'h9abc_def0);
  @(posedge clk);
  if (spill_base != 64'h9abc_def0_1234_5640) fail("SPILL_BASE output");

  // Read-only registers ignore writes
  apb_write(12'h000, '1);
  apb_write(12'h004, '1);
  apb_write(12'h00c, '1);
  apb_write(12'h018, '1);
  apb_write(12'h04c, '1);
  apb_write(12'h100, '1);
  check_reg(12'h000, 32'h5a4d_494d, "ID after write");
  check_reg(12'h004, version, "VERSION after write");
  check_reg(12'h00c, 32'h0000_0010, "STATUS after write");
  check_reg(12'h018, '0, "ERR_DETAIL after write");
  check_reg(12'h04c, '0, "HEAD after write");
  check_reg(12'h100, '0, "counter after write");

  // Unmapped offsets
  foreach (unmapped[i]) begin
    apb_write(unmapped[i], '1);
    check_reg(unmapped[i], '0, "unmapped offset");
  end

  // Interrupt status, enable and irq
  pulse_events(7'b000_0111, 1);
  check_reg(12'h010, 32'h0000_0070, "INT_STATUS after events");
  if (irq) fail("irq with no enable");
  apb_write(12'h014, 32'h0000_0020);
  repeat (2) @(posedge clk);
  if (!irq) fail("irq not raised");
  apb_write(12'h010, 32'h0000_0020, 4'h0);
  check_reg(12'h010, 32'h0000_0070, "W1C with no strobe");
  apb_write(12'h010, 32'h0000_0020);
  check_reg(12'h010, 32'h0000_0050, "W1C of one bit");
  repeat (2) @(posedge clk);
  if (irq) fail("irq not lowered");

  // W1C and a new event on the same bit in one cycle
  fork
    apb_write(12'h010, 32'h0000_0010);
    begin
      repeat (2) @(posedge clk);
      ev_bits <= 7'b000_0001;
      @(posedge clk);
      ev_bits <= '0;
    end
  join
  check_reg(12'h010, 32'h0000_0050, "W1C against a new event");
  apb_write(12'h010, 32'h0000_00ff);
  check_reg(12'h010, '0, "W1C of all bits");

  // Counters
  pulse_events(7'b010_0000, 5);
  pulse_events(7'b000_1000, 3);
  pulse_events(7'b001_0000, 2);
  pulse_events(7'b000_0001, 4);
  @(posedge clk);
  slot_cycles       <= 32'd245_760;
  slot_cycles_valid <= 1'b1;
  @(posedge clk);
  slot_cycles_valid <= 1'b0;
  check_reg(12'h100, 32'd245_760, "CNT_SLOT_CYCLES");
  check_reg(12'h104, 32'd5, "CNT_IN_STALL");
  check_reg(12'h108, 32'd6, "CNT_DROP_SLOTS");
  check_reg(12'h10c, 32'd3, "CNT_UL_JOBS");
  check_reg(12'h110, 32'd2, "CNT_DL_JOBS");
  force u_dut.u_regs.cnt_in_stall_q = 32'hffff_fffe;
  @(posedge clk);
  release u_dut.u_regs.cnt_in_stall_q;
  pulse_events(7'b010_0000, 3);
  check_reg(12'h104, 32'hffff_ffff, "counter saturation");
  apb_write(12'h010, 32'h0000_00ff);

  // Control pulses
  apb_write(12'h008, 32'h0000_a508);
  apb_write(12'h008, 32'h0000_0004, 4'b0001);
  apb_write(12'h008, 32'h0000_3c08, 4'b0001);
  repeat (2) @(posedge clk);
  if (abort_all_count != 1) fail($sformatf("%0d ABORT_ALL pulses", abort_all_count));
  if (abort_tag_count != 2) fail($sformatf("%0d ABORT_TAG pulses", abort_tag_count));
  if (abort_tag_seen != 8'ha5) fail("ABORT_TAG without byte 1 must use the held tag");
  check_reg(12'h008, 32'h0000_a500, "CTRL after pulses");

  // Enabling with invalid ring sizes halts both job rings
  apb_write(12'h008, 32'h0000_0001);
  repeat (4) @(posedge clk);
  if (!enable) fail("enable output");
  check_reg(12'h010, 32'h0000_0006, "INT_STATUS after bad sizes");
  check_reg(12'h00c, 32'h0000_0013, "STATUS after bad sizes");
  apb_write(12'h008, 32'h0000_0000);
  apb_write(12'h010, 32'h0000_0006);
  check_reg(12'h010, 32'h0000_0000, "INT_STATUS cleared");
endtask

// ==========================================================================
// Test: job rings with wrap-around
// ==========================================================================
task automatic test_ring_wrap(int unsigned spoil_pct, int unsigned rounds,
                              int unsigned fixed_size = 0);
  logic [7:0] ul_status[$];
  logic [DescBits-1:0] ul_descs[$];
  logic [7:0] dl_status[$];
  logic [DescBits-1:0] dl_descs[$];
  int unsigned ul_size = (fixed_size != 0) ? fixed_size : 2 << ($urandom % 6);
  int unsigned dl_size = (fixed_size != 0) ? fixed_size : 2 << ($urandom % 6);
  longint unsigned ul_base = random_base(64'h0000_0012_0000_0000);
  longint unsigned dl_base = random_base(64'h0000_0034_0000_0000);
  logic [31:0] value;
  int counts[logic [7:0]];

  $display("UL ring size %0d base 0x%0x, DL ring size %0d base 0x%0x", ul_size, ul_base, dl_size,
           dl_base);
  setup_ring(0, ul_base, ul_size);
  setup_ring(1, dl_base, dl_size);
  apb_write(12'h008, 32'h1);
  fork
    run_job_ring(0, ul_size, ul_base, rounds * ul_size + $urandom % ul_size, spoil_pct, ul_status,
                 ul_descs);
    run_job_ring(1, dl_size, dl_base, rounds * dl_size + $urandom % dl_size, spoil_pct, dl_status,
                 dl_descs);
  join
  repeat (400) @(posedge clk);
  compare_ring("UL ring", ul_got, ul_status, ul_descs);
  compare_ring("DL ring", dl_got, dl_status, dl_descs);
  check_reg(ring_reg(0, 12), 32'(16'(ul_descs.size())), "UL HEAD");
  check_reg(ring_reg(1, 12), 32'(16'(dl_descs.size())), "DL HEAD");
  check_reg(12'h010, '0, "INT_STATUS after ring traffic");

  foreach (ul_status[i]) counts[ul_status[i]]++;
  foreach (dl_status[i]) counts[dl_status[i]]++;
  foreach (counts[code]) $display("status 0x%02x: %0d descriptors", code, counts[code]);
  if (spoil_pct != 0) begin
    logic [7:0] codes[] = '{8'h00, 8'h10, 8'h11, 8'h12, 8'h13, 8'h14, 8'h15, 8'h1a};
    foreach (codes[i])
    if (!counts.exists(codes[i])) fail($sformatf("status 0x%02x never seen", codes[i]));
  end
endtask

// ==========================================================================
// Test: read reorder buffer
// ==========================================================================
function automatic int unsigned bursts_of(longint unsigned addr, int unsigned beats);
  int unsigned n = 0;
  longint unsigned beat = addr >> 6;
  while (beats != 0) begin
    int unsigned room = 64 - int'(beat % 64);
    int unsigned len = (beats < 16) ? beats : 16;
    if (room < len) len = room;
    beat += len;
    beats -= len;
    n++;
  end
  return n;
endfunction

task automatic test_rob(int unsigned requests, bit page_edges, bit expect_full = 1'b0);
  int unsigned expected_bursts = 0;
  longint unsigned region = 64'h0000_00ab_0000_0000;
  u_mem.set_error_page(region + 64'h3000, 2'b10);
  u_mem.set_error_page(region + 64'h7000, 2'b11);
  for (int n = 0; n < requests; n++) begin
    rd_req_t r;
    int k = $urandom % NumClients;
    longint unsigned addr;
    int unsigned beats;
    if (page_edges) begin
      addr  = region + (longint'(1 + $urandom % 15) << 12) - (longint'(1 + $urandom % 20) << 6);
      beats = 1 + $urandom % 80;
      if (n == 0) beats = 0;
      // Carry out of the low 32 bits of the beat address
      if (n == 1) begin
        addr  = 64'h0000_003f_ffff_ff00;
        beats = 20;
      end
    end else begin
      addr  = region + (longint'($urandom % 512) << 6);
      beats = 1 + $urandom % 40;
    end
    r.addr  = addr;
    r.beats = 8'(beats);
    r.tag   = 8'($urandom);
    expected_bursts += bursts_of(addr, (beats == 0) ? 256 : beats);
    client_req_q[k].push_back(r);
    if ($urandom % 4 == 0) repeat ($urandom % 20) @(posedge clk);
  end
  wait_cycles_until_idle(200000);
  repeat (20) @(posedge clk);
  if (!clients_drained()) fail("client beats missing");
  if (u_mem.ar_count != expected_bursts) begin
    fail($sformatf("%0d AR bursts, model %0d", u_mem.ar_count, expected_bursts));
  end
  $display("ROB: %0d beats returned, %0d bursts, at most %0d reads outstanding", client_beats_done,
           u_mem.ar_count, u_mem.max_outstanding);
  if (expect_full && u_mem.max_outstanding != AxiMaxReads) begin
    fail($sformatf("only %0d reads were outstanding at once", u_mem.max_outstanding));
  end
  if (u_mem.protocol_errors != 0) fail("AXI attribute errors");
endtask

// ==========================================================================
// Test: completion ring
// ==========================================================================
function automatic cpl_rec_t random_record();
  cpl_rec_t rec;
  for (int w = 0; w < CplBytes / 4; w++) rec[32*w+:32] = $urandom;
  return rec;
endfunction

function automatic cpl_rec_t read_record(longint unsigned addr);
  cpl_rec_t rec;
  for (int b = 0; b < CplBeats; b++) rec[BeatBits*b+:BeatBits] = u_mem.read_beat((addr >> 6) + b);
  return rec;
endfunction

longint unsigned spill_base_tb = 64'h0000_0057_0000_0000;
wr_data_t        spill_expect                            [longint unsigned];

task automatic test_cpl_ring();
  int unsigned size = 2 << ($urandom % 5);
  longint unsigned base = random_base(64'h0000_0056_0000_0000);
  int unsigned total = 5 * size + 3;
  cpl_rec_t expected[$];
  int unsigned consumed = 0;
  logic [31:0] head;
  logic [31:0] status;

  $display("completion ring size %0d base 0x%0x", size, base);
  setup_ring(2, base, size);
  for (int i = 0; i < total; i++) begin
    cpl_rec_t rec = random_record();
    expected.push_back(rec);
    cpl_q.push_back(rec);
  end

  // Spill writes share the W channel with the records
  for (int n = 0; n < 40; n++) begin
    wr_req_t req;
    req.addr  = spill_base_tb + (longint'(n) << 13) + (longint'($urandom % 100) << 6);
    req.beats = 8'(1 + $urandom % 40);
    sw_req_q.push_back(req);
    for (int b = 0; b < req.beats; b++) begin
      wr_data_t w;
      for (int k = 0; k < 16; k++) w.data[32*k+:32] = $urandom;
      w.strb = 64'($urandom) << 32 | 64'($urandom);
      sw_data_q.push_back(w);
      spill_expect[((req.addr>>6)+b)] = w;
    end
  end

  while (consumed < total) begin
    repeat ($urandom % 300) @(posedge clk);
    apb_read(ring_reg(2, 12), head);
    if (16'(head - consumed) > size) fail("completion ring overrun");
    if (head != consumed) begin
      int unsigned take = 1 + $urandom % (16'(head - consumed));
      for (int i = 0; i < take; i++) begin
        longint unsigned addr = base + longint'((consumed % size) * CplBytes);
        if (read_record(addr) !== expected[consumed]) begin
          fail($sformatf("completion record %0d differs", consumed));
        end
        consumed++;
      end
      apb_write(ring_reg(2, 16), 32'(16'(consumed)));
    end
  end
  while (sw_rsp_got.size() < 40) @(posedge clk);
  foreach (sw_rsp_got[i]) if (sw_rsp_got[i] !== 1'b0) fail("spill write response error");
  foreach (spill_expect[beat]) begin
    logic [AxiDataWidth-1:0] got = u_mem.read_beat(beat);
    logic [AxiDataWidth-1:0] want = u_mem.pattern(beat);
    for (int b = 0; b < AxiStrbWidth; b++) begin
      if (spill_expect[beat].strb[b]) want[8*b+:8] = spill_expect[beat].data[8*b+:8];
    end
    if (got !== want) fail($sformatf("spill beat at 0x%0x differs", beat << 6));
  end
  if (cpl_stall_cycles == 0) fail("the full ring never held the completion stream");
  apb_read(12'h010, status);
  if (!status[IntCompletion]) fail("Completion interrupt bit not set");
endtask

// ==========================================================================
// Test: flush in the middle of a spill write burst
// ==========================================================================
int unsigned     new_ar_in_flush;
int unsigned     new_aw_in_flush;
logic            ar_hold_q;
logic            aw_hold_q;
longint unsigned cpl_region_lo;
longint unsigned cpl_region_hi;

always @(posedge clk) begin
  if (rst_n && flush_req) begin
    if (arvalid && !ar_hold_q) new_ar_in_flush++;
    if (awvalid && !aw_hold_q && !(awaddr >= cpl_region_lo && awaddr < cpl_region_hi)) begin
      new_aw_in_flush++;
    end
  end
  ar_hold_q <= arvalid && !arready && rst_n;
  aw_hold_q <= awvalid && !awready && rst_n;
end

task automatic test_flush();
  longint unsigned                    spill_addr = 64'h0000_0078_0000_0000;
  longint unsigned                    cpl_base = 64'h0000_0079_0000_0000;
  cpl_rec_t                           rec = random_record();
  logic            [AxiDataWidth-1:0] beat_data                            [16];
  int unsigned                        burst_beats = 0;
  logic            [            31:0] value;
  wr_req_t                            req;
  longint unsigned                    ring_base = 64'h0000_007a_0000_0fc0;
  logic            [    DescBits-1:0] descs                                [ 6];

  cpl_region_lo = cpl_base;
  cpl_region_hi = cpl_base + 8 * CplBytes;
  u_mem.rd_lat_min = 100;
  u_mem.rd_lat_max = 200;
  u_mem.wr_lat_min = 60;
  u_mem.wr_lat_max = 90;
  setup_ring(2, cpl_base, 8);
  setup_ring(0, ring_base, 8);
  setup_ring(1, ring_base + 64'h1000, 8);
  apb_write(12'h014, 32'h0000_0080);
  for (int i = 0; i < 6; i++) begin
    descs[i] = random_desc(0, 0);
    u_mem.write_beat((ring_base >> 6) + i, descs[i]);
  end

  // Reads in flight across the flush
  for (int k = 0; k < NumClients; k++) begin
    rd_req_t r;
    r.addr  = 64'h0000_0077_0000_0000 + (longint'(k) << 12);
    r.beats = 8'd30;
    r.tag   = 8'(k);
    client_req_q[k].push_back(r);
  end

  // A 16-beat spill burst with only 5 beats of data supplied
  req.addr  = spill_addr;
  req.beats = 8'd16;
  sw_req_q.push_back(req);
  for (int b = 0; b < 16; b++) begin
    wr_data_t w;
    for (int k = 0; k < 16; k++) w.data[32*k+:32] = $urandom;
    w.strb = '1;
    beat_data[b] = w.data;
    if (b < 5) sw_data_q.push_back(w);
  end
  while (u_mem.w_log.size() < 3 && !(wvalid && wready)) @(posedge clk);
  repeat (30) @(posedge clk);

  // Descriptor reads in flight when the flush starts
  apb_write(ring_reg(0, 16), 32'd6);
  apb_write(12'h008, 32'h0000_0001);
  repeat (15) @(posedge clk);
  apb_write(12'h008, 32'h0000_0003);
  check_reg(12'h008, 32'h0000_0003, "CTRL during flush");
  if (!flush_req) fail("flush request not raised");

  // The aborted job's record, stale spill data and a new spill request
  cpl_q.push_back(rec);
  for (int b = 5; b < 8; b++) begin
    wr_data_t w;
    w.data = beat_data[b];
    w.strb = '1;
    sw_data_q.push_back(w);
  end
  req.addr  = spill_addr + 64'h1000;
  req.beats = 8'd4;
  sw_req_q.push_back(req);
  apb_write(12'h008, 32'h0000_0005);

  repeat (1500) @(posedge clk);
  check_reg(12'h008, 32'h0000_0003, "CTRL before the scheduler finished");
  if (ul_got.size() != 0) fail("descriptors handed on during the flush");
  check_reg(ring_reg(0, 12), 32'd0, "HEAD during the flush");
  check_reg(ring_reg(2, 12), 32'd1, "completion written after the drain");
  if (read_record(cpl_base) !== rec) fail("completion record written in the flush differs");

  foreach (u_mem.w_log[i]) begin
    if (u_mem.w_log[i].addr >= spill_addr && u_mem.w_log[i].addr < spill_addr + 1024) begin
      int b = int'((u_mem.w_log[i].addr - spill_addr) >> 6);
      if (b < 5) begin
        if (u_mem.w_log[i].strb !== '1 || u_mem.w_log[i].data !== beat_data[b]) begin
          fail($sformatf("spill beat %0d before the flush changed", b));
        end
      end else if (u_mem.w_log[i].strb !== '0) begin
        fail($sformatf("spill beat %0d after the flush has WSTRB set", b));
      end
      burst_beats++;
    end
  end
  if (burst_beats != 16) fail($sformatf("spill burst sent %0d beats", burst_beats));
  if (sw_rsp_got.size() != 2 || sw_rsp_got[0] !== 1'b1 || sw_rsp_got[1] !== 1'b1) begin
    fail($sformatf("spill responses in the flush: %p", sw_rsp_got));
  end
  if (sw_data_q.size() != 0) fail("stale spill data was not drained");
  if (abort_all_count != 0 || abort_tag_count != 0) fail("ABORT written in a flush had effect");
  if (u_mem.outstanding != 0) fail("reads still outstanding");
  if (!clients_drained()) fail("client reads lost in the flush");

  @(posedge clk);
  flush_done <= 1'b1;
  @(posedge clk);
  flush_done <= 1'b0;
  repeat (10) @(posedge clk);
  check_reg(12'h008, 32'h0000_0001, "CTRL after the flush");
  check_reg(12'h010, 32'h0000_0081, "INT_STATUS after the flush");
  if (!irq) fail("FlushDone interrupt");
  if (flush_req) fail("flush request still raised");
  check_reg(ring_reg(2, 0), cpl_base[31:0], "registers keep their values");
  check_reg(ring_reg(2, 8), 32'd8, "registers keep their values");
  if (new_ar_in_flush != 0 || new_aw_in_flush != 0) begin
    fail($sformatf("%0d AR and %0d AW issued during the flush", new_ar_in_flush, new_aw_in_flush));
  end

  // The dropped descriptors are fetched again, once each
  repeat (600) @(posedge clk);
  check_reg(ring_reg(0, 12), 32'd6, "HEAD after the flush");
  if (ul_got.size() != 6) fail($sformatf("%0d descriptors after the flush", ul_got.size()));
  foreach (ul_got[i]) if (i < 6 && ul_got[i].desc !== descs[i]) fail("descriptor after the flush");

  // Spill writes work again
  sw_rsp_got.delete();
  req.addr  = spill_addr + 64'h2000;
  req.beats = 8'd4;
  sw_req_q.push_back(req);
  for (int b = 0; b < 4; b++) begin
    wr_data_t w;
    w.data = beat_data[b];
    w.strb = '1;
    sw_data_q.push_back(w);
  end
  repeat (400) @(posedge clk);
  if (sw_rsp_got.size() != 1 || sw_rsp_got[0] !== 1'b0) fail("spill write after the flush");
  for (int b = 0; b < 4; b++) begin
    if (u_mem.read_beat(((spill_addr + 64'h2000) >> 6) + b) !== beat_data[b]) begin
      fail("spill data after the flush");
    end
  end
endtask

// ==========================================================================
// Test: AXI errors on rings and spill writes
// ==========================================================================
task automatic test_errors();
  longint unsigned ul_base  = 64'h0000_009a_0001_0000;
  longint unsigned cpl_base = 64'h0000_009b_0002_0000;
  longint unsigned spill    = 64'h0000_009c_0003_0000;
  logic [DescBits-1:0] descs [3];
  cpl_rec_t rec = random_record();
  wr_req_t req;

  // Descriptor read error halts the ring
  u_mem.set_error_page(ul_base, 2'b10);
  setup_ring(0, ul_base, 8);
  setup_ring(1, ul_base + 64'h1_0000, 8);
  for (int i = 0; i < 3; i++) begin
    descs[i] = random_desc(0, 0);
    u_mem.write_beat((ul_base >> 6) + i, descs[i]);
  end
  apb_write(ring_reg(0, 16), 32'd3);
  apb_write(12'h008, 32'h1);
  repeat (300) @(posedge clk);
  check_reg(12'h010, 32'h0000_0002, "INT_STATUS after a descriptor read error");
  check_reg(12'h00c, 32'h0000_0011, "STATUS with the UL ring halted");
  check_reg(12'h018, 32'h8000_0002, "ERR_DETAIL of a descriptor read");
  check_reg(12'h01c, ul_base[31:0], "ERR_ADDR_LO");
  check_reg(12'h020, ul_base[63:32], "ERR_ADDR_HI");
  check_reg(ring_reg(0, 12), 32'd0, "HEAD held on error");
  if (ul_got.size() != 0) fail("descriptors passed on from a failed read");

  // Resume
  u_mem.clear_error_pages();
  apb_write(12'h010, 32'h0000_0002);
  repeat (300) @(posedge clk);
  check_reg(ring_reg(0, 12), 32'd3, "HEAD after resume");
  if (ul_got.size() != 3) fail("descriptors after resume");
  for (int i = 0; i < 3 && i < ul_got.size(); i++) begin
    if (ul_got[i].desc !== descs[i]) fail("descriptor after resume differs");
  end
  check_reg(12'h018, 32'h0000_0002, "ERR_DETAIL released");

  // Completion write error halts the completion ring, the record is kept
  u_mem.set_error_page(cpl_base, 2'b11);
  setup_ring(2, cpl_base, 4);
  cpl_q.push_back(rec);
  repeat (300) @(posedge clk);
  check_reg(12'h010, 32'h0000_0008, "INT_STATUS after a completion write error");
  check_reg(12'h00c, 32'h0000_0014, "STATUS with the completion ring halted");
  check_reg(12'h018, 32'h8000_011f, "ERR_DETAIL of a completion write");
  check_reg(12'h01c, cpl_base[31:0], "ERR_ADDR_LO of the write");
  check_reg(ring_reg(2, 12), 32'd0, "completion HEAD held on error");

  // A later error does not replace the held one, even after an INT_STATUS
  // write that leaves a ring error standing
  apb_write(12'h010, 32'h0000_0001);
  begin
    rd_req_t r;
    u_mem.set_error_page(64'h0000_009d_0000_0000, 2'b10);
    r.addr  = 64'h0000_009d_0000_0000;
    r.beats = 8'd2;
    r.tag   = 8'd7;
    client_req_q[0].push_back(r);
    repeat (200) @(posedge clk);
    check_reg(12'h018, 32'h8000_011f, "ERR_DETAIL held");
  end

  u_mem.clear_error_pages();
  apb_write(12'h010, 32'h0000_0008);
  repeat (300) @(posedge clk);
  check_reg(ring_reg(2, 12), 32'd1, "completion HEAD after resume");
  if (read_record(cpl_base) !== rec) fail("completion record after resume");
  check_reg(12'h010, 32'h0000_0001, "INT_STATUS after resume");

  // Spill write error
  u_mem.set_error_page(spill, 2'b10);
  req.addr  = spill;
  req.beats = 8'd20;
  sw_req_q.push_back(req);
  for (int b = 0; b < 20; b++) begin
    wr_data_t w;
    w.data = {16{$urandom}};
    w.strb = '1;
    sw_data_q.push_back(w);
  end
  repeat (400) @(posedge clk);
  if (sw_rsp_got.size() != 1 || sw_rsp_got[0] !== 1'b1) fail("spill write error response");
  check_reg(12'h018, 32'h8000_011e, "ERR_DETAIL of a spill write");
  check_reg(12'h01c, spill[31:0], "ERR_ADDR_LO of the spill write");

  // Invalid size halts the ring until it is fixed and resumed
  apb_write(12'h010, 32'h0000_00ff);
  apb_write(ring_reg(0, 8), 32'd3);
  repeat (10) @(posedge clk);
  check_reg(12'h010, 32'h0000_0002, "INT_STATUS after a bad size");
  apb_write(ring_reg(0, 8), 32'h0002_0000);
  apb_write(12'h010, 32'h0000_0002);
  repeat (10) @(posedge clk);
  check_reg(12'h010, 32'h0000_0002, "INT_STATUS after a size above 65536");
  apb_write(ring_reg(0, 8), 32'd8);
  apb_write(12'h010, 32'h0000_0002);
  repeat (10) @(posedge clk);
  check_reg(12'h010, 32'h0000_0000, "INT_STATUS after the size was fixed");
endtask

// ==========================================================================
// Test: reset in mid-traffic
// ==========================================================================
task automatic test_reset_mid();
  logic [31:0] value;
  int unsigned stalls;

  u_mem.rd_lat_max = 120;
  fork
    test_rob(150, 1'b0);
    begin
      repeat (300 + $urandom % 300) @(posedge clk);
      disable fork;
    end
  join_any
  disable fork;

  // Reset lands with reads, writes and an APB setup phase in flight
  begin
    wr_req_t req;
    req.addr  = 64'h0000_00cc_0000_0000;
    req.beats = 8'd16;
    sw_req_q.push_back(req);
    for (int b = 0; b < 6; b++) begin
      wr_data_t w;
      w.data = {16{$urandom}};
      w.strb = '1;
      sw_data_q.push_back(w);
    end
  end
  repeat (40) @(posedge clk);
  rst_n <= 1'b0;
  psel  <= 1'b0;
  repeat (4) @(posedge clk);

  // Setup phase in the last reset cycle, access phase in the first cycle after it
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  paddr   <= 12'h000;
  @(posedge clk);
  rst_n   <= 1'b1;
  penable <= 1'b1;
  stalls = 0;
  do begin
    @(posedge clk);
    if (!pready) stalls++;
  end while (!pready);
  if (prdata !== 32'h5a4d_494d) fail("ID read across the end of reset");
  if (stalls > 1) fail($sformatf("%0d wait states after reset", stalls));
  psel    <= 1'b0;
  penable <= 1'b0;

  // A second reset, then a setup phase in the first cycle after it
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (3) @(posedge clk);
  rst_n   <= 1'b1;
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= 1'b0;
  paddr   <= 12'h0c0;
  @(posedge clk);
  penable <= 1'b1;
  @(posedge clk);
  if (!pready) fail("wait state on the first access after reset");
  if (prdata !== 32'h0000_0100) fail("RESID_BOUND on the first access after reset");
  psel    <= 1'b0;
  penable <= 1'b0;

  check_reg(12'h010, '0, "INT_STATUS after reset");
  check_reg(ring_reg(0, 12), '0, "HEAD after reset");
  check_reg(12'h008, '0, "CTRL after reset");
  if (reset_cycles < 6) fail("reset was not applied");

  // Traffic runs again
  u_mem.max_outstanding = 0;
  u_mem.ar_count = 0;
  test_rob(60, 1'b0);
endtask

// ==========================================================================
// Test: sustained data rates
// ==========================================================================
longint unsigned rate_first[2];
longint unsigned rate_last [2];
int unsigned     rate_beats[2];

always @(posedge clk) begin
  if (rst_n && cdata_valid[0] && cdata_ready[0]) begin
    if (rate_beats[0] == 0) rate_first[0] = cycles;
    rate_last[0] = cycles;
    rate_beats[0]++;
  end
  if (rst_n && wvalid && wready) begin
    if (rate_beats[1] == 0) rate_first[1] = cycles;
    rate_last[1] = cycles;
    rate_beats[1]++;
  end
end

// ==========================================================================
// Test: reorder slot shares
// ==========================================================================
// The Gram reload client (2) holds its data while it and the uplink clients
// have reads queued, and downlink channel reads (3) must still be served
task automatic test_rob_share();
  longint unsigned region = 64'h0000_00cd_0000_0000;
  int unsigned reload_peak = 0;
  int unsigned dl_beats = 0;
  int unsigned n = 0;
  u_mem.rd_lat_min = 20;
  u_mem.rd_lat_max = 60;
  client_hold[2] = 1'b1;
  for (int r = 0; r < 24; r++) begin
    rd_req_t q;
    q.addr = region + (longint'(r) << 10);
    q.beats = 8'd16;
    q.tag = 8'(r);
    client_req_q[2].push_back(q);
    for (int k = 0; k < 2; k++) begin
      q.addr = region + 64'h10_0000 + (longint'(2 * r + k) << 10);
      q.tag = 8'(64 + 2 * r + k);
      client_req_q[k].push_back(q);
    end
  end
  // Uplink data held as well, so that reads of every other client fill the slots
  client_hold[0] = 1'b1;
  client_hold[1] = 1'b1;
  repeat (2000) begin
    @(posedge clk);
    if (int'(u_dut.u_rd.held_q[RD_SPILL]) > reload_peak) reload_peak = u_dut.u_rd.held_q[RD_SPILL];
  end
  for (int r = 0; r < 12; r++) begin
    rd_req_t q;
    q.addr = region + 64'h20_0000 + (longint'(r) << 10);
    q.beats = 8'd16;
    q.tag = 8'(128 + r);
    client_req_q[3].push_back(q);
  end
  while (n < 20000 && (client_req_q[3].size() != 0 || client_exp_q[3].size() != 0)) begin
    @(posedge clk);
    n++;
    if (int'(u_dut.u_rd.held_q[RD_SPILL]) > reload_peak) reload_peak = u_dut.u_rd.held_q[RD_SPILL];
  end
  $display("ROB share: Gram reloads held at most %0d slots, downlink reads done in %0d cycles",
           reload_peak, n);
  if (client_req_q[3].size() != 0 || client_exp_q[3].size() != 0) begin
    fail("downlink channel reads not served while the other clients held their data");
  end
  if (reload_peak != 8) fail($sformatf("Gram reloads held %0d slots, bound 8", reload_peak));
  client_hold = '0;
  wait_cycles_until_idle(200000);
  repeat (20) @(posedge clk);
  if (!clients_drained()) fail("client beats missing");
endtask

task automatic test_rate();
  real read_rate;
  real write_rate;
  u_mem.ar_ready_pct = 100;
  u_mem.r_valid_pct  = 100;
  u_mem.aw_ready_pct = 100;
  u_mem.w_ready_pct  = 100;
  u_mem.rd_lat_min   = 40;
  u_mem.rd_lat_max   = 40;
  u_mem.interleave   = 1'b0;
  u_mem.in_order     = 1'b1;
  client_ready_pct   = 100;
  rate_beats         = '{0, 0};

  for (int n = 0; n < 64; n++) begin
    rd_req_t r;
    r.addr  = 64'h0000_00ee_0000_0000 + (longint'(n) << 10);
    r.beats = 8'd16;
    r.tag   = 8'(n);
    client_req_q[0].push_back(r);
  end
  for (int n = 0; n < 32; n++) begin
    wr_req_t req;
    req.addr  = 64'h0000_00ef_0000_0000 + (longint'(n) << 10);
    req.beats = 8'd16;
    sw_req_q.push_back(req);
    for (int b = 0; b < 16; b++) begin
      wr_data_t w;
      w.data = {16{$urandom}};
      w.strb = '1;
      sw_data_q.push_back(w);
    end
  end
  wait_cycles_until_idle(20000);
  repeat (200) @(posedge clk);
  read_rate  = real'(rate_beats[0]) / real'(rate_last[0] - rate_first[0] + 1);
  write_rate = real'(rate_beats[1]) / real'(rate_last[1] - rate_first[1] + 1);
  $display("read data rate %0.3f beats per cycle over %0d beats", read_rate, rate_beats[0]);
  $display("write data rate %0.3f beats per cycle over %0d beats", write_rate, rate_beats[1]);
  if (read_rate < 0.95) fail("read path below one beat per cycle");
  if (write_rate < 0.95) fail("write path below one beat per cycle");
  if (sw_rsp_got.size() != 32) fail("spill responses missing");
endtask

// ==========================================================================
// Test: C register header against the package
// ==========================================================================
import "DPI-C" function int zm_hdr_reg(int index);
import "DPI-C" function int zm_hdr_reg_count();
import "DPI-C" function int zm_hdr_int(int index);
import "DPI-C" function int zm_hdr_status(int index);
import "DPI-C" function int zm_hdr_id();
import "DPI-C" function int zm_hdr_record_bytes(int kind);
import "DPI-C" function int zm_hdr_record_word(
  int kind,
  int field,
  int word
);

localparam int unsigned RecordWidth = CplBytes * 8;

function automatic logic [RecordWidth-1:0] header_record(int kind, int field);
  logic [RecordWidth-1:0] bits = '0;
  for (int w = 0; w < zm_hdr_record_bytes(kind) / 4; w++) begin
    bits[32*w+:32] = 32'(zm_hdr_record_word(kind, field, w));
  end
  return bits;
endfunction

task automatic test_header();
  logic [ApbAddrWidth-1:0] regs[] = '{
      RegId,
      RegVersion,
      RegCtrl,
      RegStatus,
      RegIntStatus,
      RegIntEnable,
      RegErrDetail,
      RegErrAddrLo,
      RegErrAddrHi,
      RegUlRingBaseLo,
      RegUlRingBaseHi,
      RegUlRingSize,
      RegUlRingHead,
      RegUlRingTail,
      RegDlRingBaseLo,
      RegDlRingBaseHi,
      RegDlRingSize,
      RegDlRingHead,
      RegDlRingTail,
      RegCplRingBaseLo,
      RegCplRingBaseHi,
      RegCplRingSize,
      RegCplRingHead,
      RegCplRingTail,
      RegSpillBaseLo,
      RegSpillBaseHi,
      RegResidBound,
      RegPivotMin,
      RegDlShare,
      RegCntSlotCycles,
      RegCntInStall,
      RegCntDropSlots,
      RegCntUlJobs,
      RegCntDlJobs,
      RegUlRingTail,
      RegDlRingHead,
      RegCplRingBaseHi
  };
  int unsigned ints[] = '{
      IntCompletion,
      IntUlRingErr,
      IntDlRingErr,
      IntCplRingErr,
      IntSlotDrop,
      IntInputErr,
      IntDlErr,
      IntFlushDone
  };
  status_e codes[] = '{
      ST_OK,
      ST_ABORTED,
      ST_SLOT_MISSING,
      ST_INPUT_ERROR,
      ST_AXI_ERROR,
      ST_REJ_TYPE,
      ST_REJ_PRB,
      ST_REJ_LAYERS,
      ST_REJ_PASSES,
      ST_REJ_GRANULE,
      ST_REJ_MOD,
      ST_REJ_OVERLAP,
      ST_REJ_LAST,
      ST_REJ_JOB_COUNT,
      ST_REJ_DUPLICATE,
      ST_REJ_FACTORS,
      ST_REJ_SLOT_DONE
  };
  int fields = 0;

  if (zm_hdr_reg_count() != regs.size()) fail("header register count");
  foreach (regs[i]) begin
    if (zm_hdr_reg(i) != int'(regs[i])) begin
      fail($sformatf("header offset %0d is 0x%03x, package 0x%03x", i, zm_hdr_reg(i), regs[i]));
    end
  end
  foreach (ints[i]) if (zm_hdr_int(i) != (1 << ints[i])) fail($sformatf("header INT bit %0d", i));
  foreach (codes[i])
    if (zm_hdr_status(i) != int'(codes[i])) fail($sformatf("header status %0d", i));
  if (zm_hdr_id() != int'(IdValue)) fail("header ID value");
  if (zm_hdr_record_bytes(
          0
      ) != DescBytes || zm_hdr_record_bytes(
          1
      ) != DescBytes || zm_hdr_record_bytes(
          2
      ) != CplBytes)
    fail("header record sizes");

  // Every named field of every record, set to all ones on both sides
  for (int f = 0; f < 17; f++) begin
    ul_desc_t d = '0;
    case (f)
      0:       d.desc_type = desc_type_e'('1);
      1:       d.tag = '1;
      2:       d.slot_num = '1;
      3:       d.last_in_slot = '1;
      4:       d.waveform = waveform_e'('1);
      5:       d.inv_mode = inv_mode_e'('1);
      6:       d.prb_start = '1;
      7:       d.prb_count = '1;
      8:       d.num_layers = '1;
      9:       d.passes = '1;
      10:      d.granule = '1;
      11:      d.neumann_factors = '1;
      12:      d.symbol_mask = '1;
      13:      d.chan_exp = '1;
      14:      d.modulation = '1;
      15:      d.chan_addr = '1;
      default: d.noise_addr = '1;
    endcase
    if (header_record(0, f) !== RecordWidth'(d)) fail($sformatf("uplink descriptor field %0d", f));
    fields++;
  end
  for (int f = 0; f < 14; f++) begin
    dl_desc_t d = '0;
    case (f)
      0:       d.desc_type = desc_type_e'('1);
      1:       d.tag = '1;
      2:       d.slot_num = '1;
      3:       d.last_in_slot = '1;
      4:       d.inv_mode = inv_mode_e'('1);
      5:       d.prb_start = '1;
      6:       d.prb_count = '1;
      7:       d.num_layers = '1;
      8:       d.neumann_factors = '1;
      9:       d.alpha_mant = '1;
      10:      d.alpha_exp = '1;
      11:      d.chan_exp = '1;
      12:      d.layer_power = '1;
      default: d.chan_addr = '1;
    endcase
    if (header_record(1, f) !== RecordWidth'(d))
      fail($sformatf("downlink descriptor field %0d", f));
    fields++;
  end
  for (int f = 0; f < 12; f++) begin
    cpl_rec_t c = '0;
    case (f)
      0:       c.desc_type = desc_type_e'('1);
      1:       c.tag = '1;
      2:       c.slot_num = '1;
      3:       c.status = status_e'('1);
      4:       c.singular_count = '1;
      5:       c.residual_count = '1;
      6:       c.passes_done = '1;
      7:       c.fallback_count = '1;
      8:       c.delta = '1;
      9:       c.kappa = '1;
      10:      c.gamma = '1;
      default: c.sinr_log2 = '1;
    endcase
    if (header_record(2, f) !== c) fail($sformatf("completion record field %0d", f));
    fields++;
  end
  $display("header: %0d offsets, %0d record fields compared", regs.size(), fields);
endtask

// ==========================================================================
// Test: modulation codes of unused layers
// ==========================================================================
logic [3:0] bad_modulations[] = '{0, 1, 3, 5, 7, 9, 10, 11, 12, 13, 14, 15};

// Uplink job with bad modulation codes from one layer up
function automatic logic [DescBits-1:0] layer_mod_desc(
    int unsigned layers, int unsigned first_spoiled, logic [3:0] code);
  logic [DescBits-1:0] d = random_desc(1'b0, 0);
  d[7:0]   = 8'h01;
  d[68:64] = 5'(layers);
  for (int l = first_spoiled; l < 16; l++) begin
    d[128+4*l+:4] = bad_modulations[$urandom%bad_modulations.size()];
  end
  if (first_spoiled < 16) d[128+4*first_spoiled+:4] = code;
  return d;
endfunction

task automatic post_ul_ring(int unsigned size, longint unsigned base,
                            ref logic [DescBits-1:0] descs[$]);
  int unsigned posted = 0;
  logic [31:0] head;
  while (posted < descs.size()) begin
    apb_read(ring_reg(0, 12), head);
    if (16'(posted - head) < size) begin
      int unsigned chunk = size - 16'(posted - head);
      if (chunk > descs.size() - posted) chunk = descs.size() - posted;
      for (int i = 0; i < chunk; i++) begin
        u_mem.write_beat((base >> 6) + (posted % size), descs[posted]);
        posted++;
      end
      apb_write(ring_reg(0, 16), 32'(16'(posted)));
    end
    repeat ($urandom % 20) @(posedge clk);
  end
endtask

task automatic test_unused_mod();
  logic [DescBits-1:0] descs[$];
  logic [7:0] status[$];
  longint unsigned base = random_base(64'h0000_0012_0000_0000);
  int unsigned accepted = 0;
  int unsigned rejected = 0;

  // Every bad code on the first unused layer, then on the last active one
  for (int unsigned layers = 1; layers < NUM_LAYER; layers++) begin
    foreach (bad_modulations[c]) begin
      descs.push_back(layer_mod_desc(layers, layers, bad_modulations[c]));
      status.push_back(8'h00);
      descs.push_back(layer_mod_desc(layers, layers - 1, bad_modulations[c]));
      status.push_back(8'h15);
    end
  end
  descs.push_back(layer_mod_desc(NUM_LAYER, NUM_LAYER, 4'd0));
  status.push_back(8'h00);
  descs.push_back(layer_mod_desc(NUM_LAYER, NUM_LAYER - 1, 4'd0));
  status.push_back(8'h15);

  foreach (descs[i]) begin
    logic [7:0] model = model_status(descs[i], 1'b0);
    if (model !== status[i]) begin
      fail($sformatf("descriptor %0d: model 0x%02x, specification 0x%02x", i, model, status[i]));
    end
  end

  setup_ring(0, base, 16);
  apb_write(12'h008, 32'h1);
  post_ul_ring(16, base, descs);
  repeat (400) @(posedge clk);
  compare_ring("UL ring", ul_got, status, descs);
  check_reg(ring_reg(0, 12), 32'(16'(descs.size())), "UL HEAD");

  foreach (status[i]) if (status[i] == 8'h00) accepted++;
  rejected = status.size() - accepted;
  $display("unused modulation: %0d accepted, %0d rejected", accepted, rejected);
endtask

// ==========================================================================
// Test: reads left in the splitters when a flush begins
// ==========================================================================
bit          flush_ended;
int unsigned ar_after_flush;

always @(posedge clk) begin
  if (rst_n && flush_ended && arvalid && arready) ar_after_flush++;
end

task automatic test_flush_reads();
  longint unsigned region = 64'h0000_00ce_0000_0000;
  int unsigned     wait_cycles;

  u_mem.rd_lat_min = 300;
  u_mem.rd_lat_max = 400;
  local_answers    = 1'b1;
  flush_ended      = 1'b0;
  local_beats_seen = 0;

  // Channel and noise reads far beyond the reorder slots
  for (int r = 0; r < 4; r++) begin
    rd_req_t req;
    req.addr  = region + (longint'(r) << 14);
    req.beats = 8'd0;
    req.tag   = 8'(r);
    client_req_q[0].push_back(req);
  end
  for (int r = 0; r < 3; r++) begin
    rd_req_t req;
    req.addr  = region + 64'h10_0000 + (longint'(r) << 12);
    req.beats = 8'd40;
    req.tag   = 8'(8 + r);
    client_req_q[1].push_back(req);
  end
  repeat (150 + $urandom % 250) @(posedge clk);

  // Flush, with the scheduler done soon after
  apb_write(RegCtrl, 32'h0000_0002);
  @(posedge clk);
  if (!flush_req) fail("flush request not raised");
  repeat (20 + $urandom % 40) @(posedge clk);
  flush_done <= 1'b1;
  @(posedge clk);
  flush_done <= 1'b0;

  // Every accepted request is answered before FlushDone
  wait_cycles = 0;
  while (flush_req && wait_cycles < 50000) begin
    @(posedge clk);
    wait_cycles++;
  end
  if (flush_req) fail("flush did not end");
  flush_ended = 1'b1;
  if (!clients_drained()) fail("flush ended with client reads not answered");
  if (u_mem.outstanding != 0) fail("flush ended with reads outstanding");
  if (local_beats_seen == 0) fail("no read was left in a splitter when the flush began");
  if (new_ar_in_flush != 0) fail($sformatf("%0d AR issued during the flush", new_ar_in_flush));
  check_reg(RegIntStatus, 32'h0000_0080, "INT_STATUS after the flush");

  // Nothing of the flushed reads is issued afterwards
  repeat (3000) @(posedge clk);
  if (ar_after_flush != 0) fail($sformatf("%0d AR issued after the flush", ar_after_flush));

  // Reads work again
  begin
    rd_req_t req;
    req.addr  = region + 64'h20_0000;
    req.beats = 8'd48;
    req.tag   = 8'd5;
    client_req_q[0].push_back(req);
  end
  wait_cycles = 0;
  while (!clients_drained() && wait_cycles < 5000) begin
    @(posedge clk);
    wait_cycles++;
  end
  if (!clients_drained()) fail("read after the flush not answered");
  if (ar_after_flush != 3) fail($sformatf("%0d AR for the read after the flush", ar_after_flush));
  $display("flush reads: %0d beats answered locally", local_beats_seen);
endtask

// ==========================================================================
// Test: outputs in the first cycle of a reset
// ==========================================================================
// rst_n falls between two rising edges, and the outputs are sampled at the
// first edge that sees it low
bit          check_reset_first;
int unsigned reset_first_samples;

always @(posedge clk) begin
  if (check_reset_first && !rst_n) begin
    reset_first_samples++;
    if (arvalid || awvalid || wvalid || irq) begin
      fail($sformatf("in reset AR %0b AW %0b W %0b irq %0b", arvalid, awvalid, wvalid, irq));
    end
  end
end

task automatic test_reset_first();
  int unsigned wait_cycles;

  u_mem.ar_ready_pct = 0;
  u_mem.aw_ready_pct = 0;
  u_mem.w_ready_pct  = 0;
  apb_write(RegIntEnable, 32'h0000_0010);
  pulse_events(7'h01, 1);
  begin
    rd_req_t req;
    wr_req_t wreq;
    req.addr  = 64'h0000_00cf_0000_0000;
    req.beats = 8'd16;
    req.tag   = 8'd1;
    client_req_q[0].push_back(req);
    wreq.addr  = 64'h0000_00cf_0001_0000;
    wreq.beats = 8'd4;
    sw_req_q.push_back(wreq);
    for (int b = 0; b < 4; b++) begin
      wr_data_t w;
      w.data = {16{$urandom}};
      w.strb = '1;
      sw_data_q.push_back(w);
    end
  end

  wait_cycles = 0;
  while (!(arvalid && awvalid && wvalid && irq) && wait_cycles < 2000) begin
    @(posedge clk);
    wait_cycles++;
  end
  if (!(arvalid && awvalid && wvalid && irq)) fail("outputs not raised before the reset");

  check_reset_first = 1'b1;
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  check_reset_first = 1'b0;
  if (reset_first_samples != 3) fail($sformatf("%0d reset cycles sampled", reset_first_samples));

  // Traffic runs again
  u_mem.ar_ready_pct = 80;
  u_mem.aw_ready_pct = 80;
  u_mem.w_ready_pct  = 80;
  repeat (5) @(posedge clk);
  u_mem.ar_count = 0;
  test_rob(40, 1'b0);
endtask

// ==========================================================================
// Test sequencer
// ==========================================================================
initial begin
  string name;
  rst_n             = 1'b0;
  psel              = 1'b0;
  penable           = 1'b0;
  pwrite            = 1'b0;
  paddr             = '0;
  pwdata            = '0;
  pstrb             = '0;
  ev_bits           = '0;
  flush_done        = 1'b0;
  sched_idle        = 1'b1;
  slot_cycles_valid = 1'b0;
  slot_cycles       = '0;
  sw_data_hold      = 1'b0;
  cycles            = 0;
  watchdog_limit    = 400000;
  void'($value$plusargs("watchdog=%d", watchdog_limit));
  if (!$value$plusargs("test=%s", name)) name = "regs";
  debug = $test$plusargs("debug");

  repeat (5) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);

  case (name)
    "regs":       test_regs();
    "ring_wrap":  test_ring_wrap(0, 6);
    "desc_check": test_ring_wrap(45, 25, 16);
    "unused_mod": test_unused_mod();
    "rob": begin
      // Short and long latencies mixed, then only long ones so that every
      // slot is in flight at once
      u_mem.rd_lat_min = 1;
      u_mem.rd_lat_max = 400;
      test_rob(400, 1'b0);
      u_mem.rd_lat_min = 200;
      u_mem.ar_count = 0;
      client_beats_done = 0;
      test_rob(150, 1'b0, 1'b1);
    end
    "split_4k": begin
      u_mem.interleave = 1'b0;
      test_rob(150, 1'b1);
    end
    "rob_share":  test_rob_share();
    "cpl_ring":   test_cpl_ring();
    "rate":       test_rate();
    "header":     test_header();
    "flush":      test_flush();
    "errors":     test_errors();
    "reset_mid":  test_reset_mid();
    "flush_reads": test_flush_reads();
    "reset_first": test_reset_first();
    default:      fail($sformatf("unknown test %s", name));
  endcase

  repeat (20) @(posedge clk);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
end
