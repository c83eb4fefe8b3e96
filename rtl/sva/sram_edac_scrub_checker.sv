// Bound checker of sram_edac_scrub: a grant answers a pending read, a due
// read stays requested until granted, and the next address stays in the
// active range.
module sram_edac_scrub_checker #(
    parameter  int unsigned ADDR_W   = 19,
    localparam int unsigned MemAddrW = ADDR_W + 2
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                scrub_seq_req_o,
    input logic                seq_scrub_grant_i,
    input logic                timer_due,
    input logic [MemAddrW-1:0] scrub_seq_addr_o,
    input logic [MemAddrW-1:0] range_end
);

  logic armed_unused;
  logic checks_off;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  a_grant_needs_request :
  assert property (@(posedge clk_i) disable iff (checks_off) seq_scrub_grant_i |-> scrub_seq_req_o);

  a_request_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (scrub_seq_req_o && !seq_scrub_grant_i) |=> scrub_seq_req_o);

  a_due_requests :
  assert property (@(posedge clk_i) disable iff (checks_off) timer_due |=> scrub_seq_req_o);

  c_wrap :
  cover property (@(posedge clk_i) disable iff (checks_off)
      seq_scrub_grant_i && (scrub_seq_addr_o >= range_end));

endmodule

bind sram_edac_scrub sram_edac_scrub_checker #(
    .ADDR_W(ADDR_W)
) u_sram_edac_scrub_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .scrub_seq_req_o  (scrub_seq_req_o),
    .seq_scrub_grant_i(seq_scrub_grant_i),
    .timer_due        (timer_due),
    .scrub_seq_addr_o (scrub_seq_addr_o),
    .range_end        (scrub_q.range_end)
);
