// ============================================================================
// tb_zm_cmul.sv : complex multiplier testbench with exact products
// ============================================================================

module tb_cmul_case
  import zm_pkg::*;
#(
    parameter bit CONJ_A = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int unsigned TagWidth = 16;
  localparam int Latency = 2;

  typedef struct {
    longint re;
    longint im;
    int     tag;
    longint cycle;
  } result_t;

  logic in_valid;
  logic [TagWidth-1:0] in_tag;
  cplx16_t a;
  cplx16_t b;
  logic out_valid;
  logic [TagWidth-1:0] out_tag;
  logic signed [32:0] out_re;
  logic signed [32:0] out_im;

  result_t pending[$];
  longint cycle;
  int checked;
  bit reset_seen;
  logic signed [15:0] corners[6] = '{-16'sd32768, 16'sd32767, -16'sd1, 16'sd0, 16'sd1, -16'sd32767};

  zm_cmul #(
      .CONJ_A   (CONJ_A),
      .TAG_WIDTH(TagWidth)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_tag   (in_tag),
      .a        (a),
      .b        (b),
      .out_valid(out_valid),
      .out_tag  (out_tag),
      .out_re   (out_re),
      .out_im   (out_im)
  );

  task automatic report(string text);
    errors++;
    if (errors < 10) begin
      $display("ERROR cmul conj %0d at %0t: %s", CONJ_A, $time, text);
    end
  endtask

  // --------------------------------------------------------------------------
  // Expected products in 64-bit integers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    result_t entry;
    longint  ar;
    longint  ai;
    longint  br;
    longint  bi;
    if (!rst_n) begin
      cycle = 0;
      pending.delete();

      // State is random until the first reset edge
      if (reset_seen && out_valid) report("out_valid during reset");
      reset_seen = 1'b1;
    end else begin
      cycle++;
      if (out_valid) begin
        if (pending.size() == 0) begin
          report("unexpected output");
        end else begin
          entry = pending.pop_front();
          if (cycle - entry.cycle != Latency) begin
            report($sformatf("latency %0d", cycle - entry.cycle));
          end
          if (out_tag != TagWidth'(entry.tag) || longint'(out_re) != entry.re ||
              longint'(out_im) != entry.im) begin
            report($sformatf(
                   "tag %h re %0d im %0d expected tag %h re %0d im %0d",
                   out_tag,
                   out_re,
                   out_im,
                   entry.tag,
                   entry.re,
                   entry.im
                   ));
          end
          checked++;
        end
      end
      if (in_valid) begin
        ar = longint'(a.re);
        ai = CONJ_A ? -longint'(a.im) : longint'(a.im);
        br = longint'(b.re);
        bi = longint'(b.im);
        entry.re    = ar * br - ai * bi;
        entry.im    = ar * bi + ai * br;
        entry.tag   = int'(in_tag);
        entry.cycle = cycle;
        pending.push_back(entry);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  task automatic drive(cplx16_t left, cplx16_t right, bit gap);
    @(negedge clk);
    in_valid = 1'b1;
    in_tag   = TagWidth'($urandom());
    a        = left;
    b        = right;
    if (gap) begin
      @(negedge clk);
      in_valid = 1'b0;
      a        = cplx16_t'($urandom());
      b        = cplx16_t'($urandom());
    end
  endtask

  initial begin
    cplx16_t left;
    cplx16_t right;
    done     = 1'b0;
    errors   = 0;
    checked  = 0;
    in_valid = 1'b0;
    in_tag   = '0;
    a        = '0;
    b        = '0;
    wait (rst_n);

    // Every combination of corner values
    foreach (corners[i])
    foreach (corners[j])
    foreach (corners[k])
    foreach (corners[l]) begin
      left.re  = corners[i];
      left.im  = corners[j];
      right.re = corners[k];
      right.im = corners[l];
      drive(left, right, 1'b0);
    end

    // Random operands with bubbles
    repeat (20000) begin
      left  = cplx16_t'($urandom());
      right = cplx16_t'($urandom());
      if ($urandom_range(9) == 0) left.re = -16'sd32768;
      if ($urandom_range(9) == 0) right.im = -16'sd32768;
      drive(left, right, $urandom_range(3) == 0);
    end

    @(negedge clk);
    in_valid = 1'b0;
    repeat (Latency + 2) @(negedge clk);
    if (pending.size() != 0) report($sformatf("%0d results missing", pending.size()));
    done = 1'b1;
    $display("cmul conj %0d: %0d products checked, %0d errors", CONJ_A, checked, errors);
  end

endmodule

module tb_zm_cmul;

  localparam int Watchdog = 100000;

  logic       clk;
  logic       rst_n;
  logic [1:0] done;
  int         errors[2];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  tb_cmul_case #(
      .CONJ_A(1'b0)
  ) u_plain (
      .clk,
      .rst_n,
      .done  (done[0]),
      .errors(errors[0])
  );
  tb_cmul_case #(
      .CONJ_A(1'b1)
  ) u_conj (
      .clk,
      .rst_n,
      .done  (done[1]),
      .errors(errors[1])
  );

  initial begin
    wait (&done);
    if (errors[0] + errors[1] == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors[0] + errors[1]);
    end
    $finish;
  end

endmodule
