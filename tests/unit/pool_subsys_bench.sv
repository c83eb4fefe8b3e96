// Pool subsystem bench: zeroize, fix queue, scrubber, port arbiter and pool
// wired as in the top level; the write queue, bus window and command reads
// are the testbench's, and every port-side signal is brought out to watch.
module pool_subsys_bench
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512,
    parameter int unsigned SCRUB_INTERVAL = 64
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       fe_scrub_enable_i,
    input  logic                       wq_arb_valid_i,
    input  pool_req_t                  wq_arb_req_i,
    input  logic                       fe_arb_valid_i,
    input  pool_req_t                  fe_arb_req_i,
    input  logic                       seq_arb_valid_i,
    input  pool_req_t                  seq_arb_req_i,
    output logic        [  NumSrc-1:0] src_arb_valid_o,
    output logic        [  NumSrc-1:0] arb_src_grant_o,
    output pool_grant_t                arb_pool_grant_o,
    output pool_rsp_t                  pool_rsp_o,
    output logic                       init_done_o,
    output logic                       fix_fe_writeback_o,
    output logic                       fix_fe_drop_o,
    output logic        [RegAddrW-1:0] scrub_fe_addr_o,
    output logic        [        31:0] scrub_fe_sweeps_o,
    output logic        [        31:0] scrub_fe_uncorr_count_o,
    output logic        [RegAddrW-1:0] scrub_fe_last_addr_o,
    output logic        [  CheckW-1:0] scrub_fe_last_syndrome_o,
    output logic                       scrub_due_o
);

  logic        [NumSrc-1:0] src_arb_valid;
  pool_req_t                src_arb_req    [NumSrc];
  logic        [NumSrc-1:0] arb_src_grant;
  pool_grant_t              arb_pool_grant;
  pool_rsp_t                pool_rsp;
  logic                     init_done;

  assign src_arb_valid[SRC_WQ] = wq_arb_valid_i;
  assign src_arb_req[SRC_WQ] = wq_arb_req_i;
  assign src_arb_valid[SRC_BUS] = fe_arb_valid_i;
  assign src_arb_req[SRC_BUS] = fe_arb_req_i;
  assign src_arb_valid[SRC_CMD] = seq_arb_valid_i;
  assign src_arb_req[SRC_CMD] = seq_arb_req_i;
  // Gather/scatter reads rank with command reads; the bench drives the
  // sequencer's requester only.
  assign src_arb_valid[SRC_GS] = 1'b0;
  assign src_arb_req[SRC_GS] = '0;

  iv_zeroize #(
      .NREG(NREG)
  ) u_zeroize (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .zero_arb_valid_o(src_arb_valid[SRC_INIT]),
      .zero_arb_req_o  (src_arb_req[SRC_INIT]),
      .arb_zero_grant_i(arb_src_grant[SRC_INIT]),
      .init_done_o     (init_done)
  );

  iv_fix_queue u_fix_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pool_fix_rsp_i    (pool_rsp),
      .arb_fix_grant_i   (arb_pool_grant),
      .fix_arb_valid_o   (src_arb_valid[SRC_FIX]),
      .fix_arb_req_o     (src_arb_req[SRC_FIX]),
      .fix_fe_writeback_o(fix_fe_writeback_o),
      .fix_fe_drop_o     (fix_fe_drop_o)
  );

  iv_scrubber #(
      .NREG          (NREG),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) u_scrubber (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .fe_scrub_enable_i       (fe_scrub_enable_i),
      .init_done_i             (init_done),
      .scrub_arb_valid_o       (src_arb_valid[SRC_SCRUB]),
      .scrub_arb_req_o         (src_arb_req[SRC_SCRUB]),
      .arb_scrub_grant_i       (arb_src_grant[SRC_SCRUB]),
      .pool_scrub_rsp_i        (pool_rsp),
      .scrub_fe_addr_o         (scrub_fe_addr_o),
      .scrub_fe_sweeps_o       (scrub_fe_sweeps_o),
      .scrub_fe_uncorr_count_o (scrub_fe_uncorr_count_o),
      .scrub_fe_last_addr_o    (scrub_fe_last_addr_o),
      .scrub_fe_last_syndrome_o(scrub_fe_last_syndrome_o),
      .scrub_due_o             (scrub_due_o)
  );

  iv_port_arb u_port_arb (
      .src_arb_valid_i (src_arb_valid),
      .src_arb_req_i   (src_arb_req),
      .init_done_i     (init_done),
      .arb_src_grant_o (arb_src_grant),
      .arb_pool_grant_o(arb_pool_grant)
  );

  iv_pool #(
      .NREG(NREG)
  ) u_pool (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .arb_pool_grant_i(arb_pool_grant),
      .pool_rsp_o      (pool_rsp)
  );

  assign src_arb_valid_o = src_arb_valid;
  assign arb_src_grant_o = arb_src_grant;
  assign arb_pool_grant_o = arb_pool_grant;
  assign pool_rsp_o = pool_rsp;
  assign init_done_o = init_done;

endmodule
