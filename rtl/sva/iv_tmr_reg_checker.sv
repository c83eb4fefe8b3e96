// Bound checker of iv_tmr_reg: the voted value holds without an enable unless
// a copy was upset, loads d_i when enabled, and the mismatch flag is exact.
module iv_tmr_reg_checker #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic [WIDTH-1:0] d_i,
    input logic [WIDTH-1:0] q_o,
    input logic             mismatch_o,
    input logic [WIDTH-1:0] copy_a_q,
    input logic [WIDTH-1:0] copy_b_q,
    input logic [WIDTH-1:0] copy_c_q
);

  // Naming rst_ni directly in a property beside its asynchronous flops makes
  // the Verilator lint report it as both a synchronous and an asynchronous net.
  logic reset_active;
  logic copies_agree;
  logic hold_case;
  logic q_is_reset_value;

  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(reset_active)
  );
  assign copies_agree = (copy_a_q == copy_b_q) && (copy_b_q == copy_c_q);
  assign hold_case = copies_agree && !en_i;
  assign q_is_reset_value = (q_o == RESET_VALUE);

  // With all copies equal and no enable, a single upset in the next cycle is
  // outvoted, so the vote cannot move.
  a_hold_without_enable :
  assert property (@(posedge clk_i) disable iff (reset_active) hold_case |=> $stable(q_o));

  // Only a double upset in the same cycle could break this; the tests inject
  // single upsets.
  a_load_when_enabled :
  assert property (@(posedge clk_i) disable iff (reset_active) en_i |=> (q_o == $past(d_i)));

  a_mismatch_exact :
  assert property (@(posedge clk_i) disable iff (reset_active) mismatch_o == !copies_agree);

  // The fault-free next value: what the register holds one cycle on from its
  // last voted value, had no copy been upset.
  logic             was_running_q;
  logic [WIDTH-1:0] expected_q;
  logic [      1:0] copies_expected;

  always_ff @(posedge clk_i) begin
    was_running_q <= !reset_active;
    expected_q    <= en_i ? d_i : q_o;
  end

  assign copies_expected = 2'(copy_a_q == expected_q) + 2'(copy_b_q == expected_q) +
      2'(copy_c_q == expected_q);

  // Twin of the formal property p_vote_equals_reference (tmr_reg): with at
  // most one copy upset, the vote is the fault-free value.
  a_single_upset_voted :
  assert property (@(posedge clk_i) disable iff (reset_active)
      was_running_q && (copies_expected >= 2'd2) |-> (q_o == expected_q));

  // Twin of p_copies_agree: every copy reloads from the vote, so an upset is
  // gone one cycle later.
  a_copies_agree_next :
  assert property (@(posedge clk_i) disable iff (reset_active) !copies_agree |=> copies_agree);

  // a_mismatch_exact above is the twin of p_mismatch_exact.

  c_mismatch :
  cover property (@(posedge clk_i) disable iff (reset_active) mismatch_o);

  c_load :
  cover property (@(posedge clk_i) disable iff (reset_active) en_i && (d_i != q_o));

  // An upset repaired by the refresh from the vote.
  c_repaired :
  cover property (@(posedge clk_i) disable iff (reset_active) mismatch_o ##1 !mismatch_o);

  c_left_reset_value :
  cover property (@(posedge clk_i) disable iff (reset_active) !q_is_reset_value);

endmodule

bind iv_tmr_reg iv_tmr_reg_checker #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_iv_tmr_reg_checker (.*);
