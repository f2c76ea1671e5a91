// ============================================================================
// tb_zm_bfm.sv : self-test of the bus-functional models
// ============================================================================

module tb_zm_bfm;

  localparam int unsigned HalfPeriod = 1017;
  localparam int unsigned DataWidth = 512;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned IdWidth = 6;
  localparam int unsigned UserWidth = 24;

  logic clk;
  logic rst_n;
  int unsigned failures;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = ~clk;
  end

  initial begin
    cycle    = 0;
    failures = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= 400_000) begin
      $display("TEST FAILED: watchdog expired after %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail(input string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    failures++;
  endtask

  // --------------------------------------------------------------------------
  // Stream loopback
  // --------------------------------------------------------------------------
  logic                 tvalid;
  logic                 tready;
  logic [DataWidth-1:0] tdata;
  logic [StrbWidth-1:0] tkeep;
  logic                 tlast;
  logic [UserWidth-1:0] tuser;

  zm_axis_source #(
      .DATA_WIDTH(DataWidth),
      .USER_WIDTH(UserWidth)
  ) source (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tuser (tuser)
  );

  zm_axis_sink #(
      .DATA_WIDTH(DataWidth),
      .USER_WIDTH(UserWidth)
  ) sink (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tuser (tuser)
  );

  function automatic logic [DataWidth-1:0] stream_word(input int unsigned index);
    logic [DataWidth-1:0] word;
    for (int i = 0; i < DataWidth / 32; i++) word[32*i+:32] = index * 32'h9e37_79b9 + i;
    return word;
  endfunction

  task automatic test_stream(input int unsigned beats);
    fork
      for (int unsigned i = 0; i < beats; i++) begin
        source.send(stream_word(i), StrbWidth'(i), i % 7 == 6, UserWidth'(i));
      end
      for (int unsigned i = 0; i < beats; i++) begin
        logic [DataWidth-1:0] data;
        logic [StrbWidth-1:0] keep;
        logic                 last;
        logic [UserWidth-1:0] user;
        sink.receive(data, keep, last, user);
        if (data !== stream_word(
                i
            ) || keep !== StrbWidth'(i) || last !== (i % 7 == 6) || user !== UserWidth'(i)) begin
          fail($sformatf("stream beat %0d differs", i));
        end
      end
    join
  endtask

  // Pushed beats go back to back when nothing stalls
  task automatic test_stream_rate(input int unsigned beats);
    longint unsigned start;
    int unsigned gap;
    int unsigned stall;
    gap = source.gap_percent;
    stall = sink.stall_percent;
    source.gap_percent = 0;
    sink.stall_percent = 0;
    repeat (2) @(posedge clk);
    start = cycle;
    for (int unsigned i = 0; i < beats; i++) void'(source.push(stream_word(i), '1, 1'b0, '0));
    source.wait_done();
    if (cycle - start > longint'(beats) + 3) begin
      fail($sformatf("%0d beats took %0d cycles", beats, cycle - start));
    end
    for (int unsigned i = 0; i < beats; i++) begin
      logic [DataWidth-1:0] data;
      logic [StrbWidth-1:0] keep;
      logic                 last;
      logic [UserWidth-1:0] user;
      sink.receive(data, keep, last, user);
      if (data !== stream_word(i) || keep !== '1 || last || user !== '0) begin
        fail($sformatf("rate beat %0d differs", i));
      end
    end
    source.gap_percent = gap;
    sink.stall_percent = stall;
  endtask

  // Vector file in, dump file out
  task automatic test_stream_file(input int unsigned beats);
    int file;
    int unsigned sent;
    int unsigned lines;
    string line;
    file = $fopen("bfm_stream.txt", "w");
    for (int unsigned i = 0; i < beats; i++) begin
      $fdisplay(file, "%h %h %h", i % 5 == 4, UserWidth'(i * 3), stream_word(i + 100));
    end
    $fclose(file);
    sink.dump("bfm_dump.txt");
    fork
      source.send_file("bfm_stream.txt", sent);
      for (int unsigned i = 0; i < beats; i++) begin
        logic [DataWidth-1:0] data;
        logic [StrbWidth-1:0] keep;
        logic                 last;
        logic [UserWidth-1:0] user;
        sink.receive(data, keep, last, user);
        if (data !== stream_word(
                i + 100
            ) || last !== (i % 5 == 4) || user !== UserWidth'(i * 3) || keep !== '1) begin
          fail($sformatf("file beat %0d differs", i));
        end
      end
    join
    sink.close_dump();
    if (sent != beats || source.file_errors != 0) fail("vector file not sent whole");
    file  = $fopen("bfm_dump.txt", "r");
    lines = 0;
    while ($fgets(line, file) != 0) if (line.len() > 1) lines++;
    $fclose(file);
    if (lines != beats) fail($sformatf("dump holds %0d lines", lines));
  endtask

  // --------------------------------------------------------------------------
  // AXI memory driven by a simple manager
  // --------------------------------------------------------------------------
  logic                 awvalid;
  logic                 awready;
  logic [  IdWidth-1:0] awid;
  logic [         63:0] awaddr;
  logic [          7:0] awlen;
  logic                 wvalid;
  logic                 wready;
  logic [DataWidth-1:0] wdata;
  logic [StrbWidth-1:0] wstrb;
  logic                 wlast;
  logic                 bvalid;
  logic                 bready;
  logic [  IdWidth-1:0] bid;
  logic [          1:0] bresp;
  logic                 arvalid;
  logic                 arready;
  logic [  IdWidth-1:0] arid;
  logic [         63:0] araddr;
  logic [          7:0] arlen;
  logic                 rvalid;
  logic                 rready;
  logic [  IdWidth-1:0] rid;
  logic [DataWidth-1:0] rdata;
  logic [          1:0] rresp;
  logic                 rlast;

  zm_axi_mem #(
      .ADDR_WIDTH(64),
      .DATA_WIDTH(DataWidth),
      .ID_WIDTH  (IdWidth)
  ) memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (3'd6),
      .awburst(2'b01),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd6),
      .arburst(2'b01),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  typedef struct {
    logic [IdWidth-1:0] id;
    logic [63:0]        addr;
    int unsigned        beats;
    int unsigned        serial;
  } request_t;

  request_t issued_reads[$];
  int unsigned read_serial;
  int unsigned reordered;
  int unsigned read_errors_seen;
  int unsigned write_errors_seen;
  logic [63:0] error_low;
  logic [63:0] error_high;

  initial begin
    awvalid           = 1'b0;
    wvalid            = 1'b0;
    arvalid           = 1'b0;
    bready            = 1'b0;
    rready            = 1'b0;
    awid              = '0;
    awaddr            = '0;
    awlen             = '0;
    wdata             = '0;
    wstrb             = '0;
    wlast             = 1'b0;
    arid              = '0;
    araddr            = '0;
    arlen             = '0;
    read_serial       = 0;
    reordered         = 0;
    read_errors_seen  = 0;
    write_errors_seen = 0;
  end

  function automatic logic [DataWidth-1:0] expected_beat(input logic [63:0] addr);
    return memory.peek_beat(addr);
  endfunction

  task automatic issue_read(input logic [IdWidth-1:0] id, input logic [63:0] addr,
                            input int unsigned beats);
    @(posedge clk);
    arvalid <= 1'b1;
    arid    <= id;
    araddr  <= addr;
    arlen   <= 8'(beats - 1);
    do @(posedge clk); while (!arready);
    arvalid <= 1'b0;
    issued_reads.push_back('{id: id, addr: addr, beats: beats, serial: read_serial++});
  endtask

  // Check every R burst against memory, in order within its ID
  task automatic collect_reads(input int unsigned count);
    int unsigned done = 0;
    int unsigned last_serial = 0;
    while (done < count) begin
      @(posedge clk);
      rready <= $urandom_range(3) != 0;
      if (rvalid && rready) begin
        int index = -1;
        foreach (issued_reads[i]) begin
          if (index < 0 && issued_reads[i].id == rid) index = i;
        end
        if (index < 0) begin
          fail($sformatf("R beat with ID %0d and no read outstanding", rid));
          continue;
        end
        begin
          request_t request = issued_reads[index];
          int unsigned beat = 0;
          logic [63:0] first = request.addr;
          logic [63:0] final_addr = request.addr + 64'(request.beats * 64) - 1;
          logic in_error = first <= error_high && final_addr >= error_low;
          forever begin
            if (in_error) begin
              if (rresp != 2'b10) fail("read in the error range without SLVERR");
            end else if (rresp != 2'b00 || rdata !== expected_beat(
                    request.addr + 64'(beat * 64)
                )) begin
              fail($sformatf("read data at 0x%0h beat %0d", request.addr, beat));
            end
            if (rlast != (beat == request.beats - 1)) fail("RLAST position");
            if (rlast) break;
            beat++;
            do begin
              @(posedge clk);
              rready <= $urandom_range(3) != 0;
            end while (!(rvalid && rready));
            if (rid != request.id) fail("read bursts interleaved");
          end
          if (in_error) read_errors_seen++;
          if (request.serial < last_serial) reordered++;
          last_serial = request.serial;
          issued_reads.delete(index);
          done++;
        end
      end
    end
    rready <= 1'b0;
  endtask

  // Write random data under random strobes and compare memory with the expected bytes
  task automatic write_burst(input logic [IdWidth-1:0] id, input logic [63:0] addr,
                             input int unsigned beats, output logic [1:0] resp);
    logic [DataWidth-1:0] expected[$];
    @(posedge clk);
    awvalid <= 1'b1;
    awid    <= id;
    awaddr  <= addr;
    awlen   <= 8'(beats - 1);
    do @(posedge clk); while (!awready);
    awvalid <= 1'b0;
    for (int unsigned beat = 0; beat < beats; beat++) begin
      logic [DataWidth-1:0] data;
      logic [DataWidth-1:0] merged;
      logic [StrbWidth-1:0] strb;
      for (int i = 0; i < DataWidth / 32; i++) data[32*i+:32] = $urandom();
      strb   = {$urandom(), $urandom()};
      merged = memory.peek_beat(addr + 64'(beat * 64));
      for (int i = 0; i < StrbWidth; i++) if (strb[i]) merged[8*i+:8] = data[8*i+:8];
      expected.push_back(merged);
      wvalid <= 1'b1;
      wdata  <= data;
      wstrb  <= strb;
      wlast  <= beat == beats - 1;
      do @(posedge clk); while (!wready);
    end
    wvalid <= 1'b0;
    bready <= 1'b1;
    do @(posedge clk); while (!(bvalid && bid == id));
    resp = bresp;
    bready <= 1'b0;
    if (resp == 2'b00) begin
      foreach (expected[beat]) begin
        if (memory.peek_beat(addr + 64'(beat * 64)) !== expected[beat]) begin
          fail($sformatf("write data at 0x%0h beat %0d", addr, beat));
        end
      end
    end
  endtask

  task automatic test_memory();
    logic [1:0] resp;
    logic [DataWidth-1:0] snapshot;
    int file;

    // Data by tasks and from a hex file
    for (int i = 0; i < 64; i++) memory.poke_word(64'h1000 + 64'(4 * i), $urandom());
    file = $fopen("bfm_memory.hex", "w");
    $fwrite(file, "// test bytes\n@40\n11 22 33 44\n@80 a5\n");
    $fclose(file);
    memory.load_hex("bfm_memory.hex", 64'h2000);
    if (memory.peek_word(64'h2040) != 32'h4433_2211 || memory.peek_byte(64'h2080) != 8'ha5) begin
      fail("hex file load");
    end

    // Writes with strobes
    for (int i = 0; i < 8; i++) begin
      logic [63:0] addr = 64'h4000 + 64'(i * 1024);
      write_burst(6'(i), addr, 4, resp);
      if (resp != 2'b00) fail("write response not OKAY");
    end
    if (memory.write_log.size() != 8) fail("write log size");

    // Error injection on writes
    memory.set_write_error(64'h8000, 64'h8fff);
    snapshot = memory.peek_beat(64'h8000);
    write_burst(6'd3, 64'h8000, 2, resp);
    if (resp != 2'b10) fail("write error not reported");
    else write_errors_seen++;
    if (memory.peek_beat(64'h8000) !== snapshot) fail("failed write changed memory");
    if (memory.write_log[$].resp != 2'b10) fail("write log response");

    // Many outstanding reads on few IDs, a range of them failing
    error_low  = 64'h3000;
    error_high = 64'h33ff;
    memory.set_read_error(error_low, error_high);
    memory.read_latency_min = 1;
    memory.read_latency_max = 40;
    fork
      for (int i = 0; i < 200; i++) begin
        int unsigned line = $urandom_range(255);
        int unsigned room = 64 - line % 64;
        issue_read(6'($urandom_range(3)), 64'h1000 + 64'(line * 64), $urandom_range(
                   room < 16 ? room : 16, 1));
      end
      collect_reads(200);
    join
    if (reordered == 0) fail("no read was returned out of order across IDs");
    if (read_errors_seen == 0) fail("no read hit the error range");
    $display("reads reordered %0d, read errors %0d, write errors %0d", reordered, read_errors_seen,
             write_errors_seen);
  endtask

  // --------------------------------------------------------------------------
  // APB manager against a small register block
  // --------------------------------------------------------------------------
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic               pready;
  logic        [31:0] prdata;
  logic               pslverr;
  logic        [31:0] registers   [4];
  int unsigned        wait_states;

  zm_apb_manager apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  // Random wait states, four registers at 0x0 to 0xc, errors above
  always @(posedge clk) begin
    if (!rst_n) begin
      pready      <= 1'b0;
      wait_states <= 0;
      for (int i = 0; i < 4; i++) registers[i] <= 32'h1111_1111 * (i + 1);
    end else begin
      pready <= 1'b0;
      if (psel && penable && !pready) begin
        if (wait_states == 0) begin
          pready  <= 1'b1;
          pslverr <= paddr >= 12'h010 || pprot != 3'b000;
          prdata  <= paddr >= 12'h010 ? '0 : registers[paddr[3:2]];
          if (pwrite && paddr < 12'h010) begin
            for (int b = 0; b < 4; b++) begin
              if (pstrb[b]) registers[paddr[3:2]][8*b+:8] <= pwdata[8*b+:8];
            end
          end
          wait_states <= $urandom_range(3);
        end else begin
          wait_states <= wait_states - 1;
        end
      end
    end
  end

  task automatic test_apb();
    logic ok;
    apb.read_check(12'h004, 32'h2222_2222, '1, ok);
    if (!ok) fail("APB reset value");
    apb.write(12'h008, 32'hdead_beef);
    apb.read_check(12'h008, 32'hdead_beef, '1, ok);
    if (!ok) fail("APB write and read");
    apb.write(12'h008, 32'h0000_0000, 4'b0100);
    apb.read_check(12'h008, 32'hde00_beef, '1, ok);
    if (!ok) fail("APB byte strobe");
    apb.check_slverr(1'b0, 12'h020, '0, 1'b1, ok);
    if (!ok) fail("APB PSLVERR expected");
    apb.check_slverr(1'b1, 12'h00c, 32'h5, 1'b0, ok);
    if (!ok) fail("APB PSLVERR not expected");
    apb.errors = 0;
    apb.read_check(12'h00c, 32'h6, '1, ok);
    if (ok || apb.errors != 1) fail("APB mismatch not detected");
    apb.errors = 0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    source.gap_percent = 30;
    sink.stall_percent = 40;
    test_stream_rate(500);
    test_stream(2000);
    test_stream_file(300);
    test_memory();
    test_apb();

    repeat (4) @(posedge clk);
    failures += apb.errors + memory.protocol_errors;
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", failures);
    $finish;
  end

endmodule
