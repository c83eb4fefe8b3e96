// Gate-level bench top of sram_edac: the routed netlist (default parameters,
// none to override) and the tests' asynchronous SRAM model, with the ports and
// instance names of the RTL bench so the tests' environment drives it as is.
module sram_edac_gl_bench #(
    parameter  int unsigned ADDR_W   = 19,
    parameter  int unsigned BANKS    = 2,
    parameter  int unsigned MODEL_W  = 12,
    localparam int unsigned MemAddrW = ADDR_W + 2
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

  // Named after the controller's pins, which the netlist connects by name.
  logic [ADDR_W-1:0] sram_addr_o;
  logic [ BANKS-1:0] sram_ce_n_o;
  logic              sram_oe_n_o;
  logic              sram_we_n_o;
  logic [      31:0] sram_dq_o;
  logic              sram_dq_oe_o;
  logic [      31:0] sram_dq_i;
  logic [       6:0] sram_cb_o;
  logic              sram_cb_oe_o;
  logic [       6:0] sram_cb_i;
  logic [ADDR_W-1:0] pin_addr;
  logic [ BANKS-1:0] pin_ce_n;
  logic              pin_oe_n;
  logic              pin_we_n;
  logic [      31:0] pin_dq;
  logic              pin_dq_oe;
  logic [       6:0] pin_cb;
  logic              pin_cb_oe;
  logic [      31:0] sram_ctrl_dq;
  logic [       6:0] sram_ctrl_cb;
  logic              sram_drive;

  // The pad reads back the controller's data while it drives, the SRAM's
  // while oe_n is low; undriven pads float high (pull-ups).
  assign sram_dq_i = sram_dq_oe_o ? sram_dq_o : (sram_drive ? sram_ctrl_dq : '1);
  assign sram_cb_i = sram_cb_oe_o ? sram_cb_o : (sram_drive ? sram_ctrl_cb : '1);

  sram_edac u_dut (.*);

  // The netlist has no delays: its pin flops change in the same time step as
  // the clock edge. The pins reach the SRAM model 1 ns later, as through pads
  // and board, so the model's edge-sampled checks see the settled values of
  // the cycle before, as in the RTL simulation.
  assign #1 pin_addr = sram_addr_o;
  assign #1 pin_ce_n = sram_ce_n_o;
  assign #1 pin_oe_n = sram_oe_n_o;
  assign #1 pin_we_n = sram_we_n_o;
  assign #1 pin_dq = sram_dq_o;
  assign #1 pin_dq_oe = sram_dq_oe_o;
  assign #1 pin_cb = sram_cb_o;
  assign #1 pin_cb_oe = sram_cb_oe_o;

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
      .pin_addr_i       (pin_addr),
      .pin_ce_n_i       (pin_ce_n),
      .pin_oe_n_i       (pin_oe_n),
      .pin_we_n_i       (pin_we_n),
      .pin_dq_i         (pin_dq),
      .pin_dq_oe_i      (pin_dq_oe),
      .pin_cb_i         (pin_cb),
      .pin_cb_oe_i      (pin_cb_oe),
      .sram_dq_o        (sram_ctrl_dq),
      .sram_cb_o        (sram_ctrl_cb),
      .sram_drive_o     (sram_drive),
      .violations_o     (chk_violations_o),
      .violation_kinds_o(chk_violation_kinds_o),
      .pin_writes_o     (chk_pin_writes_o),
      .pin_reads_o      (chk_pin_reads_o)
  );

endmodule
