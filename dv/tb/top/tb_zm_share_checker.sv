// ============================================================================
// tb_zm_share_checker.sv : downlink share of zm_inv and zm_gram
// ============================================================================

package tb_zm_share_pkg;

  // Counts read by the top-level tests
  longint unsigned inv_downlink_grants          = 0;
  longint unsigned inv_downlink_grants_in_burst = 0;
  longint unsigned inv_share_grants             = 0;
  longint unsigned inv_other_grants_waiting     = 0;
  int unsigned     inv_longest_wait_run         = 0;
  longint unsigned inv_violations               = 0;
  longint unsigned inv_feedback_wait_cycles     = 0;
  longint unsigned inv_downlink_result_held     = 0;
  longint unsigned gram_downlink_granules       = 0;
  longint unsigned gram_checked_gaps            = 0;
  longint unsigned gram_full_share_gaps         = 0;
  int unsigned     gram_longest_run             = 0;
  longint unsigned gram_violations              = 0;

endpackage

// ----------------------------------------------------------------------------
// zm_inv requests
// ----------------------------------------------------------------------------
// A request is granted when its beat 0 is accepted. The downlink waits while
// its request is valid and feedback_burst is low, and then at most N' - 1
// grants in a row go to the other clients. Outside that rule the feedback
// context goes ahead of the first-pass context, and both ahead of the downlink.
module tb_zm_inv_share_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] dl_share,
    input logic       feedback_burst,
    input logic       feedback_valid,
    input logic       feedback_ready,
    input logic       feedback_last,
    input logic       firstpass_valid,
    input logic       firstpass_ready,
    input logic       firstpass_last,
    input logic       downlink_valid,
    input logic       downlink_ready,
    input logic       downlink_last,
    input logic [2:0] offer,
    input logic       result_valid,
    input logic       result_ready,
    input logic       result_downlink
);
  import tb_zm_share_pkg::*;

  logic        feedback_inside;
  logic        firstpass_inside;
  logic        downlink_inside;
  logic        feedback_grant;
  logic        firstpass_grant;
  logic        downlink_grant;
  logic        downlink_waits;
  int unsigned passed;
  int unsigned share;

  assign feedback_grant  = feedback_valid && feedback_ready && !feedback_inside;
  assign firstpass_grant = firstpass_valid && firstpass_ready && !firstpass_inside;
  assign downlink_grant  = downlink_valid && downlink_ready && !downlink_inside;
  assign downlink_waits  = downlink_valid && !downlink_inside && !feedback_burst;
  assign share           = dl_share == 4'd0 ? 1 : int'(dl_share);

  always @(posedge clk) begin
    if (!rst_n) begin
      feedback_inside  <= 1'b0;
      firstpass_inside <= 1'b0;
      downlink_inside  <= 1'b0;
      passed           <= 0;
    end else begin
      if (feedback_valid && feedback_ready) feedback_inside <= !feedback_last;
      if (firstpass_valid && firstpass_ready) firstpass_inside <= !firstpass_last;
      if (downlink_valid && downlink_ready) downlink_inside <= !downlink_last;

      // Order of the grants
      // Only requests that can start are offered, and the order holds among them
      if (firstpass_grant && offer[0] && !feedback_inside) begin
        inv_violations++;
        $error("%m: first-pass request granted while a feedback request waits");
      end
      if (downlink_grant && ((offer[0] && !feedback_inside)
                             || (offer[1] && !firstpass_inside))) begin
        if (feedback_burst) begin
          inv_violations++;
          $error("%m: downlink request granted ahead of the uplink during a feedback re-inversion");
        end else if (passed < share - 1) begin
          inv_violations++;
          $error("%m: downlink request granted ahead of the uplink after %0d of %0d grants",
                 passed, share - 1);
        end else begin
          inv_share_grants++;
        end
      end
      if ((feedback_grant || firstpass_grant) && downlink_waits && offer[2]
          && passed >= share - 1) begin
        inv_violations++;
        $error("%m: downlink passed over after %0d grants to the uplink with share %0d", passed,
               share);
      end

      // Cycles a feedback request waits, and a downlink result is held, in a re-inversion
      if (feedback_burst && feedback_valid && !feedback_inside && !feedback_ready)
        inv_feedback_wait_cycles++;
      if (feedback_burst && result_valid && result_downlink && !result_ready)
        inv_downlink_result_held++;

      // Grants passed to the uplink while the downlink waits
      if (downlink_grant) begin
        inv_downlink_grants++;
        if (feedback_burst) inv_downlink_grants_in_burst++;
      end
      if (!downlink_waits || downlink_grant) begin
        passed <= 0;
      end else if (feedback_grant || firstpass_grant) begin
        passed <= passed + 1;
        inv_other_grants_waiting++;
        if (passed + 1 > inv_longest_wait_run) inv_longest_wait_run = passed + 1;
      end
    end
  end

  final
    $display("share: zm_inv %0d downlink grants, %0d by the share, %0d during a feedback re-inversion, %0d uplink grants while the downlink waited, longest run %0d",
             inv_downlink_grants, inv_share_grants, inv_downlink_grants_in_burst,
             inv_other_grants_waiting, inv_longest_wait_run);

