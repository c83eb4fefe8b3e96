// Zeroize invariants: every register written once with the all-zero codeword,
// in address order, and init_done_o raised only after the last grant.
module iv_zeroize_checker
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      zero_arb_valid_o,
    input pool_req_t zero_arb_req_o,
    input logic      arb_zero_grant_i,
    input logic      init_done_o
);

  // Reset alias: the properties disable on it rather than on the
  // asynchronous reset net itself.
  logic reset_active;

  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(reset_active)
  );

  // Grants seen since reset, counted independently of the unit's address.
  logic [31:0] grant_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_count_q <= '0;
    end else if (arb_zero_grant_i) begin
      grant_count_q <= grant_count_q + 32'd1;
    end
  end

  a_valid_until_done :
  assert property (@(posedge clk_i) disable iff (reset_active) zero_arb_valid_o == !init_done_o);

  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (reset_active) arb_zero_grant_i |-> zero_arb_valid_o);

  a_zero_codeword :
  assert property (@(posedge clk_i) disable iff (reset_active)
      zero_arb_valid_o |-> zero_arb_req_o.we && (zero_arb_req_o.wdata == '0));

  a_address_order :
  assert property (@(posedge clk_i) disable iff (reset_active)
      zero_arb_valid_o |-> (32'(zero_arb_req_o.addr) == grant_count_q) && (grant_count_q < NREG));

  a_done_after_last :
  assert property (@(posedge clk_i) disable iff (reset_active) $rose(
      init_done_o
  ) |-> (grant_count_q == NREG));

  a_done_sticky :
  assert property (@(posedge clk_i) disable iff (reset_active) init_done_o |=> init_done_o);

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
      zero_arb_valid_o && !arb_zero_grant_i |=> zero_arb_valid_o && $stable(
      zero_arb_req_o
  ));

  c_zeroize_done :
  cover property (@(posedge clk_i) disable iff (reset_active) $rose(init_done_o));

  c_zeroize_waits :
  cover property (@(posedge clk_i) disable iff (reset_active) zero_arb_valid_o && !arb_zero_grant_i);

endmodule

bind iv_zeroize iv_zeroize_checker #(.NREG(NREG)) u_iv_zeroize_checker (.*);
