// ============================================================================
// tb_zm_base.sv : package layouts and unit interface checkers
// ============================================================================

module tb_zm_base;
  import zm_pkg::*;

  localparam int unsigned NumBeats   = 2000;
  localparam int unsigned Watchdog   = 20000;
  localparam int unsigned MemDepth   = 64;

  logic clk;
  logic rst_n;
  int   errors;

  // Mutant runs end at the first failing check
  bit stop_on_fail;

  initial stop_on_fail = $test$plusargs("stop_on_fail");

  always @(errors) begin
    if (stop_on_fail && errors != 0) begin
      $display("TEST FAILED stopped at the first failing check");
      $finish;
    end
  end

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Record layouts
  // --------------------------------------------------------------------------
  task automatic check_size(string name, int actual, int expected);
    if (actual != expected) begin
      $display("layout %s is %0d bits, expected %0d", name, actual, expected);
      errors++;
    end
  endtask

  task automatic check_layouts();
    ul_desc_t  ul_desc;
    dl_desc_t  dl_desc;
    cpl_rec_t  cpl;
    check_size("ul_desc_t", $bits(ul_desc_t), DescBytes * 8);
    check_size("dl_desc_t", $bits(dl_desc_t), DescBytes * 8);
    check_size("cpl_rec_t", $bits(cpl_rec_t), CplBytes * 8);
    check_size("ul_user_t", $bits(ul_user_t), UlUserWidth);
    check_size("llr_user_t", $bits(llr_user_t), LlrUserWidth);
    check_size("dl_user_t", $bits(dl_user_t), DlUserWidth);
    check_size("dliq_user_t", $bits(dliq_user_t), DliqUserWidth);
    check_size("ufloat_t", $bits(ufloat_t), 24);

    // Field positions of the descriptor words
    ul_desc = '0;
    ul_desc.tag = 8'ha5;
    ul_desc.prb_count = 9'h1ff;
    ul_desc.granule = 4'd12;
    ul_desc.chan_exp = -8'sd3;
    ul_desc.chan_addr = 64'h0123_4567_89ab_cdc0;
    check_size("ul tag bits 15:8", 32'(ul_desc[15:8]), 32'ha5);
    check_size("ul prb_count word 1 bits 24:16", 32'(ul_desc[32+24:32+16]), 32'h1ff);
    check_size("ul granule word 2 bits 19:16", 32'(ul_desc[64+19:64+16]), 12);
    check_size("ul chan_exp word 3 bits 23:16", 32'(ul_desc[96+23:96+16]), 32'hfd);
    check_size("ul chan_addr words 6-7", 32'(ul_desc[6*32+31:6*32]), 32'h89ab_cdc0);

    dl_desc = '0;
    dl_desc.alpha_exp = 8'sd5;
    dl_desc.layer_power[15:0] = 16'h4000;
    check_size("dl alpha_exp word 3 bits 23:16", 32'(dl_desc[96+23:96+16]), 5);
    check_size("dl layer power 0 word 4", 32'(dl_desc[4*32+15:4*32]), 32'h4000);

    cpl = '0;
    cpl.status = ST_REJ_OVERLAP;
    cpl.residual_count = 16'h1234;
    cpl.delta[15:0] = 16'hbeef;
    cpl.sinr_log2[15:0] = 16'h0badd;
    check_size("cpl status word 0 bits 31:24", 32'(cpl[31:24]), 32'h16);
    check_size("cpl residual word 1 bits 31:16", 32'(cpl[32+31:32+16]), 32'h1234);
    check_size("cpl delta word 4", 32'(cpl[4*32+15:4*32]), 32'hbeef);
    check_size("cpl sinr word 28", 32'(cpl[28*32+15:28*32]), 32'hbadd);
  endtask

  // --------------------------------------------------------------------------
  // Stream through the interface with random gaps and backpressure
  // --------------------------------------------------------------------------
  zm_stream_if #(.payload_t(block_tag_t)) stream (
    .clk  (clk),
    .rst_n(rst_n)
  );

  int sent;
  int received;
  logic memory_done;

  // Source: a new beat when the slot is free, with random gaps
  always @(posedge clk) begin
    if (!rst_n) begin
      stream.valid <= 1'b0;
      stream.last  <= 1'b0;
      stream.data  <= '0;
      sent         <= 0;
    end else if (!stream.valid || stream.ready) begin
      if (sent < NumBeats && $urandom_range(3) != 0) begin
        stream.valid <= 1'b1;
        stream.last  <= (sent % 7) == 6;
        stream.data  <= block_tag_t'(sent);
        sent         <= sent + 1;
      end else begin
        stream.valid <= 1'b0;
      end
    end
  end

  // Sink: random backpressure, order and framing checked
  always @(posedge clk) begin
    if (!rst_n) begin
      stream.ready <= 1'b0;
      received     <= 0;
    end else begin
      stream.ready <= $urandom_range(2) != 0;
      if (stream.valid && stream.ready) begin
        if (stream.data != block_tag_t'(received) || stream.last != ((received % 7) == 6)) begin
          $display("stream beat %0d carried %h", received, stream.data);
          errors++;
        end
        received <= received + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM port: writes then reads of every word, random grants
  // --------------------------------------------------------------------------
  zm_mem_if #(
    .ADDR_WIDTH($clog2(MemDepth)),
    .DATA_WIDTH(32)
  ) memory (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic [31:0] contents [MemDepth];
  logic        grant_enable;
  int          issued;
  int          returned;

  assign memory.gnt = memory.req && grant_enable;

  always @(posedge clk) begin
    grant_enable  <= $urandom_range(1) == 1;
    memory.rvalid <= rst_n && memory.req && memory.gnt && !memory.write;
    if (memory.req && memory.gnt) begin
      if (memory.write) contents[memory.addr] <= memory.wdata;
      else memory.rdata <= contents[memory.addr];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      memory.req   <= 1'b0;
      memory.write <= 1'b0;
      memory.addr  <= '0;
      memory.wdata <= '0;
      issued       <= 0;
      returned     <= 0;
      memory_done  <= 1'b0;
    end else begin
      if (!memory.req || memory.gnt) begin
        if (issued < 2 * MemDepth) begin
          memory.req   <= 1'b1;
          memory.write <= issued < MemDepth;
          memory.addr  <= issued[$clog2(MemDepth)-1:0];
          memory.wdata <= 32'(issued * 3 + 1);
          issued       <= issued + 1;
        end else begin
          memory.req <= 1'b0;
        end
      end
      if (memory.rvalid) begin
        if (memory.rdata != 32'(returned * 3 + 1)) begin
          $display("memory word %0d read %h", returned, memory.rdata);
          errors++;
        end
        returned <= returned + 1;
        memory_done <= returned + 1 == MemDepth;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence and watchdog
  // --------------------------------------------------------------------------
  initial begin
    errors        = 0;
    rst_n         = 1'b0;
    check_layouts();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (received == NumBeats && memory_done);
    repeat (10) @(posedge clk);
    if (received != NumBeats) begin
      $display("stream received %0d of %0d beats", received, NumBeats);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

endmodule
