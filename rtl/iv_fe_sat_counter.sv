// Saturating event counter of the front end's status registers: it adds
// step_i each cycle and holds at all ones instead of wrapping, so a long
// mission never shows software a small count after many events. Every sum
// is formed from the count flops alone and the step only selects one, so no
// input pulse reaches a carry chain and an event still counts the same cycle.
module iv_fe_sat_counter #(
    parameter int unsigned WIDTH    = 32,
    parameter int unsigned STEP_W   = 1,
    // Largest step the source can give; only steps 0 to STEP_MAX get a sum.
    parameter int unsigned STEP_MAX = (1 << STEP_W) - 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic [STEP_W-1:0] step_i,
    output logic [ WIDTH-1:0] count_o
);

  localparam int unsigned StepCodes = 1 << STEP_W;

  if (STEP_MAX < 1 || STEP_MAX >= StepCodes) begin : gen_bad_step_max
    $error("iv_fe_sat_counter: STEP_MAX must be 1 to 2**STEP_W - 1");
  end

  logic [WIDTH-1:0] count_q;
  logic [WIDTH-1:0] count_stepped[StepCodes];
  logic             count_en;

  // Saturated count_q + step for every step value, ahead of the step's
  // arrival. Codes past STEP_MAX never come and hold the count.
  for (genvar step = 0; step < StepCodes; step++) begin : gen_step_sum
    if (step <= STEP_MAX) begin : gen_sum
      logic [WIDTH:0] step_sum;

      assign step_sum = {1'b0, count_q} + (WIDTH + 1)'(step);
      assign count_stepped[step] = step_sum[WIDTH] ? '1 : step_sum[WIDTH-1:0];
    end else begin : gen_hold
      assign count_stepped[step] = count_q;
    end
  end

  assign count_en = (step_i != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_stepped[step_i];
    end
  end

  assign count_o = count_q;

endmodule
