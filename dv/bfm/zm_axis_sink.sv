// ============================================================================
// zm_axis_sink.sv : AXI4-Stream sink with random backpressure
// ============================================================================

module zm_axis_sink #(
    parameter int unsigned DATA_WIDTH    = 512,
    parameter int unsigned KEEP_WIDTH    = DATA_WIDTH / 8,
    parameter int unsigned USER_WIDTH    = 1,
    parameter string       STALL_PLUSARG = "axis_stall"
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tvalid,
    output logic                  tready,
    input  logic [DATA_WIDTH-1:0] tdata,
    input  logic [KEEP_WIDTH-1:0] tkeep,
    input  logic                  tlast,
    input  logic [USER_WIDTH-1:0] tuser
);

  typedef struct {
    logic [DATA_WIDTH-1:0] data;
    logic [KEEP_WIDTH-1:0] keep;
    logic                  last;
    logic [USER_WIDTH-1:0] user;
  } beat_t;

  beat_t beats[$];
  int unsigned stall_percent = 0;
  bit enabled = 1'b1;
  longint unsigned beats_received;
  int dump_file;

  initial begin
    beats_received = 0;
    dump_file      = 0;
    if (!$value$plusargs({STALL_PLUSARG, "=%d"}, stall_percent)) stall_percent = 0;
  end

  // --------------------------------------------------------------------------
  // Capture and backpressure
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      tready <= 1'b0;
    end else begin
      if (tvalid && tready) begin
        beats.push_back('{data: tdata, keep: tkeep, last: tlast, user: tuser});
        beats_received++;
        if (dump_file != 0) $fdisplay(dump_file, "%h %h %h %h", tlast, tkeep, tuser, tdata);
      end
      tready <= enabled && (stall_percent == 0 || $urandom_range(99) >= stall_percent);
    end
  end

  // --------------------------------------------------------------------------
  // Read tasks
  // --------------------------------------------------------------------------
  task automatic receive(output logic [DATA_WIDTH-1:0] data, output logic [KEEP_WIDTH-1:0] keep,
                         output logic last, output logic [USER_WIDTH-1:0] user);
    beat_t beat;
    while (beats.size() == 0) @(posedge clk);
    beat = beats.pop_front();
    data = beat.data;
    keep = beat.keep;
    last = beat.last;
    user = beat.user;
  endtask

  // Write every accepted beat to a file as "last keep user data" in hex
  function automatic void dump(input string path);
    dump_file = $fopen(path, "w");
    if (dump_file == 0) $display("%m: cannot open %s", path);
  endfunction

  function automatic void close_dump();
    if (dump_file != 0) $fclose(dump_file);
    dump_file = 0;
  endfunction

  function automatic int unsigned pending();
    return beats.size();
  endfunction

  function automatic void flush();
    beats.delete();
  endfunction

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
