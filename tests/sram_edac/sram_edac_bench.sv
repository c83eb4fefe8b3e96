// Bench top of the sram_edac tests: the controller, the asynchronous SRAM
// model on its pins, and the pads between them (the pad reads back the
// controller's data while it drives, the SRAM's while oe_n is low).
module sram_edac_bench #(
    parameter  int unsigned ADDR_W     = 19,
    parameter  int unsigned BANKS      = 2,
    parameter  int unsigned WBUF_DEPTH = 2,
    parameter  int unsigned MODEL_W    = 12,
    localparam int unsigned MemAddrW   = ADDR_W + 2
) (
    input  logic                clk_i,
    input  logic                rst_ni,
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
    output logic                irq_corr_o,
    output logic                irq_uncorr_o,
    // SRAM model controls and status
    input  logic                chk_clr_i,
    input  logic                chk_en_i,
    input  logic                chk_exact_i,
    input  logic [         2:0] chk_setup_i,
    input  logic [         3:0] chk_rdwait_i,
    input  logic [         3:0] chk_wrwidth_i,
    input  logic [         2:0] chk_hold_i,
    input  logic [         2:0] chk_ta_rw_i,
    input  logic [         2:0] chk_ta_bank_i,
    output logic [        31:0] chk_violations_o,
    output logic [        15:0] chk_violation_kinds_o,
    output logic [        31:0] chk_pin_writes_o,
    output logic [        31:0] chk_pin_reads_o
);

  logic [ADDR_W-1:0] sram_addr;
  logic [ BANKS-1:0] sram_ce_n;
  logic              sram_oe_n;
  logic              sram_we_n;
  logic [      31:0] ctrl_sram_dq;
  logic              ctrl_sram_dq_oe;
  logic [       6:0] ctrl_sram_cb;
  logic              ctrl_sram_cb_oe;
  logic [      31:0] sram_ctrl_dq;
  logic [       6:0] sram_ctrl_cb;
  logic              sram_drive;
  logic [      31:0] pad_dq;
  logic [       6:0] pad_cb;

  // Undriven pads float high (pull-ups).
  assign pad_dq = ctrl_sram_dq_oe ? ctrl_sram_dq : (sram_drive ? sram_ctrl_dq : '1);
  assign pad_cb = ctrl_sram_cb_oe ? ctrl_sram_cb : (sram_drive ? sram_ctrl_cb : '1);

  sram_edac #(
      .ADDR_W    (ADDR_W),
      .BANKS     (BANKS),
      .WBUF_DEPTH(WBUF_DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .mem_cyc_i   (mem_cyc_i),
      .mem_stb_i   (mem_stb_i),
      .mem_we_i    (mem_we_i),
      .mem_adr_i   (mem_adr_i),
      .mem_dat_i   (mem_dat_i),
      .mem_sel_i   (mem_sel_i),
      .mem_dat_o   (mem_dat_o),
      .mem_ack_o   (mem_ack_o),
      .mem_err_o   (mem_err_o),
      .mem_stall_o (mem_stall_o),
      .reg_cyc_i   (reg_cyc_i),
      .reg_stb_i   (reg_stb_i),
      .reg_we_i    (reg_we_i),
      .reg_adr_i   (reg_adr_i),
      .reg_dat_i   (reg_dat_i),
      .reg_sel_i   (reg_sel_i),
      .reg_dat_o   (reg_dat_o),
      .reg_ack_o   (reg_ack_o),
      .reg_err_o   (reg_err_o),
      .reg_stall_o (reg_stall_o),
      .sram_addr_o (sram_addr),
      .sram_ce_n_o (sram_ce_n),
      .sram_oe_n_o (sram_oe_n),
      .sram_we_n_o (sram_we_n),
      .sram_dq_o   (ctrl_sram_dq),
      .sram_dq_oe_o(ctrl_sram_dq_oe),
      .sram_dq_i   (pad_dq),
      .sram_cb_o   (ctrl_sram_cb),
      .sram_cb_oe_o(ctrl_sram_cb_oe),
      .sram_cb_i   (pad_cb),
      .irq_corr_o  (irq_corr_o),
      .irq_uncorr_o(irq_uncorr_o)
  );

  sram_async_model #(
      .ADDR_W (ADDR_W),
      .BANKS  (BANKS),
      .MODEL_W(MODEL_W)
  ) u_sram (
      .clk_i            (clk_i),
      .clr_i            (chk_clr_i),
      .chk_en_i         (chk_en_i),
      .chk_exact_i      (chk_exact_i),
      .chk_setup_i      (chk_setup_i),
      .chk_rdwait_i     (chk_rdwait_i),
      .chk_wrwidth_i    (chk_wrwidth_i),
      .chk_hold_i       (chk_hold_i),
      .chk_ta_rw_i      (chk_ta_rw_i),
      .chk_ta_bank_i    (chk_ta_bank_i),
      .pin_addr_i       (sram_addr),
      .pin_ce_n_i       (sram_ce_n),
      .pin_oe_n_i       (sram_oe_n),
      .pin_we_n_i       (sram_we_n),
      .pin_dq_i         (ctrl_sram_dq),
      .pin_dq_oe_i      (ctrl_sram_dq_oe),
      .pin_cb_i         (ctrl_sram_cb),
      .pin_cb_oe_i      (ctrl_sram_cb_oe),
      .sram_dq_o        (sram_ctrl_dq),
      .sram_cb_o        (sram_ctrl_cb),
      .sram_drive_o     (sram_drive),
      .violations_o     (chk_violations_o),
      .violation_kinds_o(chk_violation_kinds_o),
      .pin_writes_o     (chk_pin_writes_o),
      .pin_reads_o      (chk_pin_reads_o)
  );

endmodule
