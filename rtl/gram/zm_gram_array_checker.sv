// ============================================================================
// zm_gram_array_checker.sv : slot, bank and accumulator hazard assertions
// ============================================================================

module zm_gram_array_checker #(
    parameter int unsigned GROUP_WIDTH = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   claim_valid,
    input logic [            1:0] claim_slot,
    input logic [            2:0] slot_busy,
    input logic [            2:0] slot_full,
    input logic                   row_valid,
    input logic [            1:0] row_slot,
    input logic                   bank_open,
    input logic [            1:0] open_state,
    input logic                   read_release,
    input logic [            1:0] release_state,
    input logic [            7:5] token_valid,
    input logic                   token5_first,
    input logic                   token5_bank,
    input logic [GROUP_WIDTH-1:0] token5_group,
    input logic                   token6_bank,
    input logic [GROUP_WIDTH-1:0] token6_group,
    input logic                   token7_bank,
    input logic [GROUP_WIDTH-1:0] token7_group
);

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n)
                   claim_valid |-> claim_slot != 2'd3 && !slot_busy[claim_slot])
  else $error("zm_gram_array: slot %0d claimed while in use", claim_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
                   row_valid |-> row_slot != 2'd3 && slot_busy[row_slot] && !slot_full[row_slot])
  else $error("zm_gram_array: row written into slot %0d that is not filling", row_slot);

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) bank_open |-> open_state == 2'd0)
  else $error("zm_gram_array: bank opened before it was read out");

  assert property (@(posedge clk) disable iff (!rst_n) read_release |-> release_state == 2'd2)
  else $error("zm_gram_array: bank released that was not full");

  // The accumulator read must never see a write of the same word still in flight
  assert property (@(posedge clk) disable iff (!rst_n)
                   token_valid[5] && !token5_first && token_valid[6]
                   |-> !(token6_bank == token5_bank && token6_group == token5_group))
  else $error("zm_gram_array: accumulator read after write hazard at stage 6");

  assert property (@(posedge clk) disable iff (!rst_n)
                   token_valid[5] && !token5_first && token_valid[7]
                   |-> !(token7_bank == token5_bank && token7_group == token5_group))
  else $error("zm_gram_array: accumulator read after write hazard at stage 7");

endmodule

bind zm_gram_array zm_gram_array_checker #(
    .GROUP_WIDTH(GroupWidth)
) u_zm_gram_array_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .claim_valid  (claim_valid),
    .claim_slot   (2'(claim_slot)),
    .slot_busy    (3'(slot_busy)),
    .slot_full    (3'(slot_full)),
    .row_valid    (row_valid),
    .row_slot     (2'(row_slot)),
    .bank_open    (bank_open),
    .open_state   (bank_state[comp_bank]),
    .read_release (read_release),
    .release_state(bank_state[read_bank]),
    .token_valid  (token_valid[7:5]),
    .token5_first (token[5].first),
    .token5_bank  (token[5].bank),
    .token5_group (token[5].group),
    .token6_bank  (token[6].bank),
    .token6_group (token[6].group),
    .token7_bank  (token[7].bank),
    .token7_group (token[7].group)
);
