// ============================================================================
// tb_zm_top_registers.svh : register map and register checks
// ============================================================================

// Bits in unsafe_mask start commands (flush, aborts, ring fetch), so the
// generic pattern checks always write them as zero.
typedef struct {
  string                   name;
  logic [ApbAddrWidth-1:0] offset;
  logic [ApbDataWidth-1:0] reset_value;
  logic [ApbDataWidth-1:0] write_mask;
  logic [ApbDataWidth-1:0] clear_mask;
  logic [ApbDataWidth-1:0] unsafe_mask;
} register_info_t;

register_info_t register_map[$];
int rw_registers[$];

localparam logic [ApbDataWidth-1:0] CtrlEnable = 32'h0000_0001;
localparam logic [ApbDataWidth-1:0] CtrlFlush = 32'h0000_0002;
localparam logic [ApbDataWidth-1:0] CtrlCommands = 32'h0000_000f;
localparam logic [ApbDataWidth-1:0] CtrlTag = 32'h0000_ff00;
localparam logic [ApbDataWidth-1:0] StatusIdle = 32'h0000_0010;
localparam logic [ApbDataWidth-1:0] IntAll = 32'h0000_00ff;
localparam logic [ApbDataWidth-1:0] IntFlushMask = 32'h0000_0080;

function automatic void add_register(input string name, input logic [ApbAddrWidth-1:0] offset,
                                     input logic [ApbDataWidth-1:0] reset_value,
                                     input logic [ApbDataWidth-1:0] write_mask,
                                     input logic [ApbDataWidth-1:0] clear_mask = '0,
                                     input logic [ApbDataWidth-1:0] unsafe_mask = '0);
  register_map.push_back('{name: name, offset: offset, reset_value: reset_value,
                         write_mask: write_mask, clear_mask: clear_mask, unsafe_mask: unsafe_mask
                         });
  if ((write_mask & ~unsafe_mask) != '0) rw_registers.push_back(register_map.size() - 1);
endfunction

function automatic logic [ApbDataWidth-1:0] version_value();
  return {8'(NUM_LAYER), 8'(NUM_ANT), VersionValue};
endfunction

// --------------------------------------------------------------------------
// Register map
// --------------------------------------------------------------------------
initial begin
  add_register("ID", RegId, IdValue, '0);
  add_register("VERSION", RegVersion, version_value(), '0);
  add_register("CTRL", RegCtrl, '0, CtrlTag | CtrlEnable, '0, CtrlCommands);
  add_register("STATUS", RegStatus, StatusIdle, '0);
  add_register("INT_STATUS", RegIntStatus, '0, '0, IntAll);
  add_register("INT_ENABLE", RegIntEnable, '0, IntAll);
  add_register("ERR_DETAIL", RegErrDetail, '0, '0);
  add_register("ERR_ADDR_LO", RegErrAddrLo, '0, '0);
  add_register("ERR_ADDR_HI", RegErrAddrHi, '0, '0);

  add_register("UL_RING_BASE_LO", RegUlRingBaseLo, '0, 32'hffff_ffc0);
  add_register("UL_RING_BASE_HI", RegUlRingBaseHi, '0, '1);
  add_register("UL_RING_SIZE", RegUlRingSize, '0, '1);
  add_register("UL_RING_HEAD", RegUlRingHead, '0, '0);
  add_register("UL_RING_TAIL", RegUlRingTail, '0, 32'h0000_ffff);
  add_register("DL_RING_BASE_LO", RegDlRingBaseLo, '0, 32'hffff_ffc0);
  add_register("DL_RING_BASE_HI", RegDlRingBaseHi, '0, '1);
  add_register("DL_RING_SIZE", RegDlRingSize, '0, '1);
  add_register("DL_RING_HEAD", RegDlRingHead, '0, '0);
  add_register("DL_RING_TAIL", RegDlRingTail, '0, 32'h0000_ffff);
  add_register("CPL_RING_BASE_LO", RegCplRingBaseLo, '0, 32'hffff_ffc0);
  add_register("CPL_RING_BASE_HI", RegCplRingBaseHi, '0, '1);
  add_register("CPL_RING_SIZE", RegCplRingSize, '0, '1);
  add_register("CPL_RING_HEAD", RegCplRingHead, '0, '0);
  add_register("CPL_RING_TAIL", RegCplRingTail, '0, 32'h0000_ffff);

  add_register("SPILL_BASE_LO", RegSpillBaseLo, '0, 32'hffff_ffc0);
  add_register("SPILL_BASE_HI", RegSpillBaseHi, '0, '1);
  add_register("RESID_BOUND", RegResidBound, 32'h0000_0100, 32'h0000_ffff);
  add_register("PIVOT_MIN", RegPivotMin, 32'h0000_0010, 32'h0000_ffff);
  add_register("DL_SHARE", RegDlShare, 32'h0000_0004, 32'h0000_000f);

  add_register("CNT_SLOT_CYCLES", RegCntSlotCycles, '0, '0);
  add_register("CNT_IN_STALL", RegCntInStall, '0, '0);
  add_register("CNT_DROP_SLOTS", RegCntDropSlots, '0, '0);
  add_register("CNT_UL_JOBS", RegCntUlJobs, '0, '0);
  add_register("CNT_DL_JOBS", RegCntDlJobs, '0, '0);
end

function automatic logic mapped(input logic [ApbAddrWidth-1:0] offset);
  foreach (register_map[i]) if (register_map[i].offset == (offset & ~ApbAddrWidth'(3))) return 1'b1;
  return 1'b0;
endfunction

// --------------------------------------------------------------------------
// Checks
// --------------------------------------------------------------------------
task automatic check_reset_values();
  logic ok;
  foreach (register_map[i]) begin
    apb.read_check(register_map[i].offset, register_map[i].reset_value, '1, ok);
    if (!ok) fail($sformatf("%s reset value", register_map[i].name));
  end
endtask

task automatic check_identity();
  logic ok;
  apb.read_check(RegId, IdValue, '1, ok);
  if (!ok) fail("ID value");
  apb.read_check(RegVersion, version_value(), '1, ok);
  if (!ok) fail("VERSION value");
  if (NUM_ANT == 64 && version_value() != 32'h1040_0001) fail("large-build VERSION constant");
  if (NUM_ANT == 32 && version_value() != 32'h0820_0001) fail("small-build VERSION constant");

  // The two low address bits are ignored
  apb.read_check(RegId | 12'h3, IdValue, '1, ok);
  if (!ok) fail("ID read with address bits 1:0 set");
  apb.write(RegResidBound | 12'h2, 32'h0000_0abc);
  apb.read_check(RegResidBound, 32'h0000_0abc, '1, ok);
  if (!ok) fail("RESID_BOUND write with address bits 1:0 set");
  apb.write(RegResidBound, 32'h0000_0100);
endtask

task automatic check_read_write();
  logic ok;
  logic [ApbDataWidth-1:0] patterns[4];
  foreach (rw_registers[i]) begin
    register_info_t info = register_map[rw_registers[i]];
    patterns = '{32'hffff_ffff, 32'h0000_0000, 32'ha5a5_5a5a, $urandom()};
    foreach (patterns[p]) begin
      logic [ApbDataWidth-1:0] data = patterns[p] & ~info.unsafe_mask;
      apb.write(info.offset, data);
      apb.read_check(info.offset, data & info.write_mask, '1, ok);
      if (!ok) fail($sformatf("%s read back of 0x%08h", info.name, data));
    end
    apb.write(info.offset, info.reset_value);
  end
endtask

task automatic check_strobes();
  logic ok;
  foreach (rw_registers[i]) begin
    register_info_t info = register_map[rw_registers[i]];
    for (int lane = 0; lane < ApbDataWidth / 8; lane++) begin
      logic [ApbDataWidth-1:0] previous;
      logic [ApbDataWidth-1:0] lane_mask;
      logic [ApbDataWidth-1:0] data;
      apb.read(info.offset, previous);
      data      = $urandom() & ~info.unsafe_mask;
      lane_mask = ApbDataWidth'(32'hff) << (8 * lane);
      apb.write(info.offset, data, 4'(1 << lane));
      apb.read_check(info.offset, (data & lane_mask) | (previous & ~lane_mask), info.write_mask,
                     ok);
      if (!ok) fail($sformatf("%s byte %0d strobe", info.name, lane));
    end
    apb.write(info.offset, info.reset_value);
  end
endtask

task automatic check_read_only();
  logic ok;
  foreach (register_map[i]) begin
    register_info_t info = register_map[i];
    if (info.clear_mask != '0 || info.write_mask == '1) continue;
    apb.write(info.offset, ~info.reset_value & ~info.unsafe_mask);
    apb.read_check(info.offset, info.reset_value, ~info.write_mask, ok);
    if (!ok) fail($sformatf("%s read-only bits changed by a write", info.name));
    apb.write(info.offset, info.reset_value);
  end
endtask

task automatic check_unmapped();
  logic ok;
  logic [ApbAddrWidth-1:0] offsets[$];
  for (int offset = 0; offset < 12'h140; offset += 4) begin
    if (!mapped(ApbAddrWidth'(offset))) offsets.push_back(ApbAddrWidth'(offset));
  end
  offsets.push_back(12'h200);
  offsets.push_back(12'h800);
  offsets.push_back(12'hffc);
  foreach (offsets[i]) begin
    apb.check_slverr(1'b1, offsets[i], '1, 1'b0, ok);
    if (!ok) fail($sformatf("PSLVERR on a write of unmapped 0x%03h", offsets[i]));
    apb.read_check(offsets[i], '0, '1, ok);
    if (!ok) fail($sformatf("unmapped 0x%03h does not read zero", offsets[i]));
  end
  check_reset_values();
endtask

// The flush of an idle engine is the one interrupt event a register test can raise
task automatic check_w1c();
  logic ok;
  logic [ApbDataWidth-1:0] data;
  int unsigned polls;

  apb.write(RegResidBound, 32'h0000_1234);
  apb.write(RegCtrl, CtrlFlush);
  polls = 0;
  do begin
    apb.read(RegCtrl, data);
    polls++;
  end while ((data & CtrlFlush) != '0 && polls < 1000 && !apb.last_timeout);
  if ((data & CtrlFlush) != '0) begin
    fail("flush of an idle engine does not complete");
    return;
  end

  apb.read_check(RegIntStatus, IntFlushMask, '1, ok);
  if (!ok) fail("FlushDone not set after the flush");
  apb.read_check(RegResidBound, 32'h0000_1234, '1, ok);
  if (!ok) fail("register value lost in a flush");
  apb.write(RegResidBound, 32'h0000_0100);
  repeat (2) @(posedge clk);
  if (irq) fail("irq high with the interrupt disabled");

  // Strobe low on the byte of the bit, then other bits, then the bit itself
  apb.write(RegIntStatus, IntAll, 4'b1110);
  apb.read_check(RegIntStatus, IntFlushMask, '1, ok);
  if (!ok) fail("W1C bit cleared with its strobe low");
  apb.write(RegIntStatus, IntAll & ~IntFlushMask);
  apb.read_check(RegIntStatus, IntFlushMask, '1, ok);
  if (!ok) fail("W1C bit cleared by a write of other bits");

  apb.write(RegIntEnable, IntFlushMask);
  repeat (2) @(posedge clk);
  if (!irq) fail("irq low with FlushDone set and enabled");
  apb.write(RegIntStatus, IntFlushMask);
  apb.read_check(RegIntStatus, '0, '1, ok);
  if (!ok) fail("W1C bit not cleared");
  repeat (2) @(posedge clk);
  if (irq) fail("irq high after the status bit was cleared");
  apb.write(RegIntEnable, '0);
endtask

// An enabled job ring with SIZE zero halts at once, which exercises the ring error bits
task automatic check_ring_halt();
  logic ok;
  logic [ApbDataWidth-1:0] data;
  int unsigned polls;
  longint unsigned reads_before;
  localparam logic [ApbDataWidth-1:0] JobRingErrors = 32'h0000_0006;
  localparam logic [ApbDataWidth-1:0] JobRingHalted = 32'h0000_0003;

  reads_before = axi_reads;
  apb.write(RegCtrl, CtrlEnable);
  polls = 0;
  do begin
    apb.read(RegIntStatus, data);
    polls++;
  end while ((data & JobRingErrors) != JobRingErrors && polls < 100 && !apb.last_timeout);
  if (data != JobRingErrors) fail($sformatf("INT_STATUS 0x%08h after enabling empty rings", data));
  apb.read_check(RegStatus, StatusIdle | JobRingHalted, '1, ok);
  if (!ok) fail("STATUS halt flags");
  apb.read_check(RegErrDetail, '0, '1, ok);
  if (!ok) fail("ERR_DETAIL captured without an AXI error");

  // Resuming with the cause present halts again at once
  apb.write(RegIntStatus, JobRingErrors);
  repeat (4) @(posedge clk);
  apb.read_check(RegIntStatus, JobRingErrors, '1, ok);
  if (!ok) fail("ring error not set again while its cause stays");

  apb.write(RegCtrl, '0);
  apb.write(RegIntStatus, JobRingErrors);
  repeat (4) @(posedge clk);
  apb.read_check(RegIntStatus, '0, '1, ok);
  if (!ok) fail("ring error bits not cleared");
  apb.read_check(RegStatus, StatusIdle, '1, ok);
  if (!ok) fail("STATUS after the rings resumed");
  if (axi_reads != reads_before) fail("AXI read issued for a ring of size zero");
endtask
