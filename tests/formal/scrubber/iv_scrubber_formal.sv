// Formal wrapper of iv_scrubber: a read falls due every SCRUB_INTERVAL
// running cycles, counted from the due time, and the addresses walk the pool.
module iv_scrubber_formal
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512,
    parameter int unsigned SCRUB_INTERVAL = 64
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      fe_scrub_enable_i,
    input logic      init_done_i,
    input logic      arb_scrub_grant_i,
    input pool_rsp_t pool_scrub_rsp_i
);

  localparam int unsigned TimerW = $clog2(SCRUB_INTERVAL) + 1;

  logic                     scrub_valid;
  pool_req_t                scrub_req;
  logic      [RegAddrW-1:0] scrub_addr;
  logic      [        31:0] sweeps_unused;
  logic      [        31:0] uncorr_count_unused;
  logic      [RegAddrW-1:0] last_addr_unused;
  logic      [  CheckW-1:0] last_syndrome_unused;
  logic                     scrub_due;

  iv_scrubber #(
      .NREG          (NREG),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) dut (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .fe_scrub_enable_i       (fe_scrub_enable_i),
      .init_done_i             (init_done_i),
      .scrub_arb_valid_o       (scrub_valid),
      .scrub_arb_req_o         (scrub_req),
      .arb_scrub_grant_i       (arb_scrub_grant_i),
      .pool_scrub_rsp_i        (pool_scrub_rsp_i),
      .scrub_fe_addr_o         (scrub_addr),
      .scrub_fe_sweeps_o       (sweeps_unused),
      .scrub_fe_uncorr_count_o (uncorr_count_unused),
      .scrub_fe_last_addr_o    (last_addr_unused),
      .scrub_fe_last_syndrome_o(last_syndrome_unused),
      .scrub_due_o             (scrub_due)
  );

  // Reference interval counter: running cycles since the last due time.
  logic              ref_run;
  logic              ref_due;
  logic [TimerW-1:0] ref_timer_q;
  logic              ref_due_q;
  logic              valid_q;
  logic              grant_q;

  assign ref_run = init_done_i && fe_scrub_enable_i;
  assign ref_due = ref_run && (ref_timer_q == TimerW'(SCRUB_INTERVAL - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_timer_q <= '0;
      ref_due_q   <= 1'b0;
      valid_q     <= 1'b0;
      grant_q     <= 1'b0;
    end else begin
      if (ref_run) begin
        ref_timer_q <= ref_due ? '0 : ref_timer_q + TimerW'(1);
      end
      ref_due_q <= ref_due;
      valid_q   <= scrub_valid;
      grant_q   <= arb_scrub_grant_i;
    end
  end

  // Reference address: the next word after each grant, wrapping at NREG, so
  // NREG consecutive scrub reads visit every word once.
  logic [RegAddrW-1:0] ref_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_addr_q <= '0;
    end else if (arb_scrub_grant_i) begin
      ref_addr_q <= (ref_addr_q == RegAddrW'(NREG - 1)) ? '0 : ref_addr_q + RegAddrW'(1);
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // Environment: the arbiter grants only a request (port arbiter); the
  // zeroize done flag stays set until reset (iv_zeroize).
  logic init_done_q;

  always_ff @(posedge clk_i) begin
    init_done_q <= init_done_i;
  end

  always_comb begin
    assume (!arb_scrub_grant_i || scrub_valid);
    if (!start_q && rst_ni) begin
      assume (!init_done_q || init_done_i);
    end
  end

  always_comb begin
    if (rst_ni && !start_q) begin
      p_request_at_due_time : assert (scrub_valid == (ref_due_q || (valid_q && !grant_q)));
      p_no_request_before_init : assert (init_done_i || !scrub_valid);
      p_read_only : assert (!scrub_req.we);
      p_addr_walk : assert ((scrub_req.addr == ref_addr_q) && (scrub_addr == ref_addr_q));
      p_addr_in_pool : assert (scrub_req.addr < RegAddrW'(NREG));
      p_due_flag : assert (scrub_due == scrub_valid);
    end
  end

endmodule
