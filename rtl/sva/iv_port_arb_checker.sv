// Port arbiter invariants. The arbiter is combinational and has no clock, so
// these are deferred immediate assertions, evaluated once the inputs settle;
// they compare outputs with inputs only, so they need no reset-seen guard.
module iv_port_arb_checker
  import iv_pkg::*;
(
    input logic        [NumSrc-1:0] src_arb_valid_i,
    input pool_req_t                src_arb_req_i   [NumSrc],
    input logic                     init_done_i,
    input logic        [NumSrc-1:0] arb_src_grant_o,
    input pool_grant_t              arb_pool_grant_o
);

  localparam logic [NumSrc-1:0] InitMask = NumSrc'(1) << SRC_INIT;
  localparam logic [NumSrc-1:0] UserMask = (NumSrc'(1) << SRC_CMD) | (NumSrc'(1) << SRC_GS) |
      (NumSrc'(1) << SRC_BUS);

  logic      [NumSrc-1:0] eligible;
  logic      [NumSrc-1:0] expected_grant;
  logic                   fields_match;
  logic                   contention;
  pool_req_t              granted_req;

  // Reference: the lowest set bit of the eligible vector is the highest
  // priority request (src_e order).
  assign eligible = init_done_i ? src_arb_valid_i : (src_arb_valid_i & InitMask);
  assign expected_grant = eligible & (~eligible + NumSrc'(1));
  assign contention = !$onehot0(eligible);

  always_comb begin
    granted_req  = '0;
    fields_match = 1'b1;
    if (arb_pool_grant_o.valid && (int'(arb_pool_grant_o.src) < NumSrc)) begin
      granted_req = src_arb_req_i[arb_pool_grant_o.src];
      fields_match = arb_src_grant_o[arb_pool_grant_o.src] &&
          (arb_pool_grant_o.we == granted_req.we) &&
          (arb_pool_grant_o.addr == granted_req.addr) &&
          (arb_pool_grant_o.wdata == granted_req.wdata) &&
          (arb_pool_grant_o.tag == granted_req.tag);
    end else if (arb_pool_grant_o.valid) begin
      fields_match = 1'b0;
    end
  end

  // Twins of the formal properties (port_arb): a_one_grant p_one_grant,
  // a_grant_has_request p_grant_to_requester, a_priority p_priority_order,
  // a_init_only p_init_only_before_done, a_grant_fields p_grant_fields. The
  // scrub slot bound p_scrub_slot_within_bound is twinned by a_grant_bound
  // in the scrubber's checker; the bus slot bound p_bus_slot_within_bound by
  // a_bus_bound, and its premise p_bus_wait_wq_writes, p_bus_wait_wq_drained
  // by a_bus_wait_wq_writes, a_bus_wait_wq_drained, in the top-level checker.
  always_comb begin
    a_one_grant :
    assert final ($onehot0(arb_src_grant_o))
    else $error("more than one pool port grant");

    a_grant_port_valid :
    assert final (arb_pool_grant_o.valid == (|arb_src_grant_o))
    else $error("port grant valid differs from the grant vector");

    a_grant_has_request :
    assert final ((arb_src_grant_o & ~src_arb_valid_i) == '0)
    else $error("grant without a request");

    a_priority :
    assert final (arb_src_grant_o == expected_grant)
    else $error("grant is not the highest-priority eligible request");

    a_init_only :
    assert final (init_done_i || ((arb_src_grant_o & ~InitMask) == '0))
    else $error("a source other than init granted before zeroize ended");

    a_zeroize_first :
    assert final (init_done_i || ((arb_src_grant_o & UserMask) == '0))
    else $error("a command or bus access granted before zeroize ended");

    a_grant_fields :
    assert final (fields_match)
    else $error("granted access differs from the granted request");

    c_arb_contention : cover final (contention);

    c_arb_init_blocks : cover final (!init_done_i && ((src_arb_valid_i & ~InitMask) != '0));
  end

endmodule

bind iv_port_arb iv_port_arb_checker u_iv_port_arb_checker (.*);
