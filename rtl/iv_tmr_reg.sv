// Triplicated register with majority vote. Every copy reloads each cycle, from
// d_i when enabled and from the vote otherwise, so a single upset lasts one
// cycle. The keep attributes on the copies and their processes stop synthesis
// from merging the three identical flops into one.
module iv_tmr_reg #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o,
    output logic             mismatch_o
);

  (* keep *)logic [WIDTH-1:0] copy_a_q;
  (* keep *)logic [WIDTH-1:0] copy_b_q;
  (* keep *)logic [WIDTH-1:0] copy_c_q;
  logic [WIDTH-1:0] vote;
  logic [WIDTH-1:0] next_value;

  assign vote = (copy_a_q & copy_b_q) | (copy_b_q & copy_c_q) | (copy_a_q & copy_c_q);
  assign next_value = en_i ? d_i : vote;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_a_q <= RESET_VALUE;
    end else begin
      copy_a_q <= next_value;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_b_q <= RESET_VALUE;
    end else begin
      copy_b_q <= next_value;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_c_q <= RESET_VALUE;
    end else begin
      copy_c_q <= next_value;
    end
  end

  assign q_o = vote;
  assign mismatch_o = (copy_a_q != copy_b_q) || (copy_b_q != copy_c_q);

endmodule
