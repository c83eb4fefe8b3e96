// Pool initialisation: after reset, writes the all-zero codeword (a valid
// Hsiao word) to every register, one per grant, then raises init_done_o and
// holds it until the next reset.
module iv_zeroize
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    output logic      zero_arb_valid_o,
    output pool_req_t zero_arb_req_o,
    input  logic      arb_zero_grant_i,
    output logic      init_done_o
);

  localparam logic [RegAddrW-1:0] LastAddr = RegAddrW'(NREG - 1);

  typedef enum logic {
    ZERO_RUN  = 1'b0,
    ZERO_DONE = 1'b1
  } zero_state_e;

  zero_state_e                state_q;
  zero_state_e                state_d;
  logic                       state_en;
  logic        [RegAddrW-1:0] zero_addr_q;
  logic        [RegAddrW-1:0] zero_addr_d;
  logic                       zero_addr_en;
  logic                       last_granted;

  assign last_granted = arb_zero_grant_i && (zero_addr_q == LastAddr);
  assign state_en = last_granted;
  assign state_d = ZERO_DONE;
  assign zero_addr_en = arb_zero_grant_i && !last_granted;
  assign zero_addr_d = zero_addr_q + RegAddrW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZERO_RUN;
    end else if (state_en) begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_addr_q <= '0;
    end else if (zero_addr_en) begin
      zero_addr_q <= zero_addr_d;
    end
  end

  assign zero_arb_valid_o = (state_q == ZERO_RUN);

  always_comb begin
    zero_arb_req_o      = '0;
    zero_arb_req_o.we   = 1'b1;
    zero_arb_req_o.addr = zero_addr_q;
  end

  assign init_done_o = (state_q == ZERO_DONE);

endmodule
