// Scrubber invariants against a reference timer and address counter: due
// times counted from the due time, grant within the bound, stable requests,
// sweep count and the uncorrectable log.
module iv_scrubber_checker
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512,
    parameter int unsigned SCRUB_INTERVAL = 64
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     fe_scrub_enable_i,
    input logic                     init_done_i,
    input logic                     scrub_arb_valid_o,
    input pool_req_t                scrub_arb_req_o,
    input logic                     arb_scrub_grant_i,
    input pool_rsp_t                pool_scrub_rsp_i,
    input logic      [RegAddrW-1:0] scrub_fe_addr_o,
    input logic      [        31:0] scrub_fe_sweeps_o,
    input logic      [        31:0] scrub_fe_uncorr_count_o,
    input logic      [RegAddrW-1:0] scrub_fe_last_addr_o,
    input logic      [  CheckW-1:0] scrub_fe_last_syndrome_o,
    input logic                     scrub_due_o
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

  // Only the fix queue (at most FixDepth entries) ranks above a scrub read
  // once zeroize is over; 8 cycles is the specification's bound.
  localparam int unsigned ScrubBound = 8;

  logic [        31:0] ref_timer_q;
  logic                ref_due;
  logic                ref_pending_q;
  logic [RegAddrW-1:0] ref_addr_q;
  logic [        31:0] ref_sweeps_q;
  logic [        31:0] ref_uncorr_q;
  logic [RegAddrW-1:0] ref_last_addr_q;
  logic [  CheckW-1:0] ref_last_syndrome_q;
  logic [        31:0] wait_q;
  logic                ref_uncorr;
  logic                ref_wrap;
  logic                unused_rsp_fields;

  assign ref_due = init_done_i && fe_scrub_enable_i && (ref_timer_q == SCRUB_INTERVAL - 1);
  assign ref_wrap = arb_scrub_grant_i && (32'(scrub_arb_req_o.addr) == NREG - 1);
  assign ref_uncorr = pool_scrub_rsp_i.valid && (pool_scrub_rsp_i.src == SRC_SCRUB) &&
      pool_scrub_rsp_i.uncorrectable;

  assign unused_rsp_fields = ^{
      pool_scrub_rsp_i.tag,
      pool_scrub_rsp_i.data,
      pool_scrub_rsp_i.codeword,
      pool_scrub_rsp_i.corrected,
      pool_scrub_rsp_i.stale
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_timer_q <= '0;
    end else if (init_done_i && fe_scrub_enable_i) begin
      ref_timer_q <= ref_due ? '0 : ref_timer_q + 32'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_pending_q <= 1'b0;
    end else if (ref_due || arb_scrub_grant_i) begin
      ref_pending_q <= ref_due;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_addr_q   <= '0;
      ref_sweeps_q <= '0;
    end else if (arb_scrub_grant_i) begin
      ref_addr_q <= ref_wrap ? '0 : ref_addr_q + RegAddrW'(1);
      if (ref_wrap && (ref_sweeps_q != '1)) begin
        ref_sweeps_q <= ref_sweeps_q + 32'd1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_uncorr_q        <= '0;
      ref_last_addr_q     <= '0;
      ref_last_syndrome_q <= '0;
    end else if (ref_uncorr) begin
      if (ref_uncorr_q != '1) begin
        ref_uncorr_q <= ref_uncorr_q + 32'd1;
      end
      ref_last_addr_q     <= pool_scrub_rsp_i.addr;
      ref_last_syndrome_q <= pool_scrub_rsp_i.syndrome;
    end
  end

  // Cycles the current scrub read has waited for the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= (scrub_arb_valid_o && !arb_scrub_grant_i) ? wait_q + 32'd1 : '0;
    end
  end

  // Twins of the formal properties (scrubber): a_due_timing
  // p_request_at_due_time, a_due_output p_due_flag, a_no_scrub_before_init
  // p_no_request_before_init, a_read_only p_read_only and p_addr_in_pool,
  // a_address p_addr_walk; a_grant_bound twins the port arbiter's
  // p_scrub_slot_within_bound.
  a_due_timing :
  assert property (@(posedge clk_i) disable iff (reset_active) scrub_arb_valid_o == ref_pending_q);

  a_due_output :
  assert property (@(posedge clk_i) disable iff (reset_active) scrub_due_o == scrub_arb_valid_o);

  a_no_scrub_before_init :
  assert property (@(posedge clk_i) disable iff (reset_active) !init_done_i |-> !scrub_arb_valid_o);

  // The next read falling due while one still waits would lose a slot.
  a_no_overrun :
  assert property (@(posedge clk_i) disable iff (reset_active)
      ref_due |-> !scrub_arb_valid_o || arb_scrub_grant_i);

  a_grant_bound :
  assert property (@(posedge clk_i) disable iff (reset_active)
      scrub_arb_valid_o |-> wait_q < ScrubBound);

  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (reset_active) arb_scrub_grant_i |-> scrub_arb_valid_o);

  a_read_only :
  assert property (@(posedge clk_i) disable iff (reset_active)
      scrub_arb_valid_o |-> !scrub_arb_req_o.we && (32'(scrub_arb_req_o.addr) < NREG));

  a_request_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
      scrub_arb_valid_o && !arb_scrub_grant_i |=> scrub_arb_valid_o && $stable(
      scrub_arb_req_o
  ));

  a_address :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (scrub_arb_req_o.addr == ref_addr_q) && (scrub_fe_addr_o == ref_addr_q));

  a_sweeps :
  assert property (@(posedge clk_i) disable iff (reset_active) scrub_fe_sweeps_o == ref_sweeps_q);

  a_uncorr_log :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (scrub_fe_uncorr_count_o == ref_uncorr_q) && (scrub_fe_last_addr_o == ref_last_addr_q) &&
      (scrub_fe_last_syndrome_o == ref_last_syndrome_q));

  c_scrub_wrap :
  cover property (@(posedge clk_i) disable iff (reset_active) ref_wrap);

  c_scrub_unit_waits :
  cover property (@(posedge clk_i) disable iff (reset_active) scrub_arb_valid_o && !arb_scrub_grant_i);

  c_scrub_uncorr :
  cover property (@(posedge clk_i) disable iff (reset_active) ref_uncorr);

  c_scrub_disabled_pending :
  cover property (@(posedge clk_i) disable iff (reset_active) scrub_arb_valid_o && !fe_scrub_enable_i);

endmodule

bind iv_scrubber iv_scrubber_checker #(
    .NREG          (NREG),
    .SCRUB_INTERVAL(SCRUB_INTERVAL)
) u_iv_scrubber_checker (.*);
