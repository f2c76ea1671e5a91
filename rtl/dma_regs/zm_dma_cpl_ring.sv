// ============================================================================
// zm_dma_cpl_ring.sv : completion record writer
// ============================================================================

module zm_dma_cpl_ring
  import zm_pkg::*;
  import zm_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  ring_view_t ring,
    output logic       head_inc,
    output logic       halt_set,
    output logic       written,
    output logic       idle,

    // Completion records
    input  logic     cpl_valid,
    output logic     cpl_ready,
    input  cpl_rec_t cpl_data,
    output logic     room,

    // Write source
    output logic     req_valid,
    input  logic     req_ready,
    output wr_req_t  req_data,
    output logic     data_valid,
    input  logic     data_ready,
    output wr_data_t data_data,
    input  logic     rsp_valid,
    input  logic     rsp_error
);

  localparam int unsigned RecBits = CplBytes * 8;

  typedef enum logic [2:0] {
    CPL_IDLE  = 3'd0,
    CPL_INDEX = 3'd1,
    CPL_LOW   = 3'd2,
    CPL_HIGH  = 3'd3,
    CPL_REQ   = 3'd4,
    CPL_DATA  = 3'd5,
    CPL_RESP  = 3'd6,
    CPL_HALT  = 3'd7
  } cpl_state_e;

  cpl_state_e                     state_q;
  logic       [      RecBits-1:0] record_q;
  logic       [             17:0] offset_q;
  logic       [             32:0] addr_low_q;
  logic       [BeatAddrWidth-1:0] addr_q;
  logic       [              1:0] beat_q;
  logic       [             15:0] used;
  logic                           space;
  logic       [             15:0] index;

  // --------------------------------------------------------------------------
  // Ring space
  // --------------------------------------------------------------------------
  // With SIZE 65536 the 16-bit indices cannot tell a full ring from an empty
  // one, so at most 65535 unread records are kept.
  assign used = ring.head - ring.tail;
  assign space = ({1'b0, used} <= {1'b0, ring.mask}) && (used != 16'hffff);
  assign index = ring.head & ring.mask;

  assign cpl_ready = rst_n && (state_q == CPL_IDLE) && !ring.halted && ring.size_ok && space;

  // A record offered with an invalid SIZE is not taken but halts the ring,
  // so room includes that case
  assign room = rst_n && (state_q == CPL_IDLE) && !ring.halted && (!ring.size_ok || space);

  // --------------------------------------------------------------------------
  // Record sequence
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= CPL_IDLE;
      beat_q  <= '0;
    end else begin
      case (state_q)
        CPL_IDLE: begin
          if (cpl_valid && cpl_ready) begin
            state_q <= CPL_INDEX;
          end
        end
        CPL_INDEX: state_q <= CPL_LOW;
        CPL_LOW:   state_q <= CPL_HIGH;
        CPL_HIGH:  state_q <= CPL_REQ;
        CPL_REQ: begin
          if (req_ready) begin
            state_q <= CPL_DATA;
            beat_q  <= '0;
          end
        end
        CPL_DATA: begin
          if (data_ready) begin
            beat_q <= beat_q + 1'b1;
            if (beat_q == 2'(CplBeats - 1)) begin
              state_q <= CPL_RESP;
            end
          end
        end
        CPL_RESP: begin
          if (rsp_valid) begin
            state_q <= rsp_error ? CPL_HALT : CPL_IDLE;
          end
        end
        default: begin
          // The record is kept and written again at the same HEAD on resume
          if (!ring.halted) begin
            state_q <= ring.size_ok ? CPL_INDEX : CPL_HALT;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_valid && cpl_ready) begin
      record_q <= cpl_data;
    end
    case (state_q)
      CPL_INDEX: offset_q <= {1'b0, index, 1'b0} + 18'(index);
      CPL_LOW: addr_low_q <= {1'b0, ring.base[31:0]} + 33'(offset_q);
      CPL_HIGH:
      addr_q <= {
        ring.base[BeatAddrWidth-1:32] + (BeatAddrWidth - 32)'(addr_low_q[32]), addr_low_q[31:0]
      };
      default: ;
    endcase
  end

  assign req_valid = (state_q == CPL_REQ);
  assign req_data.addr = {addr_q, 6'd0};
  assign req_data.beats = 8'(CplBeats);

  assign data_valid = (state_q == CPL_DATA);
  assign data_data.data = record_q[beat_q*BeatBits+:BeatBits];
  assign data_data.strb = '1;

  assign written = (state_q == CPL_RESP) && rsp_valid && !rsp_error;
  assign head_inc = written;
  assign halt_set = ((state_q == CPL_RESP) && rsp_valid && rsp_error)
                    || ((state_q == CPL_IDLE) && cpl_valid && !ring.halted && !ring.size_ok)
                    || ((state_q == CPL_HALT) && !ring.halted && !ring.size_ok);
  assign idle = (state_q == CPL_IDLE);

endmodule
