// Pool invariants: every read answered exactly three cycles after its grant
// with its source, address and tag, and shown in the decode stage a cycle
// before; stale set exactly when a write to the address was granted while the
// read was in flight; consistent ECC flags.
module iv_pool_checker
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512
) (
    input logic        clk_i,
    input logic        rst_ni,
    input pool_grant_t arb_pool_grant_i,
    input pool_rsp_t   pool_rsp_o,
    input logic        pool_dp_valid_dec_o,
    input src_e        pool_dp_src_dec_o,
    input cmd_tag_t    pool_dp_tag_dec_o
);

  logic reset_active;
  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(reset_active)
  );

  localparam int unsigned ReadLatency = 3;

  typedef struct packed {
    logic                valid;
    src_e                src;
    logic [RegAddrW-1:0] addr;
    cmd_tag_t            tag;
    logic                stale;
  } flight_t;

  // Reference of the reads in flight: slot 0 was granted one cycle ago.
  flight_t flight_q[ReadLatency];
  flight_t flight_d[ReadLatency];
  flight_t expected;
  logic    grant_write;
  logic    unused_fields;

  assign grant_write = arb_pool_grant_i.valid && arb_pool_grant_i.we;

  always_comb begin
    flight_d[0].valid = arb_pool_grant_i.valid && !arb_pool_grant_i.we;
    flight_d[0].src   = arb_pool_grant_i.src;
    flight_d[0].addr  = arb_pool_grant_i.addr;
    flight_d[0].tag   = arb_pool_grant_i.tag;
    flight_d[0].stale = 1'b0;
    for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
      flight_d[stage] = flight_q[stage-1];
      if (grant_write && (arb_pool_grant_i.addr == flight_q[stage-1].addr)) begin
        flight_d[stage].stale = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < ReadLatency; stage++) begin
        flight_q[stage] <= '0;
      end
    end else begin
      for (int unsigned stage = 0; stage < ReadLatency; stage++) begin
        flight_q[stage] <= flight_d[stage];
      end
    end
  end

  assign expected = flight_q[ReadLatency-1];
  assign unused_fields = ^{pool_rsp_o.codeword[CheckW-1+DataW:DataW], arb_pool_grant_i.wdata};

  a_grant_in_range :
  assert property (@(posedge clk_i) disable iff (reset_active)
      arb_pool_grant_i.valid |-> (32'(arb_pool_grant_i.addr) < NREG));

  a_read_latency :
  assert property (@(posedge clk_i) disable iff (reset_active) pool_rsp_o.valid == expected.valid);

  // The decode stage holds the read granted two cycles ago.
  a_dec_valid :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_dp_valid_dec_o == flight_q[ReadLatency-2].valid);

  a_dec_info :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_dp_valid_dec_o |-> (pool_dp_src_dec_o == flight_q[ReadLatency-2].src) &&
      (pool_dp_tag_dec_o == flight_q[ReadLatency-2].tag));

  a_response_info :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid |-> (pool_rsp_o.src == expected.src) && (pool_rsp_o.addr == expected.addr) &&
      (pool_rsp_o.tag == expected.tag));

  a_stale :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid |-> pool_rsp_o.stale == expected.stale);

  a_flags_exclusive :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid |-> !(pool_rsp_o.corrected && pool_rsp_o.uncorrectable));

  a_clean_syndrome :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid |-> (pool_rsp_o.syndrome == '0) ==
      !(pool_rsp_o.corrected || pool_rsp_o.uncorrectable));

  a_data_is_codeword :
  assert property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid |-> pool_rsp_o.data == pool_rsp_o.codeword[DataW-1:0]);

  c_pool_stale :
  cover property (@(posedge clk_i) disable iff (reset_active) pool_rsp_o.valid && pool_rsp_o.stale);

  c_pool_corrected :
  cover property (@(posedge clk_i) disable iff (reset_active) pool_rsp_o.valid && pool_rsp_o.corrected);

  c_pool_uncorrectable :
  cover property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid && pool_rsp_o.uncorrectable);

  c_pool_back_to_back :
  cover property (@(posedge clk_i) disable iff (reset_active)
      pool_rsp_o.valid && flight_q[ReadLatency-2].valid && flight_q[0].valid);

endmodule

bind iv_pool iv_pool_checker #(.NREG(NREG)) u_iv_pool_checker (.*);
