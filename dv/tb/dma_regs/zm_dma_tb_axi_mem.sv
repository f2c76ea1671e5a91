// ============================================================================
// zm_dma_tb_axi_mem.sv : AXI4 memory model for the DMA testbench
// ============================================================================

module zm_dma_tb_axi_mem
  import zm_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [  AxiIdWidth-1:0] awid,
    input  logic [AxiAddrWidth-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [             3:0] awcache,
    input  logic [             2:0] awprot,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [AxiDataWidth-1:0] wdata,
    input  logic [AxiStrbWidth-1:0] wstrb,
    input  logic                    wlast,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [  AxiIdWidth-1:0] bid,
    output logic [             1:0] bresp,
    input  logic                    arvalid,
    output logic                    arready,
    input  logic [  AxiIdWidth-1:0] arid,
    input  logic [AxiAddrWidth-1:0] araddr,
    input  logic [             7:0] arlen,
    input  logic [             2:0] arsize,
    input  logic [             1:0] arburst,
    input  logic [             3:0] arcache,
    input  logic [             2:0] arprot,
    output logic                    rvalid,
    input  logic                    rready,
    output logic [  AxiIdWidth-1:0] rid,
    output logic [AxiDataWidth-1:0] rdata,
    output logic [             1:0] rresp,
    output logic                    rlast
);

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int unsigned                    ar_ready_pct = 80;
  int unsigned                    r_valid_pct = 90;
  int unsigned                    aw_ready_pct = 80;
  int unsigned                    w_ready_pct = 80;
  int unsigned                    b_valid_pct = 80;
  int unsigned                    rd_lat_min = 2;
  int unsigned                    rd_lat_max = 40;
  int unsigned                    wr_lat_min = 2;
  int unsigned                    wr_lat_max = 20;
  bit                             interleave = 1'b1;
  bit                             in_order = 1'b0;

  // --------------------------------------------------------------------------
  // Storage and error pages
  // --------------------------------------------------------------------------
  logic        [AxiDataWidth-1:0] mem               [longint unsigned];
  logic        [             1:0] error_page        [longint unsigned];

  int unsigned                    outstanding;
  int unsigned                    max_outstanding;
  int unsigned                    ar_count;
  int unsigned                    aw_count;
  int unsigned                    protocol_errors;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
    longint unsigned         addr;
  } wlog_t;
  wlog_t w_log[$];

  function automatic logic [AxiDataWidth-1:0] pattern(longint unsigned beat);
    logic [AxiDataWidth-1:0] value;
    for (int k = 0; k < 16; k++) begin
      value[32*k+:32] = (32'(beat) * 32'h9e37_79b1) ^ (32'(k) * 32'h0100_0193) ^ 32'(beat >> 32);
    end
    return value;
  endfunction

  function automatic logic [AxiDataWidth-1:0] read_beat(longint unsigned beat);
    if (mem.exists(beat)) return mem[beat];
    return pattern(beat);
  endfunction

  function automatic void write_beat(longint unsigned beat, logic [AxiDataWidth-1:0] data);
    mem[beat] = data;
  endfunction

  function automatic logic [1:0] page_resp(longint unsigned addr);
    longint unsigned page = addr >> 12;
    if (error_page.exists(page)) return error_page[page];
    return 2'b00;
  endfunction

  function automatic void set_error_page(longint unsigned addr, logic [1:0] resp);
    error_page[addr>>12] = resp;
  endfunction

  function automatic void clear_error_pages();
    error_page.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Read side
  // --------------------------------------------------------------------------
  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     sent;
    longint unsigned ready_at;
  } rburst_t;

  rburst_t         rq      [$];
  longint unsigned cycle;
  int              current;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (!rst_n) begin
      rq.delete();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      outstanding = 0;
      current     = -1;
    end else begin
      if (arvalid && arready) begin
        rburst_t b;
        if (arsize != 3'd6 || arburst != 2'b01 || arcache != 4'b0011 || arprot != 3'b000) begin
          protocol_errors++;
          $display("ERROR: AR attributes %0d %0d %0d %0d", arsize, arburst, arcache, arprot);
        end
        b.id       = int'(arid);
        b.addr     = araddr;
        b.len      = int'(arlen) + 1;
        b.sent     = 0;
        b.ready_at = cycle + rd_lat_min + ($urandom % (rd_lat_max - rd_lat_min + 1));
        rq.push_back(b);
        if ($test$plusargs("debug"))
          $display("%0d AR id %0d addr %0x len %0d", cycle, b.id, b.addr, b.len);
        outstanding++;
        ar_count++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      arready <= ($urandom % 100) < ar_ready_pct;

      if (rvalid && rready && rlast) begin
        outstanding--;
      end
      if (!rvalid || rready) begin
        automatic int eligible[$];
        automatic int pick;
        pick = -1;
        for (int i = 0; i < rq.size(); i++) begin
          automatic bit older_same_id = 0;
          for (int j = 0; j < i; j++) begin
            if (rq[j].id == rq[i].id) older_same_id = 1;
          end
          if (!older_same_id && rq[i].ready_at <= cycle) eligible.push_back(i);
        end
        if (!interleave && current >= 0) begin
          pick = current;
        end else if (eligible.size() != 0) begin
          pick = in_order ? eligible[0] : eligible[$urandom%eligible.size()];
        end
        if (pick >= 0 && ($urandom % 100) < r_valid_pct) begin
          automatic longint unsigned beat = (rq[pick].addr >> 6) + rq[pick].sent;
          rvalid <= 1'b1;
          if ($test$plusargs("debug"))
            $display("%0d R id %0d beat %0d", cycle, rq[pick].id, rq[pick].sent);
          rid   <= AxiIdWidth'(rq[pick].id);
          rdata <= read_beat(beat);
          rresp <= page_resp(rq[pick].addr);
          rlast <= (rq[pick].sent + 1 == rq[pick].len);
          rq[pick].sent++;
          if (rq[pick].sent == rq[pick].len) begin
            rq.delete(pick);
            current = -1;
          end else begin
            current = pick;
          end
        end else begin
          rvalid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write side
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int unsigned     id;
  } awburst_t;

  typedef struct {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic                    last;
  } wbeat_t;

  typedef struct {
    longint unsigned due;
    logic [1:0]      resp;
    int unsigned     id;
  } bresp_t;

  awburst_t awq[$];
  wbeat_t   wq [$];
  bresp_t   bq [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awq.delete();
      wq.delete();
      bq.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        awburst_t a;
        if (awsize != 3'd6 || awburst != 2'b01 || awcache != 4'b0011 || awprot != 3'b000) begin
          protocol_errors++;
          $display("ERROR: AW attributes");
        end
        a.addr = awaddr;
        a.len  = int'(awlen) + 1;
        a.id   = int'(awid);
        awq.push_back(a);
        aw_count++;
      end
      awready <= ($urandom % 100) < aw_ready_pct;

      if (wvalid && wready) begin
        wbeat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        wq.push_back(w);
      end
      wready <= ($urandom % 100) < w_ready_pct;

      // Apply whole bursts once both the address and all beats are in
      while (awq.size() != 0 && wq.size() >= awq[0].len) begin
        bresp_t r;
        for (int k = 0; k < awq[0].len; k++) begin
          automatic longint unsigned beat = (awq[0].addr >> 6) + k;
          automatic logic [AxiDataWidth-1:0] old = read_beat(beat);
          wlog_t entry;
          if (wq[0].last != (k == awq[0].len - 1)) begin
            protocol_errors++;
            $display("ERROR: WLAST at beat %0d of %0d", k, awq[0].len);
          end
          if (page_resp(awq[0].addr) == 2'b00) begin
            for (int b = 0; b < AxiStrbWidth; b++) begin
              if (wq[0].strb[b]) old[8*b+:8] = wq[0].data[8*b+:8];
            end
            write_beat(beat, old);
          end
          entry.data = wq[0].data;
          entry.strb = wq[0].strb;
          entry.last = wq[0].last;
          entry.addr = beat << 6;
          w_log.push_back(entry);
          void'(wq.pop_front());
        end
        r.due  = cycle + wr_lat_min + ($urandom % (wr_lat_max - wr_lat_min + 1));
        r.resp = page_resp(awq[0].addr);
        r.id   = awq[0].id;
        bq.push_back(r);
        void'(awq.pop_front());
      end

      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && bq.size() != 0 && bq[0].due <= cycle
          && ($urandom % 100) < b_valid_pct) begin
        bvalid <= 1'b1;
        bresp  <= bq[0].resp;
        bid    <= AxiIdWidth'(bq[0].id);
        void'(bq.pop_front());
      end
    end
  end

endmodule
