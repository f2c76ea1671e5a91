// ============================================================================
// zm_dma_ring_fetch.sv : job ring descriptor fetch and validation
// ============================================================================

module zm_dma_ring_fetch
  import zm_pkg::*;
  import zm_dma_pkg::*;
#(
    parameter bit          DOWNLINK  = 1'b0,
    parameter int unsigned NUM_LAYER = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic       enable,
    input  logic       flush,
    input  ring_view_t ring,
    output logic       head_inc,
    output logic       halt_set,

    // Read client
    output logic     req_valid,
    input  logic     req_ready,
    output rd_req_t  req_data,
    input  logic     data_valid,
    output logic     data_ready,
    input  rd_data_t data_data,

    // Descriptor stream
    output logic       desc_valid,
    input  logic       desc_ready,
    output desc_item_t desc_data
);

  typedef enum logic [2:0] {
    FETCH_IDLE  = 3'd0,
    FETCH_LOW   = 3'd1,
    FETCH_HIGH  = 3'd2,
    FETCH_COUNT = 3'd3,
    FETCH_REQ   = 3'd4,
    FETCH_RECV  = 3'd5
  } fetch_state_e;

  fetch_state_e                     state_q;
  logic         [             15:0] index_q;
  logic         [             15:0] avail_q;
  logic         [             16:0] to_wrap_q;
  logic         [             32:0] addr_low_q;
  logic         [BeatAddrWidth-1:0] addr_q;
  logic         [              4:0] count_q;
  logic         [              4:0] left_q;
  logic                             drop_q;
  logic                             out_valid_q;
  desc_item_t                       out_q;
  status_e                          check_status;
  logic                             beat_take;
  logic                             beat_drop;
  logic                             out_load;
  logic         [              6:0] to_page;
  logic         [             16:0] limit_a;
  logic         [             16:0] limit_b;

  // ==========================================================================
  // Fetch sequence
  // ==========================================================================
  // Each request covers the descriptors from HEAD up to the tail, the ring
  // end, 16 beats or the 4 KB page, whichever comes first, so it is exactly
  // one burst.
  assign to_page = 7'd64 - 7'(addr_q[5:0]);
  assign limit_a = (17'(avail_q) < to_wrap_q) ? 17'(avail_q) : to_wrap_q;
  assign limit_b = (17'(to_page) < 17'(MaxBurstBeats)) ? 17'(to_page) : 17'(MaxBurstBeats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= FETCH_IDLE;
      left_q  <= '0;
      drop_q  <= 1'b0;
    end else begin
      case (state_q)
        FETCH_IDLE: begin
          drop_q <= 1'b0;
          if (enable && !flush && !ring.halted && ring.size_ok && (ring.head != ring.tail)) begin
            state_q <= FETCH_LOW;
          end
        end
        FETCH_LOW:   state_q <= FETCH_HIGH;
        FETCH_HIGH:  state_q <= FETCH_COUNT;
        FETCH_COUNT: state_q <= FETCH_REQ;
        FETCH_REQ: begin
          if (req_ready) begin
            state_q <= FETCH_RECV;
            left_q  <= count_q;
          end
        end
        default: begin
          if (beat_take) begin
            left_q <= left_q - 1'b1;
            if (beat_drop) begin
              drop_q <= 1'b1;
            end
          end
          if ((left_q == '0) && !out_valid_q) begin
            state_q <= FETCH_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      FETCH_IDLE: begin
        index_q <= ring.head & ring.mask;
        avail_q <= ring.tail - ring.head;
      end
      FETCH_LOW: begin
        addr_low_q <= {1'b0, ring.base[31:0]} + 33'(index_q);
        to_wrap_q  <= {1'b0, ring.mask} + 17'd1 - 17'(index_q);
      end
      FETCH_HIGH: begin
        addr_q <= {
          ring.base[BeatAddrWidth-1:32] + (BeatAddrWidth - 32)'(addr_low_q[32]), addr_low_q[31:0]
        };
      end
      FETCH_COUNT: begin
        count_q <= 5'((limit_a < limit_b) ? limit_a : limit_b);
      end
      default: ;
    endcase
  end

  assign req_valid = (state_q == FETCH_REQ);
  assign req_data.addr = {addr_q, 6'd0};
  assign req_data.beats = 8'(count_q);
  assign req_data.tag = '0;

  // Ring errors mark the SIZE register or the memory, so the ring halts
  assign halt_set = ((state_q == FETCH_IDLE) && enable && !ring.halted && !ring.size_ok)
                    || (beat_take && data_data.error && !drop_q && !flush);

  // ==========================================================================
  // Descriptor beats
  // ==========================================================================
  // Beats are dropped after an error in the same request and during a flush.
  // HEAD is not advanced for them, so they are fetched again later.
  zm_dma_desc_check #(
      .DOWNLINK (DOWNLINK),
      .NUM_LAYER(NUM_LAYER)
  ) u_check (
      .desc  (data_data.data),
      .status(check_status)
  );

  assign beat_drop = drop_q || flush || data_data.error;
  assign data_ready = rst_n && (state_q == FETCH_RECV) && (left_q != '0)
                      && (beat_drop || !out_valid_q || desc_ready);
  assign beat_take = data_valid && data_ready;
  assign out_load = beat_take && !beat_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= 1'b1;
    end else if (desc_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q.desc   <= data_data.data;
      out_q.status <= check_status;
    end
  end

  assign desc_valid = out_valid_q;
  assign desc_data  = out_q;
  assign head_inc   = out_valid_q && desc_ready;

  logic unused_fetch;
  assign unused_fetch = ^{data_data.tag, limit_a[16:5], limit_b[16:5]};

endmodule
