// ============================================================================
// zm_axis_source.sv : AXI4-Stream source with random gaps
// ============================================================================

module zm_axis_source #(
    parameter int unsigned DATA_WIDTH  = 512,
    parameter int unsigned KEEP_WIDTH  = DATA_WIDTH / 8,
    parameter int unsigned USER_WIDTH  = 1,
    parameter string       GAP_PLUSARG = "axis_gap"
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  tvalid = 1'b0,
    input  logic                  tready,
    output logic [DATA_WIDTH-1:0] tdata,
    output logic [KEEP_WIDTH-1:0] tkeep,
    output logic                  tlast,
    output logic [USER_WIDTH-1:0] tuser
);

  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [KEEP_WIDTH-1:0] keep;
    logic                  last;
    logic [USER_WIDTH-1:0] user;
  } beat_t;

  int unsigned     gap_percent;
  longint unsigned beats_queued;
  longint unsigned beats_sent;
  int unsigned     file_errors;

  // Beats wait here for the driver. present_in_reset lets the head beat be
  // offered while rst_n is low, and drop_request empties the queue.
  beat_t           queue            [$];
  logic            present_in_reset;
  logic            drop_request;

  initial begin
    gap_percent      = 0;
    beats_queued     = 0;
    beats_sent       = 0;
    file_errors      = 0;
    present_in_reset = 1'b0;
    drop_request     = 1'b0;
    void'($value$plusargs({GAP_PLUSARG, "=%d"}, gap_percent));
  end

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  // All stream outputs are driven from this one process, so that a beat that
  // ends in the same step as the next one starts never loses its valid.
  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      void'(queue.pop_front());
      beats_sent++;
    end

    if (drop_request) begin
      queue.delete();
      beats_queued = beats_sent;
      drop_request = 1'b0;
      tvalid <= 1'b0;
    end else if (!(tvalid && !(rst_n && tready))) begin
      if (queue.size() != 0 && (rst_n || present_in_reset) && (gap_percent == 0 || $urandom_range(
              99
          ) >= gap_percent)) begin
        tvalid <= 1'b1;
        tdata  <= queue[0].data;
        tkeep  <= queue[0].keep;
        tlast  <= queue[0].last;
        tuser  <= queue[0].user;
      end else begin
        tvalid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic beat_taken_q;

  always @(posedge clk) beat_taken_q <= rst_n && tvalid && tready;

  beats_back_to_back :
  cover property (@(posedge clk) rst_n && beat_taken_q && tvalid && tready);

  // --------------------------------------------------------------------------
  // Beat tasks
  // --------------------------------------------------------------------------
  // Queue a beat and return at once
  function automatic longint unsigned push(input logic [DATA_WIDTH-1:0] data,
                                           input logic [KEEP_WIDTH-1:0] keep, input logic last,
                                           input logic [USER_WIDTH-1:0] user);
    queue.push_back('{data: data, keep: keep, last: last, user: user});
    return beats_queued++;
  endfunction

  // Send one beat and wait for its handshake. Beats sent one by one leave an
  // idle cycle between them, and push or send_file keep the stream full.
  task automatic send(input logic [DATA_WIDTH-1:0] data, input logic [KEEP_WIDTH-1:0] keep,
                      input logic last, input logic [USER_WIDTH-1:0] user);
    longint unsigned serial = push(data, keep, last, user);
    while (beats_sent <= serial) @(posedge clk);
  endtask

  // Wait until every queued beat has been taken
  task automatic wait_done();
    while (beats_sent < beats_queued) @(posedge clk);
  endtask

  // Offer a beat also while rst_n is low, for reset tests
  task automatic present(input logic [DATA_WIDTH-1:0] data, input logic [KEEP_WIDTH-1:0] keep,
                         input logic last, input logic [USER_WIDTH-1:0] user);
    present_in_reset = 1'b1;
    void'(push(data, keep, last, user));
    @(posedge clk);
  endtask

  // Withdraw every beat not yet taken
  task automatic idle();
    present_in_reset = 1'b0;
    drop_request     = 1'b1;
    @(posedge clk);
  endtask

  // Queue every beat of a vector file, one "last user data" line per beat in
  // hex, and wait until all are taken
  task automatic send_file(input string path, output int unsigned count);
    int file;
    int fields;
    logic last;
    logic [USER_WIDTH-1:0] user;
    logic [DATA_WIDTH-1:0] data;
    count = 0;
    file  = $fopen(path, "r");
    if (file == 0) begin
      $display("%m: cannot open %s", path);
      file_errors++;
      return;
    end
    forever begin
      fields = $fscanf(file, "%h %h %h\n", last, user, data);
      if (fields != 3) break;
      void'(push(data, '1, last, user));
      count++;
    end
    if (!$feof(file)) begin
      $display("%m: %s line %0d cannot be parsed", path, count + 1);
      file_errors++;
    end
    $fclose(file);
    wait_done();
  endtask

  zm_axis_checker #(
      .DATA_WIDTH(DATA_WIDTH),
      .KEEP_WIDTH(KEEP_WIDTH),
      .USER_WIDTH(USER_WIDTH)
  ) protocol (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tuser (tuser)
  );

endmodule
