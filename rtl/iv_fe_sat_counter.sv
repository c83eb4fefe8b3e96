// Saturating event counter of the front end's status registers: it adds
// step_i each cycle and holds at all ones instead of wrapping, so a long
// mission never shows software a small count after many events.
module iv_fe_sat_counter #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STEP_W = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [STEP_W-1:0] step_i,
    output logic [ WIDTH-1:0] count_o
);

  logic [WIDTH-1:0] count_q;
  logic [  WIDTH:0] count_sum;
  logic             count_en;

  assign count_sum = {1'b0, count_q} + (WIDTH + 1)'(step_i);
  assign count_en  = (step_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_sum[WIDTH] ? '1 : count_sum[WIDTH-1:0];
    end
  end

  assign count_o = count_q;

endmodule
