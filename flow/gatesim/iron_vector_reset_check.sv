// Gate-level reset check of iron_vector: the routed netlist and the SRAM
// macro models start from unknown state (no initial values, every flop X),
// reset is held and released through the synchronizer, then every non-data
// output must be known and the engine idle through zeroize and scrubbing.
`timescale 1ns / 1ps
module iron_vector_reset_check;

  localparam real HalfPeriodNs = 6.667;  // clk_i at 75 MHz
  localparam int unsigned ResetCycles = 4;  // rst_ni low, clock running
  localparam int unsigned SyncCycles = 2;  // release through the synchronizer
  localparam int unsigned IdleCycles = 2000;  // zeroize (NREG = 512) and scrub slots
  localparam int unsigned Channels = 8;  // the netlist's default parameters

  logic                       clk;
  logic                       rst_n;
  logic        [        63:0] wb_dat;
  logic                       wb_ack;
  logic                       wb_err;
  logic                       wb_stall;
  logic        [Channels-1:0] irq;
  logic                       irq_fault;
  int unsigned                failures;

  // Bus idle.
  iron_vector u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .wb_cyc_i   (1'b0),
      .wb_stb_i   (1'b0),
      .wb_we_i    (1'b0),
      .wb_adr_i   ('0),
      .wb_dat_i   ('0),
      .wb_sel_i   ('0),
      .wb_dat_o   (wb_dat),
      .wb_ack_o   (wb_ack),
      .wb_err_o   (wb_err),
      .wb_stall_o (wb_stall),
      .irq_o      (irq),
      .irq_fault_o(irq_fault)
  );

  // Every non-data output; STALL is high in reset and low once the engine
  // is out of it with no request, the rest low throughout.
  logic [Channels+3:0] control;
  assign control = {wb_ack, wb_err, wb_stall, irq, irq_fault};

  task automatic check_control(input string phase, input logic stall_expected);
    logic [Channels+3:0] control_idle;
    control_idle = {2'b00, stall_expected, {Channels{1'b0}}, 1'b0};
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

  // Checks between edges; rst_ni changes at falling edges.
  initial begin
    failures = 0;
    rst_n = 1'bx;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (ResetCycles) begin
      @(negedge clk);
      check_control("in reset", 1'b1);
    end
    rst_n = 1'b1;
    repeat (SyncCycles + 1) @(negedge clk);
    repeat (IdleCycles) begin
      check_control("after reset", 1'b0);
      @(negedge clk);
    end
    if ((^wb_dat) === 1'bx) begin
      $display("note: wb_dat_o not all known (data, not checked): %h", wb_dat);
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
