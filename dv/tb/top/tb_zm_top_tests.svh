// ============================================================================
// tb_zm_top_tests.svh : reset and register tests of the top level
// ============================================================================

// ----------------------------------------------------------------------------
// Stream stimulus
// ----------------------------------------------------------------------------
function automatic logic [AxisWidth-1:0] random_beat();
  logic [AxisWidth-1:0] beat;
  for (int i = 0; i < AxisWidth / 32; i++) beat[32*i+:32] = $urandom();
  return beat;
endfunction

function automatic logic [UlUserWidth-1:0] ul_slot_start(input logic [SlotNumWidth-1:0] slot);
  ul_user_t user;
  user            = '0;
  user.slot_start = 1'b1;
  user.slot_num   = slot;
  return UlUserWidth'(user);
endfunction

function automatic logic [DlUserWidth-1:0] dl_slot_start(input logic [SlotNumWidth-1:0] slot);
  dl_user_t user;
  user            = '0;
  user.slot_start = 1'b1;
  user.slot_num   = slot;
  return DlUserWidth'(user);
endfunction

task automatic present_streams();
  fork
    ul_source.present(random_beat(), '1, 1'b0, ul_slot_start(8'd3));
    dl_source.present(random_beat(), '1, 1'b0, dl_slot_start(8'd3));
  join
endtask

task automatic idle_streams();
  fork
    ul_source.idle();
    dl_source.idle();
  join
endtask

// ----------------------------------------------------------------------------
// reset: no port accepts a transfer while rst_n is low
// ----------------------------------------------------------------------------
task automatic test_reset();
  int unsigned second_start;

  // Power-on reset with the inputs driven
  rst_n <= 1'b0;
  present_streams();
  apb.present(1'b0, RegId);
  repeat (24) @(posedge clk);
  apb.idle();
  idle_streams();
  apply_reset(2);

  repeat (40) @(posedge clk);
  if (m_axis_llr_tvalid || m_axis_dliq_tvalid) fail("output stream valid with no job");
  if (irq) fail("irq high after reset with no event");

  // Reset in the middle of offered traffic
  present_streams();
  second_start = $urandom_range(20, 5);
  repeat (second_start) @(posedge clk);
  rst_n <= 1'b0;
  apb.present(1'b1, RegIntEnable);
  repeat (12) @(posedge clk);
  apb.idle();
  idle_streams();
  apply_reset(2);
  repeat (20) @(posedge clk);

  if (reset_cycles_checked < 30)
    fail($sformatf("only %0d reset cycles checked", reset_cycles_checked));
endtask

// ----------------------------------------------------------------------------
// registers: map, reset values, access types, first cycle after reset
// ----------------------------------------------------------------------------
task automatic test_registers();
  logic ok;

  // Access in the first cycle after reset
  rst_n <= 1'b0;
  repeat (16) @(posedge clk);
  rst_n <= 1'b1;
  apb.read_check(RegId, IdValue, '1, ok);
  if (!ok) fail("ID read in the first cycle after reset");
  if (apb.last_timeout) return;

  check_reset_values();
  check_identity();
  check_read_write();
  check_strobes();
  check_read_only();
  check_unmapped();
  check_ring_halt();
  check_w1c();
  check_reset_values();
  $display("registers: %0d APB transfers", apb.transfers);
endtask

// ----------------------------------------------------------------------------
// apb_reset: reset in the middle of APB traffic
// ----------------------------------------------------------------------------
task automatic random_register_traffic(input int unsigned count);
  for (int i = 0; i < count; i++) begin
    int   index = rw_registers[$urandom_range(rw_registers.size()-1)];
    logic is_write = $urandom_range(1) != 0;
    apb.transfer(is_write, register_map[index].offset,
                 $urandom() & ~register_map[index].unsafe_mask, is_write ? '1 : '0);
    if (apb.last_aborted || apb.last_timeout) break;
  end
endtask

task automatic test_apb_reset();
  logic ok;
  logic [ApbDataWidth-1:0] data;
  int unsigned reset_in_setup = 0;
  int unsigned reset_in_access = 0;

  apply_reset(16);
  @(posedge clk);

  for (int round = 0; round < 4; round++) begin
    int unsigned delay = $urandom_range(60, 3);
    logic in_access = round % 2 == 1;

    // Traffic with a reset dropped into a setup or an access phase
    fork
      random_register_traffic(1000);
      begin
        // Look just after the edge, so that rst_n falls inside the chosen phase
        repeat (delay) @(posedge clk);
        forever begin
          @(posedge clk);
          #1;
          if (apb.hung || (apb_psel && apb_penable == in_access)) break;
        end
        rst_n <= 1'b0;
        if (in_access) reset_in_access++;
        else reset_in_setup++;
      end
    join
    if (!apb.last_aborted) fail("traffic ended before the reset");
    repeat ($urandom_range(6, 2)) @(posedge clk);

    // First-cycle access, then every register back at its reset value
    rst_n <= 1'b1;
    apb.read_check(RegId, IdValue, '1, ok);
    if (!ok) fail("ID read in the first cycle after reset in traffic");
    if (apb.last_timeout) return;
    check_reset_values();

    // Registers work normally again
    foreach (rw_registers[i]) begin
      register_info_t info = register_map[rw_registers[i]];
      data = $urandom() & info.write_mask & ~info.unsafe_mask;
      apb.write(info.offset, data);
      apb.read_check(info.offset, data, info.write_mask, ok);
      if (!ok) fail($sformatf("%s write after reset in traffic", info.name));
    end
    apply_reset(4);
    @(posedge clk);
  end

  $display("cover: reset in setup phase %0d, in access phase %0d", reset_in_setup, reset_in_access);
  if (reset_in_setup == 0 || reset_in_access == 0) fail("reset phase not covered");
endtask

// ----------------------------------------------------------------------------
// reset_stream: reset in the middle of an antenna slot
// ----------------------------------------------------------------------------
localparam int unsigned ResetRingSize = 16;
localparam logic [AxiAddrWidth-1:0] ResetUlRing = 64'h0001_0000;
localparam logic [AxiAddrWidth-1:0] ResetCplRing = 64'h0003_0000;
localparam logic [AxiAddrWidth-1:0] ResetDlRing = 64'h0002_0000;

// Every ring gets a valid size, because an enabled ring of size zero halts
task automatic open_empty_rings();
  apb.write(RegUlRingBaseLo, ResetUlRing[31:0]);
  apb.write(RegUlRingSize, ResetRingSize);
  apb.write(RegDlRingBaseLo, ResetDlRing[31:0]);
  apb.write(RegDlRingSize, ResetRingSize);
  apb.write(RegCplRingBaseLo, ResetCplRing[31:0]);
  apb.write(RegCplRingSize, ResetRingSize);
  apb.write(RegIntEnable, SlotDropMask);
  apb.write(RegCtrl, CtrlEnable);
endtask

task automatic test_reset_stream();
  logic ok;
  longint unsigned cut;
  longint unsigned slot_beats;
  logic first_valid;
  logic first_ready;

  apply_reset(16);
  @(posedge clk);
  open_empty_rings();
  apb.write(RegResidBound, 32'h0000_0abc);

  // A slot with no job, cut by a reset
  slot_beats = queue_random_slot(8'd7);
  cut = $urandom_range(20_000, 1_000);
  while (ul_source.beats_sent < cut) @(posedge clk);
  apb.read_check(RegCntDropSlots, 32'd1, '1, ok);
  if (!ok) fail("slot before the reset not counted as dropped");
  rst_n <= 1'b0;
  ul_source.idle();
  $display("reset_stream: reset after %0d of %0d beats", ul_source.beats_sent, slot_beats);

  // The next slot start is offered through the reset and in the first cycle after it
  ul_source.present_in_reset = 1'b1;
  slot_beats = queue_random_slot(8'd9);
  repeat ($urandom_range(8, 3)) @(posedge clk);
  rst_n <= 1'b1;
  fork
    begin
      apb.read_check(RegId, IdValue, '1, ok);
      if (!ok) fail("ID read in the first cycle after reset");
    end
    begin
      @(posedge clk);
      first_valid = s_axis_ul_tvalid;
      first_ready = s_axis_ul_tready;
    end
  join
  ul_source.present_in_reset = 1'b0;
  if (!first_valid) fail("no antenna beat offered in the first cycle after reset");
  if (!first_ready) fail("antenna beat in the first cycle after reset not accepted");

  // Registers are back at their reset values while the new slot streams
  apb.read_check(RegResidBound, 32'h0000_0100, '1, ok);
  if (!ok) fail("RESID_BOUND not reset");
  apb.read_check(RegCtrl, '0, '1, ok);
  if (!ok) fail("CTRL not reset");
  apb.read_check(RegIntEnable, '0, '1, ok);
  if (!ok) fail("INT_ENABLE not reset");
  apb.read_check(RegUlRingSize, '0, '1, ok);
  if (!ok) fail("UL_RING_SIZE not reset");

  // The slot after the reset is dropped and counted alone
  open_empty_rings();
  ul_source.wait_done();
  repeat (100) @(posedge clk);
  apb.read_check(RegCntDropSlots, 32'd1, '1, ok);
  if (!ok) fail("CNT_DROP_SLOTS after the reset");
  apb.read_check(RegIntStatus, SlotDropMask, '1, ok);
  if (!ok) fail("INT_STATUS after the slot that followed the reset");
  repeat (2) @(posedge clk);
  if (!irq) fail("irq low with SlotDrop set and enabled");
  if (m_axis_llr_tvalid || blocks_received != 0) fail("LLR output with no job");
  if (m_axi_awvalid || memory.write_log.size() != 0) fail("memory written with no job");
endtask
