// Formal wrapper of iv_tmr_reg: each cycle any one copy may be forced to any
// value; the vote must equal a fault-free register and the stored copies agree.
module iv_tmr_reg_formal #(
    parameter int unsigned WIDTH = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = 8'hA5
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             en_i,
    input logic [WIDTH-1:0] d_i,
    // Copy forced this cycle: 0 to 2, 3 for none
    input logic [      1:0] fault_copy_i,
    input logic [WIDTH-1:0] fault_value_i
);

  localparam logic [1:0] CopyA = 2'd0;
  localparam logic [1:0] CopyB = 2'd1;
  localparam logic [1:0] CopyC = 2'd2;

  logic [WIDTH-1:0] tmr_q;
  logic             tmr_mismatch;

  iv_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (en_i),
      .d_i       (d_i),
      .q_o       (tmr_q),
      .mismatch_o(tmr_mismatch)
  );

  // The script moves each copy flop's output onto stored_*_q and drives the
  // copy net with forced_*: the upset replaces what the voter and the mismatch
  // logic see for one cycle, the stored value reloads as the design says.
  (* keep *)logic [WIDTH-1:0] stored_a_q;
  (* keep *)logic [WIDTH-1:0] stored_b_q;
  (* keep *)logic [WIDTH-1:0] stored_c_q;
  (* keep *)logic [WIDTH-1:0] forced_a;
  (* keep *)logic [WIDTH-1:0] forced_b;
  (* keep *)logic [WIDTH-1:0] forced_c;

  assign forced_a = (fault_copy_i == CopyA) ? fault_value_i : stored_a_q;
  assign forced_b = (fault_copy_i == CopyB) ? fault_value_i : stored_b_q;
  assign forced_c = (fault_copy_i == CopyC) ? fault_value_i : stored_c_q;

  // Fault-free reference register.
  logic [WIDTH-1:0] ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= RESET_VALUE;
    end else if (en_i) begin
      ref_q <= d_i;
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  logic forced_differs;
  assign forced_differs = (fault_copy_i != 2'd3) && (fault_value_i != ref_q);

  always_comb begin
    if (rst_ni && !start_q) begin
      p_vote_equals_reference : assert (tmr_q == ref_q);
      p_copies_agree :
      assert ((stored_a_q == ref_q) && (stored_b_q == ref_q) && (stored_c_q == ref_q));
      p_mismatch_exact : assert (tmr_mismatch == forced_differs);
    end
  end

endmodule
