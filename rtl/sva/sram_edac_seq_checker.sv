// Bound checker of sram_edac_seq, on the pins: oe_n and we_n never low
// together, at most one chip select low, address and chip select set up
// before a strobe and stable while it is low, drive enables never with oe_n
// low and only under a chip select, write data stable under we_n, the read
// and bank turnarounds (a reset counting as a cut read on an unknown bank),
// every output known after reset; and the sequencer's own invariants, with
// the twins of its formal proofs.
module sram_edac_seq_checker
  import sram_edac_pkg::*;
#(
    parameter int unsigned ADDR_W = 19,
    parameter int unsigned BANKS  = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    pin_rst_ni,
    input logic       [ADDR_W-1:0] sram_addr_o,
    input logic       [ BANKS-1:0] sram_ce_n_o,
    input logic                    sram_oe_n_o,
    input logic                    sram_we_n_o,
    input logic       [ DataW-1:0] sram_dq_o,
    input logic                    sram_dq_oe_o,
    input logic       [CheckW-1:0] sram_cb_o,
    input logic                    sram_cb_oe_o,
    input seq_phase_e              phase,
    input logic       [       2:0] hold,
    input logic       [       2:0] ta_rw,
    input logic       [       2:0] ta_bank,
    input logic                    cur_write,
    input logic                    mem_seq_head_valid_i,
    input req_kind_e               mem_seq_head_kind_i,
    input logic       [ SlotW-1:0] mem_seq_head_slot_i,
    input logic                    wb_mode,
    input logic                    parked,
    input logic                    wb_req,
    input logic                    scrub_seq_req_i,
    input logic                    seq_mem_pop_o,
    input logic                    seq_scrub_grant_o,
    input logic                    seq_mem_done_o,
    input logic       [ SlotW-1:0] seq_mem_done_slot_o,
    input logic                    decide
);

  logic armed;
  logic checks_off;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed),
      .checks_off_o(checks_off)
  );

  logic strobe;
  logic any_ce;

  assign strobe = !sram_oe_n_o || !sram_we_n_o;
  assign any_ce = !(&sram_ce_n_o);

  a_no_oe_we_overlap :
  assert property (@(posedge clk_i) disable iff (checks_off) sram_oe_n_o || sram_we_n_o);

  a_one_chip_select :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(~sram_ce_n_o));

  a_strobe_under_chip_select :
  assert property (@(posedge clk_i) disable iff (checks_off) strobe |-> any_ce);

  // A strobe's first cycle keeps the address and chip select of the cycle
  // before (setup of at least one cycle), and they hold while it is low.
  a_address_setup_and_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 strobe |-> ($stable(
      sram_addr_o
  ) && $stable(
      sram_ce_n_o
  )));

  // A write strobe rises before the address or chip select move (hold).
  a_address_held_after_strobe :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 $past(
      strobe
  ) |-> ($stable(
      sram_addr_o
  ) && $stable(
      sram_ce_n_o
  )) || !strobe);

  a_no_drive_with_oe :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !((sram_dq_oe_o || sram_cb_oe_o) && !sram_oe_n_o));

  a_drive_enables_together :
  assert property (@(posedge clk_i) disable iff (checks_off) sram_dq_oe_o == sram_cb_oe_o);

  a_drive_under_chip_select :
  assert property (@(posedge clk_i) disable iff (checks_off) sram_dq_oe_o |-> any_ce);

  // Write data is driven from setup, so it is stable through the strobe and
  // while it rises.
  a_write_data_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) !sram_we_n_o |-> sram_dq_oe_o && $past(
      sram_dq_oe_o
  ) && $stable(
      sram_dq_o
  ) && $stable(
      sram_cb_o
  ));

  a_write_data_held :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 $past(
      !sram_we_n_o
  ) |-> sram_dq_oe_o || sram_we_n_o);

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(
      {
        sram_addr_o,
        sram_ce_n_o,
        sram_oe_n_o,
        sram_we_n_o,
        sram_dq_o,
        sram_dq_oe_o,
        sram_cb_o,
        sram_cb_oe_o
      }
  ));

  a_phase_legal :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (phase == PH_IDLE) || (phase == PH_GAP) || (phase == PH_SETUP) || (phase == PH_STROBE) ||
      (phase == PH_HOLD) || (phase == PH_MERGE));

  // Only a write-back parks an operation.
  a_parked_in_write_back :
  assert property (@(posedge clk_i) disable iff (checks_off) parked |-> wb_mode);

  // Queue pops and scrub grants happen only at an operation boundary, one
  // at a time.
  a_take_at_boundary :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (seq_mem_pop_o || seq_scrub_grant_o) |-> decide && !(seq_mem_pop_o && seq_scrub_grant_o));

  c_write_back_parks :
  cover property (@(posedge clk_i) disable iff (checks_off) parked);

  c_read_result :
  cover property (@(posedge clk_i) disable iff (checks_off) seq_mem_done_o);

  c_merge :
  cover property (@(posedge clk_i) disable iff (checks_off) phase == PH_MERGE);

  // ---------------------------------------------------------------------------
  // Twins of the formal properties (sram_edac_seq)
  // ---------------------------------------------------------------------------
  // Existing twins: a_no_oe_we_overlap p_no_oe_we_overlap, a_one_chip_select
  // p_one_chip_select, a_strobe_under_chip_select p_strobe_under_chip_select,
  // a_no_drive_with_oe p_no_drive_with_oe, a_drive_enables_together
  // p_drive_enables_together, a_write_data_stable p_write_data_under_strobe,
  // a_take_at_boundary p_take_at_boundary; a_grant_needs_request (scrubber)
  // p_grant_only_requested; a_no_pop_without_head (memory port)
  // p_pop_only_valid_head.
  localparam int unsigned GapW = 5;
  localparam int unsigned WaitW = 3;
  // Boundaries a waiting queue head can be passed over at (formal proof).
  localparam int unsigned WaitBound = 6;

  // A reset's first cycle may have cut a read in any strobe cycle (its
  // first one leaves oe_n high at every clock edge), so it counts as the
  // last cycle of a read strobe with no hold, and as the end of an access on
  // an unknown bank. The turnaround trackers survive reset: the reset-seen
  // guard starts them as after such a cut, and the pin reset level, asserted
  // with rst_ni, marks the later cuts.
  logic pin_rst_q;
  logic rst_cut;

  assign rst_cut = !pin_rst_ni && pin_rst_q;

  // Cycles since oe_n was last low or a reset cut (saturating), the HOLD
  // owed by that read, and whether no write strobe has followed it.
  logic [GapW-1:0] since_read_q;
  logic [     2:0] read_hold_q;
  logic            after_read_q;

  always_ff @(posedge clk_i) begin
    if (!armed) begin
      pin_rst_q    <= 1'b0;
      since_read_q <= GapW'(1);
      read_hold_q  <= '0;
      after_read_q <= 1'b1;
    end else begin
      pin_rst_q <= pin_rst_ni;
      if (!sram_oe_n_o || rst_cut) begin
        since_read_q <= GapW'(1);
        read_hold_q  <= rst_cut ? 3'd0 : hold;
        after_read_q <= 1'b1;
      end else begin
        if (since_read_q != '1) begin
          since_read_q <= since_read_q + GapW'(1);
        end
        if (!sram_we_n_o) begin
          after_read_q <= 1'b0;
        end
      end
    end
  end

  // The chip select last low (none after a reset cut) and the cycles since
  // with every chip select high (saturating; the reset cycles count, their
  // chip selects are high from the first clock edge in reset).
  logic [BANKS-1:0] ce_low;
  logic [BANKS-1:0] ce_last_q;
  logic [      2:0] ce_quiet_q;
  logic             bank_switch;

  assign ce_low = ~sram_ce_n_o;

  always_ff @(posedge clk_i) begin
    if (!armed) begin
      ce_last_q  <= '0;
      ce_quiet_q <= '0;
    end else begin
      if (rst_cut) begin
        ce_last_q <= '0;
      end else if (ce_low != '0) begin
        ce_last_q <= ce_low;
      end
      if (ce_low != '0) begin
        ce_quiet_q <= '0;
      end else if (ce_quiet_q != '1) begin
        ce_quiet_q <= ce_quiet_q + 3'd1;
      end
    end
  end

  // A chip select goes low that is not the last one low (any, after a reset
  // cut); with one bank there is no bank turnaround.
  assign bank_switch = (BANKS > 1) && ((ce_low & ~ce_last_q) != '0);

  // The last operation taken was a scrub read, with no queue pop and no idle
  // cycle since; boundaries the present queue head has waited through.
  logic             idle;
  logic             scrub_last_q;
  logic [WaitW-1:0] head_wait_q;

  assign idle = (phase == PH_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_last_q <= 1'b0;
      head_wait_q  <= '0;
    end else begin
      if (seq_scrub_grant_o) begin
        scrub_last_q <= 1'b1;
      end else if (seq_mem_pop_o || idle) begin
        scrub_last_q <= 1'b0;
      end
      if (!mem_seq_head_valid_i || seq_mem_pop_o) begin
        head_wait_q <= '0;
      end else if (decide && (head_wait_q != '1)) begin
        head_wait_q <= head_wait_q + WaitW'(1);
      end
    end
  end

  // Popped reads and read-modify-writes without a result, oldest first.
  localparam int unsigned PendingMax = 2;
  localparam int unsigned PendingW = 2;

  logic [   SlotW-1:0] pending_slot_q[PendingMax+1];
  logic [PendingW-1:0] pending_q;
  logic                pending_push;

  assign pending_push = seq_mem_pop_o && (mem_seq_head_kind_i != REQ_WRITE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      for (int entry = 0; entry <= PendingMax; entry++) begin
        pending_slot_q[entry] <= '0;
      end
    end else begin
      if (pending_q != '1) begin
        pending_q <= pending_q + PendingW'(pending_push) -
            PendingW'(seq_mem_done_o && (pending_q != '0));
      end
      for (int entry = 0; entry <= PendingMax; entry++) begin
        if (seq_mem_done_o) begin
          if (entry < PendingMax) begin
            pending_slot_q[entry] <= pending_slot_q[entry+1];
          end
          if (pending_push && (PendingW'(entry + 1) == pending_q)) begin
            pending_slot_q[entry] <= mem_seq_head_slot_i;
          end
        end else if (pending_push && (PendingW'(entry) == pending_q)) begin
          pending_slot_q[entry] <= mem_seq_head_slot_i;
        end
      end
    end
  end

  // Twin of p_drive_only_in_write.
  a_drive_only_in_write :
  assert property (@(posedge clk_i) disable iff (checks_off)
      sram_dq_oe_o |-> cur_write && ((phase == PH_SETUP) || (phase == PH_STROBE) ||
      (phase == PH_HOLD)));

  // Twin of p_drive_after_read_turnaround: the first write after a read,
  // or after a reset, drives only after the read's HOLD (none for a read
  // cut by reset) and the write's TA_RW.
  a_drive_after_read_turnaround :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (sram_dq_oe_o && after_read_q) |-> (since_read_q > (GapW'(read_hold_q) + GapW'(ta_rw))));

  // Twin of p_bank_turnaround: a chip select on another bank than the last
  // one low, or with more than one bank the first after a reset, follows at
  // least the running operation's TA_BANK cycles with every chip select high.
  a_bank_turnaround :
  assert property (@(posedge clk_i) disable iff (checks_off)
      bank_switch |-> (ce_quiet_q >= ta_bank));

  // Twin of p_address_still_under_strobe: address and chip selects move only
  // with both strobes high, and not at the rising edge of a strobe unless
  // its operation has HOLD = 0.
  a_address_still_under_strobe :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 (!$stable(
      sram_addr_o
  ) || !$stable(
      sram_ce_n_o
  )) |-> !strobe && (!$past(
      strobe
  ) || ($past(
      hold
  ) == '0)));

  // Twin of p_write_data_held: write data stays driven and stable for a
  // HOLD of at least one.
  a_write_data_held_to_hold :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 ($past(
      !sram_we_n_o
  ) && ($past(
      hold
  ) != '0)) |-> sram_dq_oe_o && $stable(
      sram_dq_o
  ) && $stable(
      sram_cb_o
  ));

  // Twins of p_reset_strobes_inactive and p_reset_pins_cleared: checked in
  // reset, once a clock edge has seen it. The pin reset level is the same
  // reset through its own synchronizer (rst_ni is an asynchronous reset only).
  a_reset_strobes_inactive :
  assert property (@(posedge clk_i) disable iff (!armed)
      !pin_rst_ni |-> sram_oe_n_o && sram_we_n_o && !sram_dq_oe_o && !sram_cb_oe_o);

  a_reset_pins_cleared :
  assert property (@(posedge clk_i) disable iff (!armed) ##1 $past(
      !pin_rst_ni
  ) |-> (sram_addr_o == '0) && (&sram_ce_n_o) && (sram_dq_o == '0) && (sram_cb_o == '0));

  // Twin of p_scrub_yields_to_head.
  a_scrub_yields_to_head :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(seq_scrub_grant_o && scrub_last_q && mem_seq_head_valid_i && !idle));

  // The other side of the priority: with no write-back and nothing parked, a
  // due scrub read is taken at a boundary unless the last operation taken was
  // a scrub read and a queue head waits.
  a_scrub_before_head :
  assert property (@(posedge clk_i) disable iff (checks_off)
      decide && !wb_req && !parked && scrub_seq_req_i &&
      !(scrub_last_q && mem_seq_head_valid_i && !idle) |-> seq_scrub_grant_o);

  // Twin of p_head_wait_bounded.
  a_head_wait_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) head_wait_q < WaitW'(WaitBound));

  // Twins of p_result_in_pop_order and p_results_pending_bounded.
  a_result_in_pop_order :
  assert property (@(posedge clk_i) disable iff (checks_off)
      seq_mem_done_o |-> (pending_q != '0) && (seq_mem_done_slot_o == pending_slot_q[0]));

  a_results_pending_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off) pending_q <= PendingW'(PendingMax));
  // ---------------------------------------------------------------------------
  // End of the twins of the formal properties
  // ---------------------------------------------------------------------------

endmodule

bind sram_edac_seq sram_edac_seq_checker #(
    .ADDR_W(ADDR_W),
    .BANKS (BANKS)
) u_sram_edac_seq_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .pin_rst_ni          (pin_rst_ni),
    .sram_addr_o         (sram_addr_o),
    .sram_ce_n_o         (sram_ce_n_o),
    .sram_oe_n_o         (sram_oe_n_o),
    .sram_we_n_o         (sram_we_n_o),
    .sram_dq_o           (sram_dq_o),
    .sram_dq_oe_o        (sram_dq_oe_o),
    .sram_cb_o           (sram_cb_o),
    .sram_cb_oe_o        (sram_cb_oe_o),
    .phase               (seq_state_q.phase),
    .hold                (seq_state_q.timing.hold),
    .ta_rw               (seq_state_q.timing.ta_rw),
    .ta_bank             (seq_state_q.timing.ta_bank),
    .cur_write           (cur_write),
    .mem_seq_head_valid_i(mem_seq_head_valid_i),
    .mem_seq_head_kind_i (mem_seq_head_kind_i),
    .mem_seq_head_slot_i (mem_seq_head_slot_i),
    .wb_mode             (seq_state_q.wb_mode),
    .parked              (seq_state_q.parked),
    .wb_req              (wb_req),
    .scrub_seq_req_i     (scrub_seq_req_i),
    .seq_mem_pop_o       (seq_mem_pop_o),
    .seq_scrub_grant_o   (seq_scrub_grant_o),
    .seq_mem_done_o      (seq_mem_done_o),
    .seq_mem_done_slot_o (seq_mem_done_slot_o),
    .decide              (decide)
);
