// Reset-seen guard of the bound checkers: a checker's assertions run only once
// a clock edge has seen the reset, so random state before the first reset
// (the simulator may clock it at time zero) fires none.
module iv_sva_arm (
    input  logic clk_i,
    input  logic rst_ni,
    // Armed: a clock edge has seen the reset (stays set through later resets)
    output logic armed_o,
    // Checks off: in reset, or not yet armed
    output logic checks_off_o
);

  // The reset loads seen_q asynchronously and the next clock edge with seen_q
  // loaded arms arm_q; sampling rst_ni itself in clocked logic would make it
  // both a synchronous and an asynchronous net for the lint. The wide keys
  // make a random initial value that looks loaded or armed vanishingly rare.
  localparam logic [31:0] SeenKey = 32'hC3A5_5A3C;
  localparam logic [31:0] ArmKey = 32'h5ECA_0A11;

  logic [31:0] seen_q;
  logic [31:0] arm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= SeenKey;
    end else begin
      seen_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seen_q == SeenKey) begin
      arm_q <= ArmKey;
    end
  end

  assign armed_o = (arm_q == ArmKey);
  assign checks_off_o = !rst_ni || !armed_o;

endmodule
