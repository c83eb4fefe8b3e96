// sram_edac: EDAC controller for an external asynchronous SRAM. Hsiao (39,32)
// SECDED per word, posted write buffer, atomic read-modify-write, scrubber,
// error log, diagnostics and write protection; Wishbone B4 pipelined memory
// and register ports. The pads are outside: every pin is a flop.
module sram_edac
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W     = 19,
    parameter  int unsigned BANKS      = 2,
    parameter  int unsigned WBUF_DEPTH = 2,
    localparam int unsigned MemAddrW   = ADDR_W + 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // Memory port: Wishbone B4 pipelined slave, word address
    input  logic                mem_cyc_i,
    input  logic                mem_stb_i,
    input  logic                mem_we_i,
    input  logic [MemAddrW-1:0] mem_adr_i,
    input  logic [        31:0] mem_dat_i,
    input  logic [         3:0] mem_sel_i,
    output logic [        31:0] mem_dat_o,
    output logic                mem_ack_o,
    output logic                mem_err_o,
    output logic                mem_stall_o,
    // Register port: Wishbone B4 pipelined slave, byte address
    input  logic                reg_cyc_i,
    input  logic                reg_stb_i,
    input  logic                reg_we_i,
    input  logic [         7:0] reg_adr_i,
    input  logic [        31:0] reg_dat_i,
    input  logic [         3:0] reg_sel_i,
    output logic [        31:0] reg_dat_o,
    output logic                reg_ack_o,
    output logic                reg_err_o,
    output logic                reg_stall_o,
    // External SRAM pins
    output logic [  ADDR_W-1:0] sram_addr_o,
    output logic [   BANKS-1:0] sram_ce_n_o,
    output logic                sram_oe_n_o,
    output logic                sram_we_n_o,
    output logic [        31:0] sram_dq_o,
    output logic                sram_dq_oe_o,
    input  logic [        31:0] sram_dq_i,
    output logic [         6:0] sram_cb_o,
    output logic                sram_cb_oe_o,
    input  logic [         6:0] sram_cb_i,
    // Interrupts
    output logic                irq_corr_o,
    output logic                irq_uncorr_o
);

  if (ADDR_W < 10 || ADDR_W > 24) begin : g_bad_addr_w
    $error("sram_edac: ADDR_W must be 10 to 24");
  end
  if (BANKS < 1 || BANKS > 4) begin : g_bad_banks
    $error("sram_edac: BANKS must be 1 to 4");
  end
  if (WBUF_DEPTH < 1 || WBUF_DEPTH > 4) begin : g_bad_wbuf_depth
    $error("sram_edac: WBUF_DEPTH must be 1 to 4");
  end

  logic rst_sync_n;

  iv_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // A second synchronizer of the same reset, used only as a level: the SRAM
  // address, chip-select and data pins are cleared by it at a clock edge,
  // after the strobes have risen on the asynchronous reset.
  logic pin_rst_sync_n;

  iv_reset_sync u_pin_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(pin_rst_sync_n)
  );

  timing_t                  regs_seq_timing;
  ctrl_t                    regs_seq_ctrl;
  diag_cfg_t                regs_seq_diag;
  logic      [        15:0] regs_scrub_interval;
  logic      [MemAddrW-1:0] regs_scrub_start;
  logic      [MemAddrW-1:0] regs_scrub_end;
  logic      [         1:0] regs_mem_wp_en;
  logic      [MemAddrW-1:0] regs_mem_wp0_start;
  logic      [MemAddrW-1:0] regs_mem_wp0_end;
  logic      [MemAddrW-1:0] regs_mem_wp1_start;
  logic      [MemAddrW-1:0] regs_mem_wp1_end;
  logic                     seq_regs_xor_used;
  logic                     seq_regs_ovr_used;
  logic                     seq_regs_err_valid;
  err_info_t                seq_regs_err_info;
  logic      [MemAddrW-1:0] seq_regs_err_addr;
  logic                     seq_regs_cb_valid;
  logic      [  CheckW-1:0] seq_regs_cb_raw;
  logic      [  CheckW-1:0] seq_regs_cb_syndrome;
  logic                     mem_regs_wp_valid;
  logic      [MemAddrW-1:0] mem_regs_wp_addr;
  logic      [MemAddrW-1:0] scrub_regs_next_addr;
  logic      [        31:0] scrub_regs_passes;
  logic                     mem_seq_head_valid;
  req_kind_e                mem_seq_head_kind;
  logic      [MemAddrW-1:0] mem_seq_head_addr;
  logic      [   CodeW-1:0] mem_seq_head_cw;
  logic      [         3:0] mem_seq_head_sel;
  logic      [   SlotW-1:0] mem_seq_head_slot;
  logic                     seq_mem_pop;
  logic                     seq_mem_done;
  logic      [   SlotW-1:0] seq_mem_done_slot;
  logic                     seq_mem_done_err;
  logic      [   DataW-1:0] seq_mem_done_data;
  logic                     scrub_seq_req;
  logic      [MemAddrW-1:0] scrub_seq_addr;
  logic                     seq_scrub_grant;
  logic                     mem_tmr_mismatch;
  logic                     seq_tmr_mismatch;
  logic                     scrub_tmr_mismatch;
  logic                     units_regs_tmr_mismatch;

  sram_edac_regs #(
      .ADDR_W    (ADDR_W),
      .BANKS     (BANKS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_sync_n),
      .reg_cyc_i                (reg_cyc_i),
      .reg_stb_i                (reg_stb_i),
      .reg_we_i                 (reg_we_i),
      .reg_adr_i                (reg_adr_i),
      .reg_dat_i                (reg_dat_i),
      .reg_sel_i                (reg_sel_i),
      .reg_dat_o                (reg_dat_o),
      .reg_ack_o                (reg_ack_o),
      .reg_err_o                (reg_err_o),
      .reg_stall_o              (reg_stall_o),
      .regs_seq_timing_o        (regs_seq_timing),
      .regs_seq_ctrl_o          (regs_seq_ctrl),
      .regs_seq_diag_o          (regs_seq_diag),
      .regs_scrub_interval_o    (regs_scrub_interval),
      .regs_scrub_start_o       (regs_scrub_start),
      .regs_scrub_end_o         (regs_scrub_end),
      .regs_mem_wp_en_o         (regs_mem_wp_en),
      .regs_mem_wp0_start_o     (regs_mem_wp0_start),
      .regs_mem_wp0_end_o       (regs_mem_wp0_end),
      .regs_mem_wp1_start_o     (regs_mem_wp1_start),
      .regs_mem_wp1_end_o       (regs_mem_wp1_end),
      .seq_regs_xor_used_i      (seq_regs_xor_used),
      .seq_regs_ovr_used_i      (seq_regs_ovr_used),
      .seq_regs_err_valid_i     (seq_regs_err_valid),
      .seq_regs_err_info_i      (seq_regs_err_info),
      .seq_regs_err_addr_i      (seq_regs_err_addr),
      .seq_regs_cb_valid_i      (seq_regs_cb_valid),
      .seq_regs_cb_raw_i        (seq_regs_cb_raw),
      .seq_regs_cb_syndrome_i   (seq_regs_cb_syndrome),
      .mem_regs_wp_valid_i      (mem_regs_wp_valid),
      .mem_regs_wp_addr_i       (mem_regs_wp_addr),
      .scrub_regs_next_addr_i   (scrub_regs_next_addr),
      .scrub_regs_passes_i      (scrub_regs_passes),
      .units_regs_tmr_mismatch_i(units_regs_tmr_mismatch),
      .irq_corr_o               (irq_corr_o),
      .irq_uncorr_o             (irq_uncorr_o)
  );

  sram_edac_mem_port #(
      .ADDR_W    (ADDR_W),
      .BANKS     (BANKS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_mem_port (
      .clk_i               (clk_i),
      .rst_ni              (rst_sync_n),
      .mem_cyc_i           (mem_cyc_i),
      .mem_stb_i           (mem_stb_i),
      .mem_we_i            (mem_we_i),
      .mem_adr_i           (mem_adr_i),
      .mem_dat_i           (mem_dat_i),
      .mem_sel_i           (mem_sel_i),
      .mem_dat_o           (mem_dat_o),
      .mem_ack_o           (mem_ack_o),
      .mem_err_o           (mem_err_o),
      .mem_stall_o         (mem_stall_o),
      .regs_mem_wp_en_i    (regs_mem_wp_en),
      .regs_mem_wp0_start_i(regs_mem_wp0_start),
      .regs_mem_wp0_end_i  (regs_mem_wp0_end),
      .regs_mem_wp1_start_i(regs_mem_wp1_start),
      .regs_mem_wp1_end_i  (regs_mem_wp1_end),
      .mem_regs_wp_valid_o (mem_regs_wp_valid),
      .mem_regs_wp_addr_o  (mem_regs_wp_addr),
      .mem_seq_head_valid_o(mem_seq_head_valid),
      .mem_seq_head_kind_o (mem_seq_head_kind),
      .mem_seq_head_addr_o (mem_seq_head_addr),
      .mem_seq_head_cw_o   (mem_seq_head_cw),
      .mem_seq_head_sel_o  (mem_seq_head_sel),
      .mem_seq_head_slot_o (mem_seq_head_slot),
      .seq_mem_pop_i       (seq_mem_pop),
      .seq_mem_done_i      (seq_mem_done),
      .seq_mem_done_slot_i (seq_mem_done_slot),
      .seq_mem_done_err_i  (seq_mem_done_err),
      .seq_mem_done_data_i (seq_mem_done_data),
      .tmr_mismatch_o      (mem_tmr_mismatch)
  );

  sram_edac_scrub #(
      .ADDR_W(ADDR_W),
      .BANKS (BANKS)
  ) u_scrub (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .regs_scrub_en_i       (regs_seq_ctrl.scrub_en),
      .regs_scrub_interval_i (regs_scrub_interval),
      .regs_scrub_start_i    (regs_scrub_start),
      .regs_scrub_end_i      (regs_scrub_end),
      .scrub_seq_req_o       (scrub_seq_req),
      .scrub_seq_addr_o      (scrub_seq_addr),
      .seq_scrub_grant_i     (seq_scrub_grant),
      .scrub_regs_next_addr_o(scrub_regs_next_addr),
      .scrub_regs_passes_o   (scrub_regs_passes),
      .tmr_mismatch_o        (scrub_tmr_mismatch)
  );

  sram_edac_seq #(
      .ADDR_W(ADDR_W),
      .BANKS (BANKS)
  ) u_seq (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .pin_rst_ni            (pin_rst_sync_n),
      .regs_seq_timing_i     (regs_seq_timing),
      .regs_seq_ctrl_i       (regs_seq_ctrl),
      .regs_seq_diag_i       (regs_seq_diag),
      .seq_regs_xor_used_o   (seq_regs_xor_used),
      .seq_regs_ovr_used_o   (seq_regs_ovr_used),
      .mem_seq_head_valid_i  (mem_seq_head_valid),
      .mem_seq_head_kind_i   (mem_seq_head_kind),
      .mem_seq_head_addr_i   (mem_seq_head_addr),
      .mem_seq_head_cw_i     (mem_seq_head_cw),
      .mem_seq_head_sel_i    (mem_seq_head_sel),
      .mem_seq_head_slot_i   (mem_seq_head_slot),
      .seq_mem_pop_o         (seq_mem_pop),
      .seq_mem_done_o        (seq_mem_done),
      .seq_mem_done_slot_o   (seq_mem_done_slot),
      .seq_mem_done_err_o    (seq_mem_done_err),
      .seq_mem_done_data_o   (seq_mem_done_data),
      .scrub_seq_req_i       (scrub_seq_req),
      .scrub_seq_addr_i      (scrub_seq_addr),
      .seq_scrub_grant_o     (seq_scrub_grant),
      .seq_regs_err_valid_o  (seq_regs_err_valid),
      .seq_regs_err_info_o   (seq_regs_err_info),
      .seq_regs_err_addr_o   (seq_regs_err_addr),
      .seq_regs_cb_valid_o   (seq_regs_cb_valid),
      .seq_regs_cb_raw_o     (seq_regs_cb_raw),
      .seq_regs_cb_syndrome_o(seq_regs_cb_syndrome),
      .sram_addr_o           (sram_addr_o),
      .sram_ce_n_o           (sram_ce_n_o),
      .sram_oe_n_o           (sram_oe_n_o),
      .sram_we_n_o           (sram_we_n_o),
      .sram_dq_o             (sram_dq_o),
      .sram_dq_oe_o          (sram_dq_oe_o),
      .sram_dq_i             (sram_dq_i),
      .sram_cb_o             (sram_cb_o),
      .sram_cb_oe_o          (sram_cb_oe_o),
      .sram_cb_i             (sram_cb_i),
      .tmr_mismatch_o        (seq_tmr_mismatch)
  );

  // Any voter disagreement outside the register file is one event for the
  // mismatch counter.
  assign units_regs_tmr_mismatch = mem_tmr_mismatch || seq_tmr_mismatch || scrub_tmr_mismatch;

endmodule
