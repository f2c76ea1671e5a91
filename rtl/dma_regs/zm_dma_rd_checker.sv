// ============================================================================
// zm_dma_rd_checker.sv : read manager protocol and reorder checks
// ============================================================================

module zm_dma_rd_checker
  import zm_pkg::*;
  import zm_dma_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic     [  AxiIdWidth-1:0] m_axi_arid,
    input logic     [AxiAddrWidth-1:0] m_axi_araddr,
    input logic     [             7:0] m_axi_arlen,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic     [  AxiIdWidth-1:0] m_axi_rid,
    input logic     [AxiDataWidth-1:0] m_axi_rdata,
    input logic     [             1:0] m_axi_rresp,
    input logic                        m_axi_rlast,
    input logic     [NumRdClients-1:0] req_valid,
    input logic     [NumRdClients-1:0] req_ready,
    input rd_req_t                     req_data     [NumRdClients],
    input logic     [NumRdClients-1:0] data_valid,
    input logic     [NumRdClients-1:0] data_ready,
    input rd_data_t                    data_data    [NumRdClients],
    input logic     [NumRdClients-1:0] data_last,
    input logic     [NumRdClients-1:0] ar_grant,
    input logic     [   SlotWidth-1:0] alloc_slot,
    input logic                        block,
    input logic     [             4:0] offer_beats  [NumRdClients]
);

  // ==========================================================================
  // AR channel
  // ==========================================================================
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_arlen < 8'(MaxBurstBeats)));

  ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> (m_axi_araddr[5:0] == '0)
                      && ({1'b0, m_axi_araddr[11:0]} + {m_axi_arlen[6:0], 6'd0} < 13'h1000));

  rd_id_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid |-> (m_axi_rid < AxiIdWidth'(RobSlots)));

  reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid && !m_axi_rready);

  // ==========================================================================
  // Outstanding reads
  // ==========================================================================
  int unsigned outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + ((m_axi_arvalid && m_axi_arready) ? 1 : 0)
                     - ((m_axi_rvalid && m_axi_rready && m_axi_rlast) ? 1 : 0);
    end
  end

  outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= AxiMaxReads);

  // ==========================================================================
  // Reorder scoreboard
  // ==========================================================================
  // Each granted burst gets a serial number. R beats are kept under the
  // serial number of their ID, and every client must see the beats of its
  // bursts exactly once, in the order in which the bursts were granted.
  longint unsigned                    next_serial;
  longint unsigned                    slot_serial [    RobSlots];
  logic            [AxiDataWidth-1:0] beat_store  [longint unsigned];
  int unsigned                        serial_count[longint unsigned];
  int unsigned                        serial_len  [longint unsigned];
  logic                               serial_err  [longint unsigned];
  logic                               serial_local[longint unsigned];
  longint unsigned                    client_queue[NumRdClients]     [$];
  int unsigned                        client_beat [NumRdClients];

  // Scoreboard state is updated step by step within the cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumRdClients; c++) begin
        client_queue[c].delete();
        client_beat[c] = 0;
      end
      beat_store.delete();
      serial_count.delete();
      serial_len.delete();
      serial_err.delete();
      serial_local.delete();
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        if (ar_grant[c]) begin
          next_serial               = next_serial + 1;
          slot_serial[alloc_slot]   = next_serial;
          serial_count[next_serial] = 0;
          serial_err[next_serial]   = 1'b0;
          serial_local[next_serial] = block;
          client_queue[c].push_back(next_serial);

          // A burst granted while blocked is answered as zero beats with error
          if (block) begin
            serial_len[next_serial] = int'(offer_beats[c]);
            serial_err[next_serial] = 1'b1;
            for (int b = 0; b < int'(offer_beats[c]); b++) begin
              beat_store[next_serial*MaxBurstBeats+64'(b)] = '0;
            end
          end
        end
      end

      if (m_axi_arvalid && m_axi_arready) begin
        automatic longint unsigned n = slot_serial[m_axi_arid[SlotWidth-1:0]];
        rd_local_not_issued :
        assert (!serial_local[n])
        else $error("burst answered locally was issued on AR with ID %0d", m_axi_arid);
        serial_len[n] = int'(m_axi_arlen) + 1;
      end

      if (m_axi_rvalid && m_axi_rready) begin
        automatic longint unsigned n = slot_serial[m_axi_rid[SlotWidth-1:0]];
        rd_beat_room :
        assert (serial_count[n] < serial_len[n])
        else $error("R beat beyond the burst of ID %0d", m_axi_rid);
        beat_store[n*MaxBurstBeats+64'(serial_count[n])] = m_axi_rdata;
        serial_err[n] = serial_err[n] || m_axi_rresp[1];
        serial_count[n] = serial_count[n] + 1;
        rd_last_place :
        assert (m_axi_rlast == (serial_count[n] == serial_len[n]))
        else $error("RLAST misplaced on ID %0d", m_axi_rid);
      end

      for (int c = 0; c < NumRdClients; c++) begin
        if (data_valid[c] && data_ready[c]) begin
          rob_client_known :
          assert (client_queue[c].size() != 0)
          else $error("client %0d got a beat it never asked for", c);
          if (client_queue[c].size() != 0) begin
            automatic longint unsigned n = client_queue[c][0];
            automatic longint unsigned key = n * MaxBurstBeats + 64'(client_beat[c]);
            rob_beat_received :
            assert (beat_store.exists(key))
            else $error("client %0d beat returned before it arrived", c);
            rob_beat_data :
            assert (beat_store[key] == data_data[c].data)
            else $error("client %0d beat %0d of burst %0d has wrong data", c, client_beat[c], n);
            rob_beat_error :
            assert (data_data[c].error == serial_err[n])
            else
              $error(
                  "client %0d beat %0d of burst %0d has the wrong error bit", c, client_beat[c], n
              );
            beat_store.delete(key);
            client_beat[c] = client_beat[c] + 1;
            if (client_beat[c] == serial_len[n]) begin
              void'(client_queue[c].pop_front());
              client_beat[c] = 0;
              serial_count.delete(n);
              serial_len.delete(n);
              serial_err.delete(n);
              serial_local.delete(n);
            end
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ==========================================================================
  // Request boundaries
  // ==========================================================================
  // Every beat carries the tag of its request and the last beat of each
  // request carries data_last, in the order of the client's requests. These
  // are the properties of the reorder buffer proof.
  logic        [TagWidth-1:0] request_tag  [NumRdClients][$];
  int unsigned                request_beats[NumRdClients][$];
  int unsigned                request_place[NumRdClients];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumRdClients; c++) begin
        request_tag[c].delete();
        request_beats[c].delete();
        request_place[c] = 0;
      end
    end else begin
      for (int c = 0; c < NumRdClients; c++) begin
        if (data_valid[c] && data_ready[c]) begin
          rob_request_known :
          assert (request_tag[c].size() != 0)
          else $error("client %0d got a beat outside its requests", c);
          if (request_tag[c].size() != 0) begin
            rob_request_tag :
            assert (data_data[c].tag == request_tag[c][0])
            else $error("client %0d beat has tag %0h, expected %0h", c, data_data[c].tag,
                        request_tag[c][0]);
            request_place[c] = request_place[c] + 1;
            rob_request_last :
            assert (data_last[c] == (request_place[c] == request_beats[c][0]))
            else $error("client %0d last flag %0b on beat %0d of %0d", c, data_last[c],
                        request_place[c], request_beats[c][0]);
            if (request_place[c] == request_beats[c][0]) begin
              void'(request_tag[c].pop_front());
              void'(request_beats[c].pop_front());
              request_place[c] = 0;
            end
          end
        end
        if (req_valid[c] && req_ready[c]) begin
          request_tag[c].push_back(req_data[c].tag);
          request_beats[c].push_back((req_data[c].beats == 8'd0) ? 256 : int'(req_data[c].beats));
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  logic unused_chk;
  assign unused_chk = m_axi_rresp[0];

endmodule

bind zm_dma_rd_mgr zm_dma_rd_checker u_rd_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_data     (req_data),
    .data_valid   (data_valid),
    .data_ready   (data_ready),
    .data_data    (data_data),
    .data_last    (data_last),
    .ar_grant     (ar_grant),
    .alloc_slot   (alloc_slot),
    .block        (block),
    .offer_beats  (offer_beats)
);
