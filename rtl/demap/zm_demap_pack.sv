// ============================================================================
// zm_demap_pack.sv : packs LLR bytes into block buffer words
// ============================================================================

module zm_demap_pack
  import zm_pkg::*;
  import zm_demap_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           in_valid,
    input  logic                                           in_first,
    input  logic                                           in_last,
    input  modulation_e                                    in_modulation,
    input  llr_code_t   [    DftLanes-1:0][BitsPerSym-1:0] in_code,
    output logic                                           wr_en,
    output logic        [BufAddrWidth-1:0]                 wr_addr,
    output logic        [   AxisWidth-1:0]                 wr_data,
    output logic                                           done
);

  localparam int unsigned ChunkBytes = DftLanes * BitsPerSym;
  localparam int unsigned ChunkWidth = ChunkBytes * LlrWidth;
  localparam int unsigned UnitWidth = 64;
  localparam int unsigned WideWidth = AxisWidth + ChunkWidth;

  // --------------------------------------------------------------------------
  // Chunk of one beat, bytes in sample and bit order
  // --------------------------------------------------------------------------
  logic [ChunkWidth-1:0] chunk_of    [4];
  logic [ChunkWidth-1:0] chunk;
  logic [           2:0] chunk_units;

  for (genvar mod = 0; mod < 4; mod++) begin : g_chunk
    localparam int unsigned Qm = 2 * (mod + 1);
    for (genvar index = 0; index < ChunkBytes; index++) begin : g_byte
      if (index < DftLanes * Qm) begin : g_used
        assign chunk_of[mod][index*LlrWidth+:LlrWidth] = in_code[index/Qm][index%Qm];
      end else begin : g_pad
        assign chunk_of[mod][index*LlrWidth+:LlrWidth] = '0;
      end
    end
  end

  assign chunk       = chunk_of[mod_index(in_modulation)];
  assign chunk_units = 3'(mod_index(in_modulation)) + 3'd1;

  // --------------------------------------------------------------------------
  // Staging word
  // --------------------------------------------------------------------------
  logic [   AxisWidth-1:0] stage_q;
  logic [             2:0] fill_q;
  logic [BufAddrWidth-1:0] addr_q;
  logic                    flush_q;

  logic [             2:0] base_fill;
  logic [   WideWidth-1:0] wide;
  logic [             3:0] new_fill;
  logic                    word_full;
  logic [             3:0] rest_fill;
  logic [   AxisWidth-1:0] rest;

  assign base_fill = in_first ? 3'd0 : fill_q;
  assign wide      = WideWidth'(in_first ? '0 : stage_q) |
                     (WideWidth'(chunk) << (UnitWidth * base_fill));
  assign new_fill = 4'(base_fill) + 4'(chunk_units);
  assign word_full = new_fill[3];
  assign rest_fill = word_full ? new_fill - 4'd8 : new_fill;
  assign rest = word_full ? AxisWidth'(wide >> AxisWidth) : wide[AxisWidth-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q  <= '0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= in_valid && in_last && word_full && (rest_fill != 4'd0);
      if (in_valid) begin
        fill_q <= 3'(rest_fill);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage_q <= rest;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer writes
  // --------------------------------------------------------------------------
  // Blocks follow each other in the ring without gaps, so the write address
  // simply runs on. The first beat of a block never fills a word, so a flush
  // left by the previous block never meets a write of the next one.
  logic                    beat_write;
  logic [BufAddrWidth-1:0] next_addr;

  assign beat_write = in_valid && (word_full || in_last);
  assign wr_en      = beat_write || flush_q;
  assign wr_addr    = addr_q;
  assign wr_data    = flush_q ? stage_q : (word_full ? wide[AxisWidth-1:0] : rest);
  assign next_addr  = (wr_addr == BufAddrWidth'(BufDepth - 1)) ? '0 : wr_addr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addr_q <= '0;
    end else if (wr_en) begin
      addr_q <= next_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Block complete
  // --------------------------------------------------------------------------
  assign done = flush_q || (in_valid && in_last && !(word_full && (rest_fill != 4'd0)));

endmodule
