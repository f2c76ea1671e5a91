// ============================================================================
// zm_dma_tb_agents.svh : APB driver and stream agents
// ============================================================================

// ==========================================================================
// APB driver
// ==========================================================================
// One transfer at a time when several test threads use the bus
bit apb_busy = 1'b0;

task automatic apb_access(input logic write, input logic [ApbAddrWidth-1:0] addr,
                          input logic [31:0] data, input logic [3:0] strb,
                          output logic [31:0] result);
  while (apb_busy) @(posedge clk);
  apb_busy = 1'b1;
  @(posedge clk);
  psel    <= 1'b1;
  penable <= 1'b0;
  pwrite  <= write;
  paddr   <= addr;
  pwdata  <= data;
  pstrb   <= strb;
  @(posedge clk);
  penable <= 1'b1;
  do begin
    @(posedge clk);
  end while (!pready);
  result = prdata;
  if (pslverr) fail($sformatf("PSLVERR at 0x%03x", addr));
  psel    <= 1'b0;
  penable <= 1'b0;
  apb_busy = 1'b0;
endtask

task automatic apb_write(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] data,
                         input logic [3:0] strb = 4'hf);
  logic [31:0] unused;
  apb_access(1'b1, addr, data, strb, unused);
endtask

task automatic apb_read(input logic [ApbAddrWidth-1:0] addr, output logic [31:0] data);
  apb_access(1'b0, addr, '0, 4'h0, data);
endtask

task automatic check_reg(input logic [ApbAddrWidth-1:0] addr, input logic [31:0] expected,
                         input string name);
  logic [31:0] value;
  apb_read(addr, value);
  if (value !== expected) begin
    fail($sformatf("%s (0x%03x) read 0x%08x, expected 0x%08x", name, addr, value, expected));
  end
endtask

// ==========================================================================
// Reset and events
// ==========================================================================
logic [6:0] ev_bits;

assign ev_slot_drop   = ev_bits[0];
assign ev_input_err   = ev_bits[1];
assign ev_dl_err      = ev_bits[2];
assign ev_ul_job_done = ev_bits[3];
assign ev_dl_job_done = ev_bits[4];
assign ev_in_stall    = ev_bits[5];

task automatic pulse_events(input logic [6:0] mask, input int unsigned count);
  repeat (count) begin
    @(posedge clk);
    ev_bits <= mask;
    @(posedge clk);
    ev_bits <= '0;
  end
endtask

task automatic apply_reset(input int unsigned length);
  @(posedge clk);
  rst_n <= 1'b0;
  repeat (length) @(posedge clk);
  rst_n <= 1'b1;
endtask

// Nothing may be accepted or offered while reset is asserted
int unsigned reset_cycles;
logic        was_reset_q = 1'b0;

always @(posedge clk) begin
  was_reset_q <= !rst_n;
  if (!rst_n) reset_cycles++;
  if (!rst_n && was_reset_q) begin
    if (pready || arvalid || awvalid || wvalid || rready || bready || irq
          || ul_desc.valid || dl_desc.valid || cpl.ready || chan_req.ready || chan_data.valid
          || spill_wr_req.ready || spill_wr_data.ready || spill_wr_rsp.valid) begin
      fail("port active during reset");
    end
  end
end

// ==========================================================================
// Scheduler side monitors
// ==========================================================================
int unsigned abort_all_count;
int unsigned abort_tag_count;
logic [7:0] abort_tag_seen;

always @(posedge clk) begin
  if (rst_n) begin
    if (abort_all) abort_all_count++;
    if (abort_tag_valid) begin
      abort_tag_count++;
      abort_tag_seen = abort_tag;
    end
  end
end

// ==========================================================================
// Descriptor sinks
// ==========================================================================
int unsigned desc_ready_pct = 70;
desc_item_t ul_got[$];
desc_item_t dl_got[$];

always @(posedge clk) begin
  if (!rst_n) begin
    ul_desc.ready <= 1'b0;
    dl_desc.ready <= 1'b0;
    ul_got.delete();
    dl_got.delete();
  end else begin
    if (ul_desc.valid && ul_desc.ready) ul_got.push_back(ul_desc.data);
    if (debug && dl_desc.valid && dl_desc.ready) $display("%0d DL desc out", cycles);
    if (dl_desc.valid && dl_desc.ready) dl_got.push_back(dl_desc.data);
    ul_desc.ready <= ($urandom % 100) < desc_ready_pct;
    dl_desc.ready <= ($urandom % 100) < desc_ready_pct;
  end
end

// ==========================================================================
// Completion source
// ==========================================================================
cpl_rec_t    cpl_q [$];
int unsigned cpl_stall_cycles;

always @(posedge clk) begin
  if (!rst_n) begin
    cpl.valid <= 1'b0;
    cpl_q.delete();
  end else begin
    if (cpl.ready && !cpl_room) fail("completion record taken without room");
    if (cpl.valid && !cpl.ready) cpl_stall_cycles++;
    if (cpl.valid && cpl.ready) void'(cpl_q.pop_front());
    if (cpl_q.size() != 0) begin
      cpl.valid <= 1'b1;
      cpl.data  <= cpl_q[0];
    end else begin
      cpl.valid <= 1'b0;
    end
  end
end

assign cpl.last = 1'b1;

// ==========================================================================
// Spill write source
// ==========================================================================
wr_req_t  sw_req_q     [$];
wr_data_t sw_data_q    [$];
logic     sw_rsp_got   [$];
bit       sw_data_hold;

always @(posedge clk) begin
  if (!rst_n) begin
    spill_wr_req.valid  <= 1'b0;
    spill_wr_data.valid <= 1'b0;
    spill_wr_rsp.ready  <= 1'b0;
    sw_req_q.delete();
    sw_data_q.delete();
    sw_rsp_got.delete();
  end else begin
    if (spill_wr_req.valid && spill_wr_req.ready) void'(sw_req_q.pop_front());
    if (spill_wr_data.valid && spill_wr_data.ready) void'(sw_data_q.pop_front());
    if (spill_wr_rsp.valid && spill_wr_rsp.ready) sw_rsp_got.push_back(spill_wr_rsp.data);
    spill_wr_req.valid <= (sw_req_q.size() != 0);
    if (sw_req_q.size() != 0) spill_wr_req.data <= sw_req_q[0];
    spill_wr_data.valid <= (sw_data_q.size() != 0) && !sw_data_hold;
    if (sw_data_q.size() != 0) spill_wr_data.data <= sw_data_q[0];
    spill_wr_rsp.ready <= 1'b1;
  end
end

assign spill_wr_req.last  = 1'b1;
assign spill_wr_data.last = 1'b0;

// ==========================================================================
// Read clients
// ==========================================================================
typedef struct {
  logic [AxiDataWidth-1:0] data;
  logic                    error;
  logic [7:0]              tag;
  logic                    last;
  longint unsigned         beat;
} exp_beat_t;

logic        [NumClients-1:0] creq_valid;
logic        [NumClients-1:0] creq_ready;
rd_req_t                      creq_data             [NumClients];
logic        [NumClients-1:0] cdata_valid;
logic        [NumClients-1:0] cdata_ready;
rd_data_t                     cdata_data            [NumClients];
logic        [NumClients-1:0] cdata_last;

rd_req_t                      client_req_q          [NumClients] [$];
exp_beat_t                    client_exp_q          [NumClients] [$];
int unsigned                  client_ready_pct = 70;
logic        [NumClients-1:0] client_hold = '0;
int unsigned                  client_beats_done;
bit                           debug = 0;

// Beats never issued on AR may be answered locally as zero with error set
bit                           local_answers = 1'b0;
bit                           ar_beats              [longint unsigned];
int unsigned                  local_beats_seen;

always @(posedge clk) begin
  if (rst_n && arvalid && arready) begin
    for (int unsigned i = 0; i <= int'(arlen); i++) ar_beats[(longint'(araddr) >> 6) + i] = 1'b1;
  end
end

assign chan_req.valid      = creq_valid[0];
assign chan_req.data       = creq_data[0];
assign chan_req.last       = 1'b1;
assign creq_ready[0]       = chan_req.ready;
assign cdata_valid[0]      = chan_data.valid;
assign cdata_data[0]       = chan_data.data;
assign cdata_last[0]       = chan_data.last;
assign chan_data.ready     = cdata_ready[0];

assign noise_req.valid     = creq_valid[1];
assign noise_req.data      = creq_data[1];
assign noise_req.last      = 1'b1;
assign creq_ready[1]       = noise_req.ready;
assign cdata_valid[1]      = noise_data.valid;
assign cdata_data[1]       = noise_data.data;
assign cdata_last[1]       = noise_data.last;
assign noise_data.ready    = cdata_ready[1];

assign spill_rd_req.valid  = creq_valid[2];
assign spill_rd_req.data   = creq_data[2];
assign spill_rd_req.last   = 1'b1;
assign creq_ready[2]       = spill_rd_req.ready;
assign cdata_valid[2]      = spill_rd_data.valid;
assign cdata_data[2]       = spill_rd_data.data;
assign cdata_last[2]       = spill_rd_data.last;
assign spill_rd_data.ready = cdata_ready[2];

assign dl_chan_req.valid   = creq_valid[3];
assign dl_chan_req.data    = creq_data[3];
assign dl_chan_req.last    = 1'b1;
assign creq_ready[3]       = dl_chan_req.ready;
assign cdata_valid[3]      = dl_chan_data.valid;
assign cdata_data[3]       = dl_chan_data.data;
assign cdata_last[3]       = dl_chan_data.last;
assign dl_chan_data.ready  = cdata_ready[3];

for (genvar k = 0; k < NumClients; k++) begin : g_client
  always @(posedge clk) begin
    if (!rst_n) begin
      creq_valid[k]  <= 1'b0;
      cdata_ready[k] <= 1'b0;
      client_req_q[k].delete();
      client_exp_q[k].delete();
    end else begin
      // Expected beats follow from the request and the memory model
      if (creq_valid[k] && creq_ready[k]) begin
        automatic int unsigned beats = (creq_data[k].beats == 0) ? 256 : int'(creq_data[k].beats);
        for (int unsigned i = 0; i < beats; i++) begin
          exp_beat_t e;
          automatic longint unsigned beat = (longint'(creq_data[k].addr) >> 6) + i;
          e.data  = u_mem.read_beat(beat);
          e.error = (u_mem.page_resp(beat << 6) != 2'b00);
          e.tag   = creq_data[k].tag;
          e.last  = (i == beats - 1);
          e.beat  = beat;
          client_exp_q[k].push_back(e);
        end
        void'(client_req_q[k].pop_front());
        if (debug)
          $display(
              "%0d client %0d req addr %0x beats %0d tag %0d",
              cycles,
              k,
              creq_data[k].addr,
              creq_data[k].beats,
              creq_data[k].tag
          );
      end
      if (client_req_q[k].size() != 0) begin
        creq_valid[k] <= 1'b1;
        creq_data[k]  <= client_req_q[k][0];
      end else begin
        creq_valid[k] <= 1'b0;
      end

      if (cdata_valid[k] && cdata_ready[k]) begin
        if (debug)
          $display(
              "%0d client %0d beat tag %0d err %0d last %0d",
              cycles,
              k,
              cdata_data[k].tag,
              cdata_data[k].error,
              cdata_last[k]
          );
        if (client_exp_q[k].size() == 0) begin
          fail($sformatf("client %0d: unexpected beat", k));
        end else begin
          automatic exp_beat_t e = client_exp_q[k].pop_front();
          if (local_answers && !ar_beats.exists(e.beat)) begin
            e.data  = '0;
            e.error = 1'b1;
            local_beats_seen++;
          end
          if (cdata_data[k].data !== e.data || cdata_data[k].error !== e.error
                || cdata_data[k].tag !== e.tag || cdata_last[k] !== e.last) begin
            fail($sformatf(
                 "client %0d: beat mismatch (error %0b/%0b tag %0d/%0d last %0b/%0b)",
                 k,
                 cdata_data[k].error,
                 e.error,
                 cdata_data[k].tag,
                 e.tag,
                 cdata_last[k],
                 e.last
                 ));
          end
          client_beats_done++;
        end
      end
      cdata_ready[k] <= !client_hold[k] && (($urandom % 100) < client_ready_pct);
    end
  end
end

function automatic bit clients_drained();
  for (int k = 0; k < NumClients; k++) begin
    if (client_req_q[k].size() != 0 || client_exp_q[k].size() != 0) return 0;
  end
  return 1;
endfunction
