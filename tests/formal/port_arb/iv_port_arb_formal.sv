// Formal wrapper of iv_port_arb with the requesters above the scrubber in
// priority (zeroize, fix queue) and the scrubber itself; every other
// requester is free, the write queue within the premise of the bus bound.
// The pool is abstracted to its response timing.
module iv_port_arb_formal
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512,
    parameter int unsigned SCRUB_INTERVAL = 64
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   fe_scrub_enable_i,
    // Free requesters: write queue, bus window, sequencer, gather/scatter
    input logic      [NumSrc-1:0] free_valid_i,
    input pool_req_t              free_req_i         [NumSrc],
    // Pool response fields the abstraction leaves open
    input logic                   rsp_corrected_i,
    input logic                   rsp_uncorrectable_i,
    input logic                   rsp_stale_i,
    input logic      [ CodeW-1:0] rsp_codeword_i,
    input logic      [CheckW-1:0] rsp_syndrome_i
);

  localparam int unsigned PoolLatency = 3;
  // The specification's scrub bound: a due scrub read is granted within 8
  // cycles, well inside SCRUB_INTERVAL (at least 16).
  localparam int unsigned ScrubBound = 8;
  // The specification's bus bound: a pool window request is granted within
  // 16 cycles of its request.
  localparam int unsigned BusBound = 16;
  localparam int unsigned WaitW = 5;
  localparam int unsigned CountW = $clog2(WqDepth + 1) + 1;

  logic        [NumSrc-1:0] src_valid;
  pool_req_t                src_req              [NumSrc];
  logic        [NumSrc-1:0] src_grant;
  pool_grant_t              pool_grant;
  pool_rsp_t                pool_rsp;
  logic                     init_done;
  logic                     fix_writeback_unused;
  logic                     fix_drop_unused;

  iv_port_arb dut (
      .src_arb_valid_i (src_valid),
      .src_arb_req_i   (src_req),
      .init_done_i     (init_done),
      .arb_src_grant_o (src_grant),
      .arb_pool_grant_o(pool_grant)
  );

  iv_zeroize #(
      .NREG(NREG)
  ) u_zeroize (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .zero_arb_valid_o(src_valid[SRC_INIT]),
      .zero_arb_req_o  (src_req[SRC_INIT]),
      .arb_zero_grant_i(src_grant[SRC_INIT]),
      .init_done_o     (init_done)
  );

  iv_fix_queue u_fix_queue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .pool_fix_rsp_i    (pool_rsp),
      .arb_fix_grant_i   (pool_grant),
      .fix_arb_valid_o   (src_valid[SRC_FIX]),
      .fix_arb_req_o     (src_req[SRC_FIX]),
      .fix_fe_writeback_o(fix_writeback_unused),
      .fix_fe_drop_o     (fix_drop_unused)
  );

  logic [RegAddrW-1:0] scrub_addr_unused;
  logic [        31:0] scrub_sweeps_unused;
  logic [        31:0] scrub_uncorr_unused;
  logic [RegAddrW-1:0] scrub_last_addr_unused;
  logic [  CheckW-1:0] scrub_last_syndrome_unused;
  logic                scrub_due;

  iv_scrubber #(
      .NREG          (NREG),
      .SCRUB_INTERVAL(SCRUB_INTERVAL)
  ) u_scrubber (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .fe_scrub_enable_i       (fe_scrub_enable_i),
      .init_done_i             (init_done),
      .scrub_arb_valid_o       (src_valid[SRC_SCRUB]),
      .scrub_arb_req_o         (src_req[SRC_SCRUB]),
      .arb_scrub_grant_i       (src_grant[SRC_SCRUB]),
      .pool_scrub_rsp_i        (pool_rsp),
      .scrub_fe_addr_o         (scrub_addr_unused),
      .scrub_fe_sweeps_o       (scrub_sweeps_unused),
      .scrub_fe_uncorr_count_o (scrub_uncorr_unused),
      .scrub_fe_last_addr_o    (scrub_last_addr_unused),
      .scrub_fe_last_syndrome_o(scrub_last_syndrome_unused),
      .scrub_due_o             (scrub_due)
  );

  for (genvar src = SRC_WQ; src < NumSrc; src++) begin : gen_free_src
    assign src_valid[src] = free_valid_i[src];
    assign src_req[src]   = free_req_i[src];
  end

  // Pool abstraction (unit interfaces, iv_pool): a read granted in cycle t
  // answers in t + 3 with its source and address; the check result is open.
  pool_grant_t read_pipe_q[PoolLatency];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < PoolLatency; stage++) begin
        read_pipe_q[stage] <= '0;
      end
    end else begin
      read_pipe_q[0] <= pool_grant;
      for (int stage = 1; stage < PoolLatency; stage++) begin
        read_pipe_q[stage] <= read_pipe_q[stage-1];
      end
    end
  end

  always_comb begin
    pool_rsp               = '0;
    pool_rsp.valid         = read_pipe_q[PoolLatency-1].valid && !read_pipe_q[PoolLatency-1].we;
    pool_rsp.src           = read_pipe_q[PoolLatency-1].src;
    pool_rsp.addr          = read_pipe_q[PoolLatency-1].addr;
    pool_rsp.tag           = read_pipe_q[PoolLatency-1].tag;
    pool_rsp.codeword      = rsp_codeword_i;
    pool_rsp.syndrome      = rsp_syndrome_i;
    pool_rsp.corrected     = rsp_corrected_i;
    pool_rsp.uncorrectable = rsp_uncorrectable_i;
    pool_rsp.stale         = rsp_stale_i;
  end

  // Reference arbitration: the lowest set bit of the eligible requests.
  localparam logic [NumSrc-1:0] InitMask = NumSrc'(1) << SRC_INIT;

  logic [NumSrc-1:0] eligible;
  logic [NumSrc-1:0] expected_grant;
  logic              fields_match;

  assign eligible       = init_done ? src_valid : (src_valid & InitMask);
  assign expected_grant = eligible & (~eligible + NumSrc'(1));

  always_comb begin
    fields_match = 1'b1;
    for (int src = 0; src < NumSrc; src++) begin
      if (src_grant[src]) begin
        fields_match = pool_grant.valid && (pool_grant.src == src_e'(src)) &&
            (pool_grant.we == src_req[src].we) && (pool_grant.addr == src_req[src].addr) &&
            (pool_grant.wdata == src_req[src].wdata) && (pool_grant.tag == src_req[src].tag);
      end
    end
    if (src_grant == '0) begin
      fields_match = !pool_grant.valid;
    end
  end

  // Cycles the pending scrub read has waited for the port.
  logic [WaitW-1:0] scrub_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_wait_q <= '0;
    end else if (src_valid[SRC_SCRUB] && !src_grant[SRC_SCRUB]) begin
      if (scrub_wait_q != '1) begin
        scrub_wait_q <= scrub_wait_q + WaitW'(1);
      end
    end else begin
      scrub_wait_q <= '0;
    end
  end

  // Cycles the pending bus window request has waited for the port since
  // zeroize ended, and the write-queue grants among them.
  logic              bus_waiting;
  logic [ WaitW-1:0] bus_wait_q;
  logic [CountW-1:0] bus_wait_wq_q;

  assign bus_waiting = init_done && src_valid[SRC_BUS] && !src_grant[SRC_BUS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bus_wait_q    <= '0;
      bus_wait_wq_q <= '0;
    end else if (!bus_waiting) begin
      bus_wait_q    <= '0;
      bus_wait_wq_q <= '0;
    end else begin
      if (bus_wait_q != '1) begin
        bus_wait_q <= bus_wait_q + WaitW'(1);
      end
      if (src_grant[SRC_WQ] && (bus_wait_wq_q != '1)) begin
        bus_wait_wq_q <= bus_wait_wq_q + CountW'(1);
      end
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // The write queue asks for writes only (iv_write_queue), and within the
  // premise of the bus bound: after WqDepth grants in one bus wait it asks
  // for nothing (p_bus_wait_wq_drained of the write-queue wrapper in this
  // folder).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!src_valid[SRC_WQ] || src_req[SRC_WQ].we);
    assume (!(init_done && src_valid[SRC_BUS] && (bus_wait_wq_q == CountW'(WqDepth))) ||
            !src_valid[SRC_WQ]);
  end

  always_comb begin
    p_one_grant : assert ((src_grant & (src_grant - NumSrc'(1))) == '0);
    p_grant_to_requester : assert ((src_grant & ~src_valid) == '0);
    p_priority_order : assert (src_grant == expected_grant);
    p_init_only_before_done : assert (init_done || ((src_grant & ~InitMask) == '0));
    p_grant_fields : assert (fields_match);
    if (rst_ni && !start_q) begin
      p_scrub_slot_within_bound : assert (!src_valid[SRC_SCRUB] || (scrub_wait_q < ScrubBound));
      p_scrub_due_flag : assert (scrub_due == src_valid[SRC_SCRUB]);
      p_bus_slot_within_bound :
      assert (!(init_done && src_valid[SRC_BUS]) || (bus_wait_q < WaitW'(BusBound)));
    end
  end

endmodule
