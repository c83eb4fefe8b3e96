// Pool scrubber: one read falls due every SCRUB_INTERVAL cycles, counted from
// the due time so a grant delay never stretches the sweep. Correctable words
// reach the fix queue like any read; uncorrectable ones are logged here.
module iv_scrubber
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512,
    parameter int unsigned SCRUB_INTERVAL = 64
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     fe_scrub_enable_i,
    input  logic                     init_done_i,
    output logic                     scrub_arb_valid_o,
    output pool_req_t                scrub_arb_req_o,
    input  logic                     arb_scrub_grant_i,
    input  pool_rsp_t                pool_scrub_rsp_i,
    output logic      [RegAddrW-1:0] scrub_fe_addr_o,
    output logic      [        31:0] scrub_fe_sweeps_o,
    output logic      [        31:0] scrub_fe_uncorr_count_o,
    output logic      [RegAddrW-1:0] scrub_fe_last_addr_o,
    output logic      [  CheckW-1:0] scrub_fe_last_syndrome_o,
    output logic                     scrub_due_o
);

  localparam int unsigned CounterW = 32;
  localparam int unsigned IntervalW = $clog2(SCRUB_INTERVAL);
  localparam logic [IntervalW-1:0] IntervalLast = IntervalW'(SCRUB_INTERVAL - 1);
  localparam logic [RegAddrW-1:0] LastAddr = RegAddrW'(NREG - 1);
  localparam logic [CounterW-1:0] CounterMax = '1;

  if (SCRUB_INTERVAL < 16 || SCRUB_INTERVAL > 65535) begin : g_bad_interval
    $error("iv_scrubber: SCRUB_INTERVAL must be 16 to 65535");
  end

  // ---------------------------------------------------------------------------
  // Interval timer and due flag
  // ---------------------------------------------------------------------------
  logic                 timer_run;
  logic                 timer_due;
  logic [IntervalW-1:0] timer_q;
  logic [IntervalW-1:0] timer_d;
  logic                 scrub_pending_q;
  logic                 scrub_pending_d;
  logic                 scrub_pending_en;

  // The pool holds no defined data before zeroize ends, so the timer waits.
  assign timer_run = init_done_i && fe_scrub_enable_i;
  assign timer_due = timer_run && (timer_q == IntervalLast);
  assign timer_d   = timer_due ? '0 : timer_q + IntervalW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else if (timer_run) begin
      timer_q <= timer_d;
    end
  end

  // A read that fell due is requested until granted, even if scrubbing is
  // disabled meanwhile: a request is never withdrawn.
  assign scrub_pending_en = timer_due || arb_scrub_grant_i;
  assign scrub_pending_d  = timer_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_pending_q <= 1'b0;
    end else if (scrub_pending_en) begin
      scrub_pending_q <= scrub_pending_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Address counter and sweep count
  // ---------------------------------------------------------------------------
  logic                scrub_wrap;
  logic [RegAddrW-1:0] scrub_addr_q;
  logic [RegAddrW-1:0] scrub_addr_d;
  logic [CounterW-1:0] scrub_sweeps_q;
  logic                scrub_sweeps_en;

  assign scrub_wrap = arb_scrub_grant_i && (scrub_addr_q == LastAddr);
  assign scrub_addr_d = scrub_wrap ? '0 : scrub_addr_q + RegAddrW'(1);
  assign scrub_sweeps_en = scrub_wrap && (scrub_sweeps_q != CounterMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_addr_q <= '0;
    end else if (arb_scrub_grant_i) begin
      scrub_addr_q <= scrub_addr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_sweeps_q <= '0;
    end else if (scrub_sweeps_en) begin
      scrub_sweeps_q <= scrub_sweeps_q + CounterW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Uncorrectable log
  // ---------------------------------------------------------------------------
  logic                scrub_uncorr;
  logic [CounterW-1:0] uncorr_count_q;
  logic                uncorr_count_en;
  logic [RegAddrW-1:0] uncorr_addr_q;
  logic [  CheckW-1:0] uncorr_syndrome_q;
  logic                unused_rsp_fields;

  assign scrub_uncorr = pool_scrub_rsp_i.valid && (pool_scrub_rsp_i.src == SRC_SCRUB) &&
      pool_scrub_rsp_i.uncorrectable;
  assign uncorr_count_en = scrub_uncorr && (uncorr_count_q != CounterMax);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_count_q <= '0;
    end else if (uncorr_count_en) begin
      uncorr_count_q <= uncorr_count_q + CounterW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uncorr_addr_q     <= '0;
      uncorr_syndrome_q <= '0;
    end else if (scrub_uncorr) begin
      uncorr_addr_q     <= pool_scrub_rsp_i.addr;
      uncorr_syndrome_q <= pool_scrub_rsp_i.syndrome;
    end
  end

  // Correction and write-back of scrubbed words belong to the fix queue.
  assign unused_rsp_fields = ^{
      pool_scrub_rsp_i.tag,
      pool_scrub_rsp_i.data,
      pool_scrub_rsp_i.codeword,
      pool_scrub_rsp_i.corrected,
      pool_scrub_rsp_i.stale
  };

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign scrub_arb_valid_o = scrub_pending_q;

  always_comb begin
    scrub_arb_req_o      = '0;
    scrub_arb_req_o.we   = 1'b0;
    scrub_arb_req_o.addr = scrub_addr_q;
  end

  assign scrub_due_o = scrub_pending_q;
  assign scrub_fe_addr_o = scrub_addr_q;
  assign scrub_fe_sweeps_o = scrub_sweeps_q;
  assign scrub_fe_uncorr_count_o = uncorr_count_q;
  assign scrub_fe_last_addr_o = uncorr_addr_q;
  assign scrub_fe_last_syndrome_o = uncorr_syndrome_q;

endmodule
