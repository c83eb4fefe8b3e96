// Pool port arbiter: one access per cycle, fixed priority in src_e order
// (init highest, command reads lowest). Combinational on the requesters'
// flopped requests; each grant bit is the requester's flop enable.
module iv_port_arb
  import iv_pkg::*;
(
    input  logic        [NumSrc-1:0] src_arb_valid_i,
    input  pool_req_t                src_arb_req_i   [NumSrc],
    input  logic                     init_done_i,
    output logic        [NumSrc-1:0] arb_src_grant_o,
    output pool_grant_t              arb_pool_grant_o
);

  // Until the pool is zeroized only the initialisation writes may reach it.
  localparam logic [NumSrc-1:0] InitOnlyMask = NumSrc'(1) << SRC_INIT;

  logic [NumSrc-1:0] src_eligible;
  logic              grant_found;

  assign src_eligible = init_done_i ? src_arb_valid_i : (src_arb_valid_i & InitOnlyMask);

  always_comb begin
    grant_found      = 1'b0;
    arb_src_grant_o  = '0;
    arb_pool_grant_o = '0;
    for (int unsigned src_index = 0; src_index < NumSrc; src_index++) begin
      if (src_eligible[src_index] && !grant_found) begin
        grant_found                = 1'b1;
        arb_src_grant_o[src_index] = 1'b1;
        arb_pool_grant_o.valid     = 1'b1;
        arb_pool_grant_o.src       = src_e'(src_index);
        arb_pool_grant_o.we        = src_arb_req_i[src_index].we;
        arb_pool_grant_o.addr      = src_arb_req_i[src_index].addr;
        arb_pool_grant_o.wdata     = src_arb_req_i[src_index].wdata;
        arb_pool_grant_o.tag       = src_arb_req_i[src_index].tag;
      end
    end
  end

endmodule
