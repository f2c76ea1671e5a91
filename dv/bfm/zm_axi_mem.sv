// ============================================================================
// zm_axi_mem.sv : AXI4 memory subordinate with random latency
// ============================================================================

module zm_axi_mem #(
    parameter int unsigned ADDR_WIDTH      = 64,
    parameter int unsigned DATA_WIDTH      = 512,
    parameter int unsigned ID_WIDTH        = 6,
    parameter int unsigned MAX_OUTSTANDING = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic                    awvalid,
    output logic                    awready,
    input  logic [    ID_WIDTH-1:0] awid,
    input  logic [  ADDR_WIDTH-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [  DATA_WIDTH-1:0] wdata,
    input  logic [DATA_WIDTH/8-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [    ID_WIDTH-1:0] bid,
    output logic [             1:0] bresp,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  ID_WIDTH-1:0] arid,
    input  logic [ADDR_WIDTH-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  ID_WIDTH-1:0] rid,
    output logic [DATA_WIDTH-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  localparam int unsigned BusBytes = DATA_WIDTH / 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlv = 2'b10;

  typedef logic [ADDR_WIDTH-1:0] addr_t;

  typedef struct {
    logic [ID_WIDTH-1:0] id;
    addr_t               addr;
    int unsigned         beats;
    logic [2:0]          size;
    logic [1:0]          burst;
    longint unsigned     due;
  } burst_t;

  typedef struct {
    logic [ID_WIDTH-1:0] id;
    addr_t               addr;
    int unsigned         beats;
    logic [1:0]          resp;
    longint unsigned     cycle;
  } write_log_t;

  typedef struct {
    logic [ID_WIDTH-1:0] id;
    logic [1:0]          resp;
    longint unsigned     due;
  } response_t;

  // --------------------------------------------------------------------------
  // Storage and settings
  // --------------------------------------------------------------------------
  logic            [7:0] storage               [addr_t];
  logic            [7:0] fill_byte = 8'h00;

  int unsigned           read_latency_min = 1;
  int unsigned           read_latency_max = 1;
  int unsigned           write_latency_min = 1;
  int unsigned           write_latency_max = 1;
  int unsigned           stall_percent = 0;

  addr_t                 read_error_low = '1;
  addr_t                 read_error_high = '0;
  addr_t                 write_error_low = '1;
  addr_t                 write_error_high = '0;

  write_log_t            write_log             [     $];
  int unsigned           protocol_errors;
  longint unsigned       cycle;

  initial begin
    protocol_errors = 0;
    cycle = 0;
    void'($value$plusargs("axi_rd_lat_min=%d", read_latency_min));
    void'($value$plusargs("axi_rd_lat_max=%d", read_latency_max));
    void'($value$plusargs("axi_wr_lat_min=%d", write_latency_min));
    void'($value$plusargs("axi_wr_lat_max=%d", write_latency_max));
    void'($value$plusargs("axi_stall=%d", stall_percent));
  end

  // --------------------------------------------------------------------------
  // Memory access tasks
  // --------------------------------------------------------------------------
  function automatic logic [7:0] peek_byte(input addr_t addr);
    return storage.exists(addr) ? storage[addr] : fill_byte;
  endfunction

  function automatic void poke_byte(input addr_t addr, input logic [7:0] value);
    storage[addr] = value;
  endfunction

  function automatic logic [31:0] peek_word(input addr_t addr);
    logic [31:0] value;
    for (int i = 0; i < 4; i++) value[8*i+:8] = peek_byte(addr + addr_t'(i));
    return value;
  endfunction

  function automatic void poke_word(input addr_t addr, input logic [31:0] value);
    for (int i = 0; i < 4; i++) poke_byte(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  function automatic logic [DATA_WIDTH-1:0] peek_beat(input addr_t addr);
    logic [DATA_WIDTH-1:0] value;
    for (int i = 0; i < BusBytes; i++) value[8*i+:8] = peek_byte(addr + addr_t'(i));
    return value;
  endfunction

  function automatic void poke_beat(input addr_t addr, input logic [DATA_WIDTH-1:0] value);
    for (int i = 0; i < BusBytes; i++) poke_byte(addr + addr_t'(i), value[8*i+:8]);
  endfunction

  function automatic void clear();
    storage.delete();
    write_log.delete();
  endfunction

  // Hex file of bytes in $readmemh form, "@address" lines setting the address
  task automatic load_hex(input string path, input addr_t base);
    int file;
    string token;
    addr_t addr;
    logic [63:0] value;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("%m: cannot open %s", path);
      protocol_errors++;
      return;
    end
    addr = base;
    while ($fscanf(
        file, "%s", token
    ) == 1) begin
      if (token.substr(0, 1) == "//") begin
        void'($fgets(token, file));
      end else if (token[0] == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", value));
        addr = base + addr_t'(value);
      end else begin
        void'($sscanf(token, "%h", value));
        storage[addr] = value[7:0];
        addr++;
      end
    end
    $fclose(file);
  endtask

  function automatic void set_read_error(input addr_t low, input addr_t high);
    read_error_low  = low;
    read_error_high = high;
  endfunction

  function automatic void set_write_error(input addr_t low, input addr_t high);
    write_error_low  = low;
    write_error_high = high;
  endfunction

  function automatic logic in_range(input addr_t first, input addr_t last, input addr_t low,
                                    input addr_t high);
    return first <= high && last >= low;
  endfunction

  // --------------------------------------------------------------------------
  // Beat addresses
  // --------------------------------------------------------------------------
  function automatic addr_t beat_address(input burst_t burst, input int unsigned beat);
    addr_t bytes;
    addr_t aligned;
    addr_t wrap_size;
    addr_t offset;
    bytes   = addr_t'(1) << burst.size;
    aligned = burst.addr & ~(bytes - 1);
    case (burst.burst)
      2'b00:   return burst.addr;
      2'b10: begin
        wrap_size = bytes * addr_t'(burst.beats);
        offset = (aligned + addr_t'(beat) * bytes) & (wrap_size - 1);
        return (aligned & ~(wrap_size - 1)) + offset;
      end
      default: return beat == 0 ? burst.addr : aligned + addr_t'(beat) * bytes;
    endcase
  endfunction

  function automatic int unsigned latency(input int unsigned low, input int unsigned high);
    return high > low ? $urandom_range(high, low) : low;
  endfunction

  // Pick a random ready entry that is the oldest of its ID
  function automatic int pick_burst(ref burst_t queue[$]);
    int candidates[$];
    for (int i = 0; i < queue.size(); i++) begin
      logic older_same_id = 1'b0;
      for (int j = 0; j < i; j++) older_same_id |= queue[j].id == queue[i].id;
      if (!older_same_id && queue[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_response(ref response_t queue[$]);
    int candidates[$];
    for (int i = 0; i < queue.size(); i++) begin
      logic older_same_id = 1'b0;
      for (int j = 0; j < i; j++) older_same_id |= queue[j].id == queue[i].id;
      if (!older_same_id && queue[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic logic stall();
    return stall_percent != 0 && $urandom_range(99) < stall_percent;
  endfunction

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------
  burst_t      reads      [$];
  int          read_index;
  int unsigned read_beat;
  logic        read_error;
  logic        read_reordered;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= RespOkay;
      read_reordered <= 1'b0;
      reads.delete();
      read_index = -1;
      read_beat  = 0;
    end else begin
      if (arvalid && arready) begin
        reads.push_back('{id: arid, addr: araddr, beats: int'(arlen) + 1, size: arsize,
                        burst: arburst,
                        due: cycle + 64'(latency(read_latency_min, read_latency_max))});
      end

      if (rvalid && rready) begin
        read_beat++;
        if (rlast) begin
          reads.delete(read_index);
          read_index = -1;
          read_beat  = 0;
        end
      end

      if (read_index < 0) read_index = pick_burst(reads);

      read_reordered <= 1'b0;

      if (read_index >= 0 && !(rvalid && !rready) && !stall()) begin
        addr_t first;
        addr_t last;
        first = beat_address(reads[read_index], 0);
        last = beat_address(reads[read_index], reads[read_index].beats - 1);
        read_error = in_range(first, last, read_error_low, read_error_high);
        rvalid <= 1'b1;
        rid <= reads[read_index].id;
        rlast <= read_beat == reads[read_index].beats - 1;
        rresp <= read_error ? RespSlv : RespOkay;
        read_reordered <= read_beat == 0 && read_index > 0;
        rdata <= read_error ? '0 : peek_beat(
            beat_address(reads[read_index], read_beat) & ~(addr_t'(BusBytes) - 1)
        );
      end else if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
      end

      arready <= reads.size() < MAX_OUTSTANDING && !stall();
    end
  end

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  burst_t      writes         [$];
  response_t   responses      [$];
  int unsigned write_beat;
  int          response_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= RespOkay;
      writes.delete();
      responses.delete();
      write_beat     = 0;
      response_index = -1;
    end else begin
      if (awvalid && awready) begin
        writes.push_back('{id: awid, addr: awaddr, beats: int'(awlen) + 1, size: awsize,
                         burst: awburst, due: 0});
      end

      if (wvalid && wready) begin
        addr_t first;
        addr_t last;
        addr_t lane_base;
        logic  error;
        first = beat_address(writes[0], 0);
        last = beat_address(writes[0], writes[0].beats - 1);
        error = in_range(first, last, write_error_low, write_error_high);
        lane_base = beat_address(writes[0], write_beat) & ~(addr_t'(BusBytes) - 1);
        if (!error) begin
          for (int i = 0; i < BusBytes; i++) begin
            if (wstrb[i]) poke_byte(lane_base + addr_t'(i), wdata[8*i+:8]);
          end
        end
        if (wlast != (write_beat == writes[0].beats - 1)) begin
          $error("%m: WLAST on beat %0d of a %0d-beat burst", write_beat, writes[0].beats);
          protocol_errors++;
        end
        write_beat++;
        if (wlast) begin
          write_log.push_back('{id: writes[0].id, addr: writes[0].addr, beats: write_beat,
                              resp: error ? RespSlv : RespOkay, cycle: cycle});
          responses.push_back('{id: writes[0].id, resp: error ? RespSlv : RespOkay,
                              due: cycle + 64'(latency(write_latency_min, write_latency_max))});
          void'(writes.pop_front());
          write_beat = 0;
        end
      end

      if (bvalid && bready) begin
        responses.delete(response_index);
        response_index = -1;
        bvalid <= 1'b0;
      end

      if (!(bvalid && !bready)) begin
        response_index = pick_response(responses);
        if (response_index >= 0) begin
          bvalid <= 1'b1;
          bid    <= responses[response_index].id;
          bresp  <= responses[response_index].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      awready <= writes.size() < MAX_OUTSTANDING && !stall();
      wready  <= writes.size() != 0 && !stall();
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // A burst started ahead of an older one, which has another ID
  read_out_of_order :
  cover property (@(posedge clk) rst_n && read_reordered);

  read_error_response :
  cover property (@(posedge clk) rst_n && rvalid && rready && rresp != RespOkay);

  write_error_response :
  cover property (@(posedge clk) rst_n && bvalid && bready && bresp != RespOkay);

  zm_axi_checker #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .DATA_WIDTH(DATA_WIDTH),
      .ID_WIDTH  (ID_WIDTH)
  ) protocol (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (awsize),
      .awburst(awburst),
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
      .arsize (arsize),
      .arburst(arburst),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

endmodule
