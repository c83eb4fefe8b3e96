// Bound checker of iv_cmd_store: one push a cycle, none into a busy buffer,
// the buffer written in the two cycles after its push, refill grants one-hot
// to requesters only and never beside a buffer write, high halves first, and
// every response two cycles after its grant.
module iv_cmd_store_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic [CHANNELS-1:0] fe_fifo_push_i,
    input logic [CHANNELS-1:0] fifo_store_push_i,
    input logic [CHANNELS-1:0] fifo_store_rd_req_i,
    input logic [CHANNELS-1:0] fifo_store_rd_hi_i,
    input logic [CHANNELS-1:0] store_fifo_rd_grant_o,
    input logic [CHANNELS-1:0] store_fifo_rsp_valid_o,
    input logic                store_fifo_rsp_hi_o,
    input logic                store_fe_busy_o,
    input logic                buf_write,
    input logic                port_cs,
    input logic                port_we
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

  // Grants of the last two cycles, to match the responses against.
  logic [CHANNELS-1:0] grant_1_q;
  logic [CHANNELS-1:0] grant_2_q;
  logic                grant_hi_1_q;
  logic                grant_hi_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_1_q    <= '0;
      grant_2_q    <= '0;
      grant_hi_1_q <= 1'b0;
      grant_hi_2_q <= 1'b0;
    end else begin
      grant_1_q    <= store_fifo_rd_grant_o;
      grant_2_q    <= grant_1_q;
      grant_hi_1_q <= |(store_fifo_rd_grant_o & fifo_store_rd_hi_i);
      grant_hi_2_q <= grant_hi_1_q;
    end
  end

  a_one_push :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(fe_fifo_push_i));

  a_store_push_is_push :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (fifo_store_push_i & ~fe_fifo_push_i) == '0);

  a_no_store_push_while_busy :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !((|fifo_store_push_i) && store_fe_busy_o));

  a_buffer_written_in_two_cycles :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (|fifo_store_push_i) |=> (buf_write && port_we && store_fe_busy_o) ##1
      (buf_write && port_we && !store_fe_busy_o));

  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(store_fifo_rd_grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (store_fifo_rd_grant_o & ~fifo_store_rd_req_i) == '0);

  a_no_grant_beside_write :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !(buf_write && (|store_fifo_rd_grant_o)));

  a_high_half_first :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (|(fifo_store_rd_req_i & fifo_store_rd_hi_i) && !buf_write) |->
      (|(store_fifo_rd_grant_o & fifo_store_rd_hi_i)));

  a_work_conserving :
  assert property (@(posedge clk_i) disable iff (checks_off) (|fifo_store_rd_req_i) |-> port_cs);

  a_response_two_cycles_after_grant :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (store_fifo_rsp_valid_o == grant_2_q) &&
      (!(|grant_2_q) || (store_fifo_rsp_hi_o == grant_hi_2_q)));

  c_refill_waits_for_push :
  cover property (@(posedge clk_i) disable iff (checks_off) (|fifo_store_rd_req_i) && buf_write);

  c_busy_push_to_head :
  cover property (@(posedge clk_i) disable iff (checks_off) store_fe_busy_o && (|fe_fifo_push_i));

endmodule

bind iv_cmd_store iv_cmd_store_checker #(
    .CHANNELS(CHANNELS)
) u_iv_cmd_store_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .fe_fifo_push_i        (fe_fifo_push_i),
    .fifo_store_push_i     (fifo_store_push_i),
    .fifo_store_rd_req_i   (fifo_store_rd_req_i),
    .fifo_store_rd_hi_i    (fifo_store_rd_hi_i),
    .store_fifo_rd_grant_o (store_fifo_rd_grant_o),
    .store_fifo_rsp_valid_o(store_fifo_rsp_valid_o),
    .store_fifo_rsp_hi_o   (store_fifo_rsp_hi_o),
    .store_fe_busy_o       (store_fe_busy_o),
    .buf_write             (buf_write),
    .port_cs               (port_cs),
    .port_we               (port_we)
);
