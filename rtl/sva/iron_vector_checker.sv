// Top-level invariants of the pool port, checked with every unit in place:
// one access per cycle, the starvation bounds, zeroize before any user access.
module iron_vector_checker
  import iv_pkg::*;
(
    input logic              clk_i,
    input logic              rst_sync_n,
    input logic [NumSrc-1:0] arb_src_grant,
    input logic              bus_arb_valid,
    input logic              scrub_due,
    input logic              init_done,
    input logic              port_grant_valid,
    input logic              seq_obs_valid,
    input logic [ ChanW-1:0] seq_obs_chan
);

  localparam int unsigned ScrubBound = 8;
  localparam int unsigned BusBound = 16;

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) $onehot0(arb_src_grant));

  a_grant_matches_port :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) port_grant_valid == (|arb_src_grant));

  // Consecutive cycles a requester has waited; a request may be withdrawn
  // (a bus access abandoned by CYC), which restarts the count.
  logic [7:0] scrub_wait_q;
  logic [7:0] bus_wait_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scrub_wait_q <= '0;
      bus_wait_q   <= '0;
    end else begin
      scrub_wait_q <= (scrub_due && !arb_src_grant[SRC_SCRUB]) ? scrub_wait_q + 8'd1 : '0;
      bus_wait_q   <= (init_done && bus_arb_valid && !arb_src_grant[SRC_BUS]) ? bus_wait_q + 8'd1 : '0;
    end
  end

  a_scrub_bound :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) scrub_wait_q <= 8'(ScrubBound));

  a_bus_bound :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) bus_wait_q <= 8'(BusBound));

  a_zeroize_first :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      !init_done |-> !(arb_src_grant[SRC_CMD] || arb_src_grant[SRC_BUS] || arb_src_grant[SRC_WQ]));

  c_scrub_waits :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
      scrub_due && !arb_src_grant[SRC_SCRUB]);

  // A slice switch between channels, seen from the sequencer's current slice.
  c_seq_switch :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n) seq_obs_valid && $past(
      seq_obs_valid
  ) && seq_obs_chan != $past(
      seq_obs_chan
  ));

  c_bus_waits :
  cover property (@(posedge clk_i) disable iff (!rst_sync_n)
      bus_arb_valid && !arb_src_grant[SRC_BUS]);

endmodule

bind iron_vector iron_vector_checker u_iron_vector_checker (
    .clk_i           (clk_i),
    .rst_sync_n      (rst_sync_n),
    .arb_src_grant   (arb_src_grant),
    .bus_arb_valid   (src_arb_valid[SRC_BUS]),
    .scrub_due       (scrub_due),
    .init_done       (init_done),
    .port_grant_valid(arb_pool_grant.valid),
    .seq_obs_valid   (seq_obs_valid),
    .seq_obs_chan    (seq_obs_chan)
);
