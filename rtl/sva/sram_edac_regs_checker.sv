// Bound checker of sram_edac_regs: every accepted register request is
// answered, ACK or ERR, in the next cycle and no response comes without one;
// the port never stalls; the TMR configuration holds only supported values.
module sram_edac_regs_checker
  import sram_edac_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        reg_cyc_i,
    input logic        reg_stb_i,
    input logic        reg_ack_o,
    input logic        reg_err_o,
    input logic        reg_stall_o,
    input logic [ 2:0] cfg_setup,
    input logic [ 3:0] cfg_wrwidth,
    input logic [15:0] cfg_scrub_interval,
    input logic        irq_corr_o,
    input logic        irq_uncorr_o,
    input logic [ 2:0] irq_status_q,
    input logic [ 2:0] irq_enable_q
);

  logic armed_unused;
  logic checks_off;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  logic bus_accept;
  logic bus_response;

  assign bus_accept   = reg_cyc_i && reg_stb_i && !reg_stall_o;
  assign bus_response = reg_ack_o || reg_err_o;

  a_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off) !(reg_ack_o && reg_err_o));

  a_answer_next_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) bus_accept |=> bus_response);

  a_no_response_without_request :
  assert property (@(posedge clk_i) disable iff (checks_off) bus_response |-> $past(bus_accept));

  a_never_stalls :
  assert property (@(posedge clk_i) disable iff (checks_off) !reg_stall_o);

  // Writes of SETUP = 0, WRWIDTH = 0 or a short interval are refused.
  a_timing_supported :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (cfg_setup != '0) && (cfg_wrwidth != '0));

  a_interval_supported :
  assert property (@(posedge clk_i) disable iff (checks_off)
      cfg_scrub_interval >= ScrubIntervalMin);

  a_irq_corr_flop :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 irq_corr_o == $past(
      irq_status_q[IrqCorr] && irq_enable_q[IrqCorr]
  ));

  a_irq_uncorr_flop :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 irq_uncorr_o == $past(
      |(irq_status_q[2:1] & irq_enable_q[2:1])
  ));

  c_err :
  cover property (@(posedge clk_i) disable iff (checks_off) reg_err_o);

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (checks_off) bus_accept ##1 bus_accept);

endmodule

bind sram_edac_regs sram_edac_regs_checker u_sram_edac_regs_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .reg_cyc_i         (reg_cyc_i),
    .reg_stb_i         (reg_stb_i),
    .reg_ack_o         (reg_ack_o),
    .reg_err_o         (reg_err_o),
    .reg_stall_o       (reg_stall_o),
    .cfg_setup         (cfg_q.timing.setup),
    .cfg_wrwidth       (cfg_q.timing.wrwidth),
    .cfg_scrub_interval(cfg_q.scrub_interval),
    .irq_corr_o        (irq_corr_o),
    .irq_uncorr_o      (irq_uncorr_o),
    .irq_status_q      (irq_status_q),
    .irq_enable_q      (irq_enable_q)
);
