// Formal wrapper of sram_edac_seq, on the pins: the strobes never overlap,
// one chip select, address and chip selects still under a strobe, the drive
// enables only in a write's setup to hold and after the read turnaround (a
// reset counting as a read cut), TA_BANK before a bank change and before
// the first access after reset, write data stable under we_n, the pins
// inactive in reset. Every input is free but the configuration's supported
// values and mapped addresses; both resets come from one source through
// their synchronizers, as in the top.
module sram_edac_seq_formal
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W   = 19,
    parameter  int unsigned BANKS    = 2,
    localparam int unsigned MemAddrW = ADDR_W + 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input timing_t                  regs_seq_timing_i,
    input ctrl_t                    regs_seq_ctrl_i,
    input diag_cfg_t                regs_seq_diag_i,
    input logic                     mem_seq_head_valid_i,
    input req_kind_e                mem_seq_head_kind_i,
    input logic      [MemAddrW-1:0] mem_seq_head_addr_i,
    input logic      [   CodeW-1:0] mem_seq_head_cw_i,
    input logic      [         3:0] mem_seq_head_sel_i,
    input logic      [   SlotW-1:0] mem_seq_head_slot_i,
    input logic                     scrub_seq_req_i,
    input logic      [MemAddrW-1:0] scrub_seq_addr_i,
    input logic      [   DataW-1:0] sram_dq_i,
    input logic      [  CheckW-1:0] sram_cb_i
);

  localparam int unsigned GapW = 5;

  logic                     rst_sync_n;
  logic                     pin_rst_sync_n;
  logic                     xor_used_unused;
  logic                     ovr_used_unused;
  logic                     pop_unused;
  logic                     done_unused;
  logic      [   SlotW-1:0] done_slot_unused;
  logic                     done_err_unused;
  logic      [   DataW-1:0] done_data_unused;
  logic                     grant_unused;
  logic                     err_valid_unused;
  err_info_t                err_info_unused;
  logic      [MemAddrW-1:0] err_addr_unused;
  logic                     cb_valid_unused;
  logic      [  CheckW-1:0] cb_raw_unused;
  logic      [  CheckW-1:0] cb_syndrome_unused;
  logic      [  ADDR_W-1:0] sram_addr;
  logic      [   BANKS-1:0] sram_ce_n;
  logic                     sram_oe_n;
  logic                     sram_we_n;
  logic      [   DataW-1:0] sram_dq;
  logic                     sram_dq_oe;
  logic      [  CheckW-1:0] sram_cb;
  logic                     sram_cb_oe;
  logic                     tmr_mismatch_unused;

  iv_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  iv_reset_sync u_pin_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(pin_rst_sync_n)
  );

  sram_edac_seq #(
      .ADDR_W(ADDR_W),
      .BANKS (BANKS)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .pin_rst_ni            (pin_rst_sync_n),
      .regs_seq_timing_i     (regs_seq_timing_i),
      .regs_seq_ctrl_i       (regs_seq_ctrl_i),
      .regs_seq_diag_i       (regs_seq_diag_i),
      .seq_regs_xor_used_o   (xor_used_unused),
      .seq_regs_ovr_used_o   (ovr_used_unused),
      .mem_seq_head_valid_i  (mem_seq_head_valid_i),
      .mem_seq_head_kind_i   (mem_seq_head_kind_i),
      .mem_seq_head_addr_i   (mem_seq_head_addr_i),
      .mem_seq_head_cw_i     (mem_seq_head_cw_i),
      .mem_seq_head_sel_i    (mem_seq_head_sel_i),
      .mem_seq_head_slot_i   (mem_seq_head_slot_i),
      .seq_mem_pop_o         (pop_unused),
      .seq_mem_done_o        (done_unused),
      .seq_mem_done_slot_o   (done_slot_unused),
      .seq_mem_done_err_o    (done_err_unused),
      .seq_mem_done_data_o   (done_data_unused),
      .scrub_seq_req_i       (scrub_seq_req_i),
      .scrub_seq_addr_i      (scrub_seq_addr_i),
      .seq_scrub_grant_o     (grant_unused),
      .seq_regs_err_valid_o  (err_valid_unused),
      .seq_regs_err_info_o   (err_info_unused),
      .seq_regs_err_addr_o   (err_addr_unused),
      .seq_regs_cb_valid_o   (cb_valid_unused),
      .seq_regs_cb_raw_o     (cb_raw_unused),
      .seq_regs_cb_syndrome_o(cb_syndrome_unused),
      .sram_addr_o           (sram_addr),
      .sram_ce_n_o           (sram_ce_n),
      .sram_oe_n_o           (sram_oe_n),
      .sram_we_n_o           (sram_we_n),
      .sram_dq_o             (sram_dq),
      .sram_dq_oe_o          (sram_dq_oe),
      .sram_dq_i             (sram_dq_i),
      .sram_cb_o             (sram_cb),
      .sram_cb_oe_o          (sram_cb_oe),
      .sram_cb_i             (sram_cb_i),
      .tmr_mismatch_o        (tmr_mismatch_unused)
  );

  // Pins of the cycle before, and the snapshot HOLD of its operation.
  logic              strobe;
  logic [ BANKS-1:0] ce_low;
  logic              strobe_q;
  logic              we_q;
  logic              dq_oe_q;
  logic [ADDR_W-1:0] addr_q;
  logic [ BANKS-1:0] ce_n_q;
  logic [ DataW-1:0] dq_q;
  logic [CheckW-1:0] cb_q;
  logic              hold_zero_q;
  logic              pin_rst_q = 1'b1;

  assign strobe = !sram_oe_n || !sram_we_n;
  assign ce_low = ~sram_ce_n;

  always_ff @(posedge clk_i) begin
    strobe_q    <= strobe;
    we_q        <= !sram_we_n;
    dq_oe_q     <= sram_dq_oe;
    addr_q      <= sram_addr;
    ce_n_q      <= sram_ce_n;
    dq_q        <= sram_dq;
    cb_q        <= sram_cb;
    hold_zero_q <= (dut.seq_state_q.timing.hold == '0);
    pin_rst_q   <= pin_rst_sync_n;
  end

  // A reset's first cycle: it may have cut a read in any strobe cycle, even
  // one it leaves invisible here (the asynchronous reset acts within the
  // step), so it counts as the last cycle of a read strobe with no hold, and
  // as the end of an access on an unknown bank. The reset the proof starts
  // in is one too.
  logic rst_cut;
  assign rst_cut = !pin_rst_sync_n && pin_rst_q;

  // Read turnaround: cycles since oe_n was last low or a reset cut
  // (saturating), the HOLD owed by that read, and whether no write strobe
  // has followed it yet.
  logic [GapW-1:0] since_read_q = '1;
  logic [     2:0] read_hold_q = '0;
  logic            after_read_q = 1'b0;

  always_ff @(posedge clk_i) begin
    if (!sram_oe_n || rst_cut) begin
      since_read_q <= GapW'(1);
      read_hold_q  <= rst_cut ? 3'd0 : dut.seq_state_q.timing.hold;
      after_read_q <= 1'b1;
    end else begin
      if (since_read_q != '1) begin
        since_read_q <= since_read_q + GapW'(1);
      end
      if (!sram_we_n) begin
        after_read_q <= 1'b0;
      end
    end
  end

  // Bank turnaround: the chip select last low (none after a reset cut), the
  // cycles since with every chip select high (saturating; reset cycles
  // count, their chip selects are high from the first clock edge in reset),
  // and the TA_BANK snapshot of the operation the pins show, taken from the
  // next state the pin flops load (in a reset's first cycle the sequencer is
  // already in reset, its chip selects not yet).
  logic [BANKS-1:0] ce_last_q = '0;
  logic [      2:0] ce_quiet_q = '0;
  logic [      2:0] pins_ta_bank_q = '0;
  logic             bank_switch;

  always_ff @(posedge clk_i) begin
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
    pins_ta_bank_q <= dut.seq_state_d.timing.ta_bank;
  end

  // A chip select goes low that is not the last one low (any, after a reset
  // cut); with one bank there is no bank turnaround.
  assign bank_switch = (BANKS > 1) && ((ce_low & ~ce_last_q) != '0);

  // A write's setup to the end of its hold, as the sequencer runs it.
  logic in_write_window;
  assign in_write_window = dut.cur_write && ((dut.seq_state_q.phase == PH_SETUP) ||
      (dut.seq_state_q.phase == PH_STROBE) || (dut.seq_state_q.phase == PH_HOLD));

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Environment: the registers refuse SETUP = 0 and WRWIDTH = 0; the request
  // queue never offers an unmapped word and the scrub range holds mapped
  // words only (sram_edac_mem_port, sram_edac_regs).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume ((regs_seq_timing_i.setup != '0) && (regs_seq_timing_i.wrwidth != '0));
    assume (!mem_seq_head_valid_i || (32'(mem_seq_head_addr_i[MemAddrW-1:ADDR_W]) < BANKS));
    assume (32'(scrub_seq_addr_i[MemAddrW-1:ADDR_W]) < BANKS);
  end

  logic addr_moved;
  logic data_moved;
  assign addr_moved = (sram_addr != addr_q) || (sram_ce_n != ce_n_q);
  assign data_moved = (sram_dq != dq_q) || (sram_cb != cb_q);

  // From the first clock edge on (the address, chip-select and data flops
  // are cleared at the first edge in reset).
  always_comb begin
    if (!start_q) begin
      p_no_oe_we_overlap : assert (sram_oe_n || sram_we_n);
      p_one_chip_select : assert ((ce_low & (ce_low - BANKS'(1))) == '0);
      p_strobe_under_chip_select : assert (!strobe || (ce_low != '0));
      p_no_drive_with_oe : assert (sram_oe_n || (!sram_dq_oe && !sram_cb_oe));
      p_drive_enables_together : assert (sram_dq_oe == sram_cb_oe);
      p_drive_only_in_write : assert (!sram_dq_oe || in_write_window);
      p_drive_after_read_turnaround :
      assert (!sram_dq_oe || !after_read_q || (since_read_q > GapW'(read_hold_q) +
                              GapW'(dut.seq_state_q.timing.ta_rw)));
      p_bank_turnaround : assert (!bank_switch || (ce_quiet_q >= pins_ta_bank_q));
      p_address_still_under_strobe :
      assert (!addr_moved || (!strobe && (!strobe_q || hold_zero_q)));
      p_write_data_under_strobe : assert (sram_we_n || (sram_dq_oe && dq_oe_q && !data_moved));
      // Reset cuts a write's strobe and its drive together (specification,
      // reset in operation).
      p_write_data_held :
      assert (!we_q || hold_zero_q || !pin_rst_sync_n || (sram_dq_oe && !data_moved));
      // Reset: strobes and drive enables inactive at once, the other pins
      // cleared at the first clock edge in reset.
      p_reset_strobes_inactive :
      assert (pin_rst_sync_n || (sram_oe_n && sram_we_n && !sram_dq_oe && !sram_cb_oe));
      p_reset_pins_cleared :
      assert (pin_rst_q ||
              ((sram_addr == '0) && (sram_ce_n == '1) && (sram_dq == '0) && (sram_cb == '0)));
    end
  end

endmodule