endmodule

// ----------------------------------------------------------------------------
// zm_gram granules
// ----------------------------------------------------------------------------
// A request is offered only when its client can start, and a grant starts one
// granule. While the downlink stays offered, at most N - 1 uplink grants come
// before its own. The count restarts whenever the downlink is not offered.
module tb_zm_gram_share_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] dl_share,
    input logic       advance,
    input logic       grant_downlink,
    input logic       ul_offered,
    input logic       dl_offered
);
  import tb_zm_share_pkg::*;

  int unsigned uplink_run;
  int unsigned share;

  assign share = dl_share == 4'd0 ? 1 : int'(dl_share);

  always @(posedge clk) begin
    if (!rst_n) begin
      uplink_run <= 0;
    end else begin
      if (advance && grant_downlink) begin
        gram_downlink_granules++;
        if (ul_offered || uplink_run != 0) begin
          gram_checked_gaps++;
          if (uplink_run > gram_longest_run) gram_longest_run = uplink_run;
          if (uplink_run == share - 1) gram_full_share_gaps++;
          if (ul_offered && uplink_run < share - 1) begin
            gram_violations++;
            $error("%m: downlink granted ahead of the uplink after %0d of %0d grants", uplink_run,
                   share - 1);
          end
        end
        uplink_run <= 0;
      end else if (!dl_offered) begin
        uplink_run <= 0;
      end else if (advance) begin
        if (uplink_run + 1 > share - 1) begin
          gram_violations++;
          $error("%m: %0d uplink granules granted while the downlink was offered, share %0d",
                 uplink_run + 1, share);
        end
        uplink_run <= uplink_run + 1;
      end
    end
  end

  final
    $display("share: zm_gram %0d downlink granules, %0d gaps checked, %0d with the full share of uplink granules, longest run %0d",
             gram_downlink_granules, gram_checked_gaps, gram_full_share_gaps, gram_longest_run);

endmodule

bind zm_inv tb_zm_inv_share_checker u_share_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .dl_share       (dl_share),
    .feedback_burst (feedback_burst),
    .feedback_valid (feedback_req.valid),
    .feedback_ready (feedback_req.ready),
    .feedback_last  (feedback_req.last),
    .firstpass_valid(firstpass_req.valid),
    .firstpass_ready(firstpass_req.ready),
    .firstpass_last (firstpass_req.last),
    .downlink_valid (downlink_req.valid),
    .downlink_ready (downlink_req.ready),
    .downlink_last  (downlink_req.last),
    .offer          (offer),
    .result_valid   (dl_result.valid),
    .result_ready   (dl_result.ready),
    .result_downlink(1'b1)
);

bind zm_gram tb_zm_gram_share_checker u_share_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .dl_share      (dl_share),
    .advance       (advance),
    .grant_downlink(arb_grant[1]),
    .ul_offered    (arb_request[0]),
    .dl_offered    (arb_request[1])
);
