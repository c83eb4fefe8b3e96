// Gate-level reset check of sram_edac: the routed netlist starts from unknown
// state (no initial values, every flop X), reset is held and released through
// the synchronizer, then every non-data output must be known and the block
// idle: no response, no interrupt, every SRAM pin inactive.
`timescale 1ns / 1ps
module sram_edac_reset_check;

  localparam real HalfPeriodNs = 6.667;  // clk_i at 75 MHz
  localparam int unsigned ResetCycles = 4;  // rst_ni low, clock running
  localparam int unsigned SyncCycles = 2;  // release through the synchronizer
  localparam int unsigned IdleCycles = 2000;  // scrubbing is off after reset
  localparam int unsigned AddrW = 19;  // the netlist's default parameters
  localparam int unsigned Banks = 2;

  logic                    clk;
  logic                    rst_n;
  logic        [     31:0] mem_dat;
  logic                    mem_ack;
  logic                    mem_err;
  logic                    mem_stall;
  logic        [     31:0] reg_dat;
  logic                    reg_ack;
  logic                    reg_err;
  logic                    reg_stall;
  logic        [AddrW-1:0] sram_addr;
  logic        [Banks-1:0] sram_ce_n;
  logic                    sram_oe_n;
  logic                    sram_we_n;
  logic        [     31:0] sram_dq;
  logic                    sram_dq_oe;
  logic        [      6:0] sram_cb;
  logic                    sram_cb_oe;
  logic                    irq_corr;
  logic                    irq_uncorr;
  int unsigned             failures;

  // Bus idle; undriven pads float high (pull-ups).
  sram_edac u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .mem_cyc_i   (1'b0),
      .mem_stb_i   (1'b0),
      .mem_we_i    (1'b0),
      .mem_adr_i   ('0),
      .mem_dat_i   ('0),
      .mem_sel_i   ('0),
      .mem_dat_o   (mem_dat),
      .mem_ack_o   (mem_ack),
      .mem_err_o   (mem_err),
      .mem_stall_o (mem_stall),
      .reg_cyc_i   (1'b0),
      .reg_stb_i   (1'b0),
      .reg_we_i    (1'b0),
      .reg_adr_i   ('0),
      .reg_dat_i   ('0),
      .reg_sel_i   ('0),
      .reg_dat_o   (reg_dat),
      .reg_ack_o   (reg_ack),
      .reg_err_o   (reg_err),
      .reg_stall_o (reg_stall),
      .sram_addr_o (sram_addr),
      .sram_ce_n_o (sram_ce_n),
      .sram_oe_n_o (sram_oe_n),
      .sram_we_n_o (sram_we_n),
      .sram_dq_o   (sram_dq),
      .sram_dq_oe_o(sram_dq_oe),
      .sram_dq_i   ('1),
      .sram_cb_o   (sram_cb),
      .sram_cb_oe_o(sram_cb_oe),
      .sram_cb_i   ('1),
      .irq_corr_o  (irq_corr),
      .irq_uncorr_o(irq_uncorr)
  );

  // Every non-data output, and the value it has while the block is idle.
  logic [AddrW+Banks+11:0] control;
  logic [AddrW+Banks+11:0] control_idle;
  assign control = {
    mem_ack,
    mem_err,
    mem_stall,
    reg_ack,
    reg_err,
    reg_stall,
    irq_corr,
    irq_uncorr,
    sram_addr,
    sram_ce_n,
    sram_oe_n,
    sram_we_n,
    sram_dq_oe,
    sram_cb_oe
  };
  assign control_idle = {8'b0, AddrW'(0), {Banks{1'b1}}, 4'b1100};

  task automatic check_control(input string phase);
    if ((^control) === 1'bx) begin
      failures++;
      $display("FAIL %s: unknown non-data output at %0t: %b", phase, $time, control);
    end else if (control !== control_idle) begin
      failures++;
      $display("FAIL %s: not idle at %0t: %b, idle %b", phase, $time, control, control_idle);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(HalfPeriodNs) clk = ~clk;
  end

  // Checks just before each rising edge; rst_ni changes at falling edges.
  initial begin
    failures = 0;
    rst_n = 1'bx;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_control("in reset");
    end
    rst_n = 1'b1;
    repeat (SyncCycles + 1) @(negedge clk);
    repeat (IdleCycles) begin
      check_control("after reset");
      @(negedge clk);
    end
    if ((^{mem_dat, reg_dat, sram_dq, sram_cb}) === 1'bx) begin
      $display("note: data outputs not all known (not checked): mem_dat_o %h reg_dat_o %h",
               mem_dat, reg_dat);
    end
    if (failures == 0) begin
      $display("RESET CHECK PASS: %0d non-data outputs known and idle for %0d cycles",
               $bits(control), IdleCycles);
    end else begin
      $display("RESET CHECK FAIL: %0d failing cycles", failures);
    end
    $finish;
  end

endmodule
