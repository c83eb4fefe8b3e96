// Port arbiter unit-test top: flattens the arbiter's unpacked request array
// into one packed vector (requester k in slice k) for the cocotb driver.
module port_arb_bench
  import iv_pkg::*;
(
    input  logic                     init_done_i,
    input  logic        [NumSrc-1:0] src_arb_valid_i,
    input  pool_req_t   [NumSrc-1:0] src_arb_req_i,
    output logic        [NumSrc-1:0] arb_src_grant_o,
    output pool_grant_t              arb_pool_grant_o
);

  pool_req_t src_arb_req[NumSrc];

  for (genvar src_index = 0; src_index < NumSrc; src_index++) begin : g_req
    assign src_arb_req[src_index] = src_arb_req_i[src_index];
  end

  iv_port_arb u_port_arb (
      .src_arb_valid_i (src_arb_valid_i),
      .src_arb_req_i   (src_arb_req),
      .init_done_i     (init_done_i),
      .arb_src_grant_o (arb_src_grant_o),
      .arb_pool_grant_o(arb_pool_grant_o)
  );

endmodule
