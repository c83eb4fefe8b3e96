// Top-level invariants with every unit in place: one pool access per cycle,
// the starvation bounds, zeroize first, STALL in reset, and every command
// access inside its own channel's ranges and outside every other channel's.
module iron_vector_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        rst_sync_n,
    input logic         [  NumSrc-1:0] arb_src_grant,
    input logic                        bus_arb_valid,
    input logic                        wq_arb_valid,
    input logic                        scrub_due,
    input logic                        init_done,
    input logic                        grant_valid,
    input logic         [RegAddrW-1:0] grant_addr,
    input logic         [   ChanW-1:0] grant_chan,
    input opnd_e                       grant_opnd,
    input logic                        seq_obs_valid,
    input logic         [   ChanW-1:0] seq_obs_chan,
    input logic                        wq_sched_write_valid,
    input logic         [   ChanW-1:0] wq_sched_write_chan,
    input logic         [CHANNELS-1:0] sched_chk_active,
    input cmd_ranges_t                 sched_chk_ranges     [CHANNELS],
    input logic         [CHANNELS-1:0] fifo_sched_head_valid,
    input chan_status_t                sched_fe_status      [CHANNELS],
    input logic                        sched_chk_valid,
    input logic         [   ChanW-1:0] sched_chk_chan,
    input logic         [CHANNELS-1:0] fifo_sched_head_dirty,
    input logic                        chk_sched_cancel
);

  localparam int unsigned ScrubBound = 8;
  localparam int unsigned BusBound = 16;
  logic reset_active;
  logic arm_checks_off;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(arm_checks_off)
  );
  // The design runs on the synchronised reset.
  assign reset_active = !rst_sync_n || arm_checks_off;

  function automatic logic in_range(input range_t range, input logic [RegAddrW-1:0] addr);
    return range.valid && (addr >= range.head) && (addr <= range.tail);
  endfunction

  function automatic logic in_any(input cmd_ranges_t ranges, input logic [RegAddrW-1:0] addr);
    return in_range(ranges.vd, addr) || in_range(ranges.vs1, addr) || in_range(ranges.vs2, addr);
  endfunction

  // A command read lies in the range of the operand its tag names: VS1 the
  // first source (gather: the s-element source), VS2 the second source or
  // the index vector, VD the destination (tail or scatter merge read).
  function automatic logic in_operand(input cmd_ranges_t ranges, input opnd_e opnd,
                                      input logic [RegAddrW-1:0] addr);
    logic hit;
    unique case (opnd)
      OPND_VS1: hit = in_range(ranges.vs1, addr);
      OPND_VS2: hit = in_range(ranges.vs2, addr);
      OPND_VD:  hit = in_range(ranges.vd, addr);
      default:  hit = 1'b0;
    endcase
    return hit;
  endfunction

  // Command reads and write-queue writes against the running commands.
  logic cmd_read_outside;
  logic wq_write_outside;
  logic wq_write_foreign;
  logic cmd_read_grant;
  logic wq_write_grant;

  assign cmd_read_grant = arb_src_grant[SRC_CMD] || arb_src_grant[SRC_GS];
  assign wq_write_grant = arb_src_grant[SRC_WQ] && wq_sched_write_valid;

  always_comb begin
    cmd_read_outside = 1'b0;
    wq_write_outside = 1'b0;
    wq_write_foreign = 1'b0;
    for (int chan = 0; chan < CHANNELS; chan++) begin
      if (cmd_read_grant && (32'(grant_chan) == chan)) begin
        cmd_read_outside = !sched_chk_active[chan] ||
            !in_operand(sched_chk_ranges[chan], grant_opnd, grant_addr);
      end
      if (wq_write_grant && (32'(wq_sched_write_chan) == chan)) begin
        wq_write_outside = !sched_chk_active[chan] ||
            !in_range(sched_chk_ranges[chan].vd, grant_addr);
      end
      if (wq_write_grant && (32'(wq_sched_write_chan) != chan) && sched_chk_active[chan] && in_any(
              sched_chk_ranges[chan], grant_addr
          )) begin
        wq_write_foreign = 1'b1;
      end
    end
  end

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (reset_active) $onehot0(arb_src_grant));

  a_grant_matches_port :
  assert property (@(posedge clk_i) disable iff (reset_active) grant_valid == (|arb_src_grant));

  a_cmd_read_in_own_range :
  assert property (@(posedge clk_i) disable iff (reset_active) !cmd_read_outside);

  a_wq_write_in_own_vd :
  assert property (@(posedge clk_i) disable iff (reset_active) !wq_write_outside);

  a_wq_write_not_in_other_channel :
  assert property (@(posedge clk_i) disable iff (reset_active) !wq_write_foreign);

  // Start decision within StartBound cycles of a command reaching its FIFO
  // head, when no other channel competes for the start check and no command
  // runs that it could conflict with. Every cycle whose decision a dirty head
  // cancelled (the pick of its own dirty head, or a cancelled check) adds one
  // cycle to the bound; a cancelled check is not a decision.
  localparam int unsigned StartBound = 3;

  logic [CHANNELS-1:0] start_pending;
  logic [CHANNELS-1:0] start_alone;
  logic [CHANNELS-1:0] start_decided;
  logic [CHANNELS-1:0] start_cancelled;
  logic [         3:0] start_wait_q    [CHANNELS];
  logic [         3:0] start_lost_q    [CHANNELS];

  always_comb begin
    for (int chan = 0; chan < CHANNELS; chan++) begin
      start_pending[chan] = init_done && fifo_sched_head_valid[chan] &&
          ((sched_fe_status[chan].state == CH_IDLE) || (sched_fe_status[chan].state == CH_WAITING));
    end
    for (int chan = 0; chan < CHANNELS; chan++) begin
      start_alone[chan] = start_pending[chan] && ((start_pending & ~(CHANNELS'(1) << chan)) == '0) &&
          (sched_chk_active == '0);
      start_decided[chan] = sched_chk_valid && (32'(sched_chk_chan) == chan) && !chk_sched_cancel;
      start_cancelled[chan] = fifo_sched_head_dirty[chan] ||
          (sched_chk_valid && (32'(sched_chk_chan) == chan) && chk_sched_cancel);
    end
  end

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_start_bound
    always_ff @(posedge clk_i or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        start_wait_q[chan] <= '0;
        start_lost_q[chan] <= '0;
      end else if (start_alone[chan] && !start_decided[chan] && (start_wait_q[chan] != '1)) begin
        start_wait_q[chan] <= start_wait_q[chan] + 4'd1;
        if (start_cancelled[chan] && (start_lost_q[chan] != '1)) begin
          start_lost_q[chan] <= start_lost_q[chan] + 4'd1;
        end
      end else if (!start_alone[chan] || start_decided[chan]) begin
        start_wait_q[chan] <= '0;
        start_lost_q[chan] <= '0;
      end
    end

    a_start_decision_bound :
    assert property (@(posedge clk_i) disable iff (reset_active)
        5'(start_wait_q[chan]) <= 5'(StartBound) + 5'(start_lost_q[chan]));
  end

  // Consecutive cycles a requester has waited; a request may be withdrawn
  // (a bus access abandoned by CYC), which restarts the count.
  logic [7:0] scrub_wait_q;
  logic [7:0] bus_wait_q;
  logic       scrub_waiting;
  logic       bus_waiting;

  assign scrub_waiting = scrub_due && !arb_src_grant[SRC_SCRUB];
  assign bus_waiting   = init_done && bus_arb_valid && !arb_src_grant[SRC_BUS];

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scrub_wait_q <= '0;
      bus_wait_q   <= '0;
    end else begin
      scrub_wait_q <= scrub_waiting ? scrub_wait_q + 8'd1 : '0;
      bus_wait_q   <= bus_waiting ? bus_wait_q + 8'd1 : '0;
    end
  end

  a_scrub_bound :
  assert property (@(posedge clk_i) disable iff (reset_active) scrub_wait_q <= 8'(ScrubBound));

  a_bus_bound :
  assert property (@(posedge clk_i) disable iff (reset_active) bus_wait_q <= 8'(BusBound));

  // The bus bound's premise: nothing refills the write queue while the bus
  // waits, so in one wait it is granted at most WqDepth times and then asks
  // for nothing (twins of p_bus_wait_wq_writes and p_bus_wait_wq_drained).
  logic [7:0] bus_wait_wq_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      bus_wait_wq_q <= '0;
    end else if (!bus_waiting) begin
      bus_wait_wq_q <= '0;
    end else if (arb_src_grant[SRC_WQ] && (bus_wait_wq_q != '1)) begin
      bus_wait_wq_q <= bus_wait_wq_q + 8'd1;
    end
  end

  a_bus_wait_wq_writes :
  assert property (@(posedge clk_i) disable iff (reset_active) bus_wait_wq_q <= 8'(WqDepth));

  a_bus_wait_wq_drained :
  assert property (@(posedge clk_i) disable iff (reset_active)
      init_done && bus_arb_valid && (bus_wait_wq_q == 8'(WqDepth)) |-> !wq_arb_valid);

  a_zeroize_first :
  assert property (@(posedge clk_i) disable iff (reset_active)
      !init_done |-> !(arb_src_grant[SRC_CMD] || arb_src_grant[SRC_GS] || arb_src_grant[SRC_BUS] ||
                       arb_src_grant[SRC_WQ]));

  c_scrub_waits :
  cover property (@(posedge clk_i) disable iff (reset_active) scrub_waiting);

  c_bus_waits :
  cover property (@(posedge clk_i) disable iff (reset_active) bus_waiting);

  // A slice switch between channels, seen from the sequencer's current slice.
  logic             seq_obs_valid_q;
  logic [ChanW-1:0] seq_obs_chan_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      seq_obs_valid_q <= 1'b0;
      seq_obs_chan_q  <= '0;
    end else begin
      seq_obs_valid_q <= seq_obs_valid;
      seq_obs_chan_q  <= seq_obs_chan;
    end
  end

  c_seq_switch_top :
  cover property (@(posedge clk_i) disable iff (reset_active)
      seq_obs_valid && seq_obs_valid_q && (seq_obs_chan != seq_obs_chan_q));

endmodule

bind iron_vector iron_vector_checker #(
    .CHANNELS(CHANNELS)
) u_iron_vector_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .rst_sync_n           (rst_sync_n),
    .arb_src_grant        (arb_src_grant),
    .bus_arb_valid        (src_arb_valid[SRC_BUS]),
    .wq_arb_valid         (src_arb_valid[SRC_WQ]),
    .scrub_due            (scrub_due),
    .init_done            (init_done),
    .grant_valid          (arb_pool_grant.valid),
    .grant_addr           (arb_pool_grant.addr),
    .grant_chan           (arb_pool_grant.tag.chan),
    .grant_opnd           (arb_pool_grant.tag.opnd),
    .seq_obs_valid        (seq_obs_valid),
    .seq_obs_chan         (seq_obs_chan),
    .wq_sched_write_valid (wq_sched_write_valid),
    .wq_sched_write_chan  (wq_sched_write_chan),
    .sched_chk_active     (sched_chk_active),
    .sched_chk_ranges     (sched_chk_ranges),
    .fifo_sched_head_valid(fifo_sched_head_valid),
    .sched_fe_status      (sched_fe_status),
    .sched_chk_valid      (sched_chk_valid),
    .sched_chk_chan       (sched_chk_chan),
    .fifo_sched_head_dirty(fifo_sched_head_dirty),
    .chk_sched_cancel     (chk_sched_cancel)
);
