// Fix queue invariants. The checker keeps its own record of every granted
// write per address, so a write-back after a newer write to its address, or
// of a word other than the one read, is caught whatever the queue did.
module iv_fix_queue_checker
  import iv_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input pool_rsp_t                                      pool_fix_rsp_i,
    input pool_grant_t                                    arb_fix_grant_i,
    input logic                                           fix_arb_valid_o,
    input pool_req_t                                      fix_arb_req_o,
    input logic                                           fix_fe_writeback_o,
    input logic                                           fix_fe_drop_o,
    input logic        [FixDepth-1:0]                     entry_valid_q,
    input logic        [FixDepth-1:0][RegAddrW+CodeW-1:0] entry_q
);

  // Reset alias: the properties disable on it rather than on the
  // asynchronous reset net itself.
  logic reset_active;

  logic armed_unused;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(reset_active)
  );

  localparam int unsigned AddrSpace = 1 << RegAddrW;
  // A read's response is visible three cycles after its grant; writes granted
  // in the two cycles between make it stale.
  localparam logic [63:0] StaleWindow = 64'd2;
  localparam logic [63:0] CycleStart = 64'd4;

  logic [        63:0] cycle_q;
  logic [        63:0] last_write_q         [AddrSpace];
  logic                fix_ok_q             [AddrSpace];
  logic [   CodeW-1:0] fix_word_q           [AddrSpace];

  logic                grant_write;
  logic                grant_fix;
  logic                rsp_recent_write;
  logic                rsp_same_cycle_write;
  logic                rsp_correctable;
  logic                rsp_qualifies;
  logic                writeback_legal;
  logic                queued_drop;
  logic                head_hit;
  logic                expect_q;
  logic [RegAddrW-1:0] expect_addr_q;
  logic                expect_found;
  logic                unused_fields;

  assign grant_write = arb_fix_grant_i.valid && arb_fix_grant_i.we;
  assign grant_fix = arb_fix_grant_i.valid && (arb_fix_grant_i.src == SRC_FIX);
  assign rsp_recent_write = (last_write_q[pool_fix_rsp_i.addr] + StaleWindow) >= cycle_q;
  assign rsp_same_cycle_write = grant_write && (arb_fix_grant_i.addr == pool_fix_rsp_i.addr);
  assign rsp_correctable = pool_fix_rsp_i.valid && pool_fix_rsp_i.corrected &&
      !pool_fix_rsp_i.uncorrectable;
  assign rsp_qualifies = rsp_correctable && !rsp_recent_write && !rsp_same_cycle_write;
  assign writeback_legal = fix_ok_q[arb_fix_grant_i.addr] &&
      (arb_fix_grant_i.wdata == fix_word_q[arb_fix_grant_i.addr]);
  assign head_hit = grant_write && (arb_fix_grant_i.addr == fix_arb_req_o.addr);

  always_comb begin
    queued_drop  = 1'b0;
    expect_found = 1'b0;
    for (int unsigned slot = 0; slot < FixDepth; slot++) begin
      if (entry_valid_q[slot] && grant_write && (arb_fix_grant_i.src != SRC_FIX) &&
          (entry_q[slot][RegAddrW+CodeW-1-:RegAddrW] == arb_fix_grant_i.addr)) begin
        queued_drop = 1'b1;
      end
      if (entry_valid_q[slot] && (entry_q[slot][RegAddrW+CodeW-1-:RegAddrW] == expect_addr_q)) begin
        expect_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= CycleStart;
    end else begin
      cycle_q <= cycle_q + 64'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned addr = 0; addr < AddrSpace; addr++) begin
        last_write_q[addr] <= '0;
        fix_ok_q[addr]     <= 1'b0;
      end
    end else begin
      if (grant_write) begin
        last_write_q[arb_fix_grant_i.addr] <= cycle_q;
        fix_ok_q[arb_fix_grant_i.addr]     <= 1'b0;
      end
      if (rsp_qualifies) begin
        fix_ok_q[pool_fix_rsp_i.addr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_qualifies) begin
      fix_word_q[pool_fix_rsp_i.addr] <= pool_fix_rsp_i.codeword;
    end
  end

  // A qualifying response that the queue did not drop for lack of room must
  // be held in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= 1'b0;
    end else begin
      expect_q <= rsp_qualifies && !fix_fe_drop_o;
    end
  end

  always_ff @(posedge clk_i) begin
    expect_addr_q <= pool_fix_rsp_i.addr;
  end

  assign unused_fields = ^{
      pool_fix_rsp_i.src,
      pool_fix_rsp_i.tag,
      pool_fix_rsp_i.data,
      pool_fix_rsp_i.syndrome,
      arb_fix_grant_i.tag
  };

  a_no_stale_writeback :
  assert property (@(posedge clk_i) disable iff (reset_active) grant_fix |-> writeback_legal);

  a_writeback_pulse :
  assert property (@(posedge clk_i) disable iff (reset_active) fix_fe_writeback_o == grant_fix);

  a_grant_needs_valid :
  assert property (@(posedge clk_i) disable iff (reset_active) grant_fix |-> fix_arb_valid_o);

  a_request_is_write :
  assert property (@(posedge clk_i) disable iff (reset_active) fix_arb_valid_o |-> fix_arb_req_o.we);

  // A waiting request only changes when a newer write kills it.
  a_request_stable :
  assert property (@(posedge clk_i) disable iff (reset_active)
      fix_arb_valid_o && !grant_fix && !head_hit |=> fix_arb_valid_o && $stable(
      fix_arb_req_o
  ));

  a_drop_only_full :
  assert property (@(posedge clk_i) disable iff (reset_active)
      fix_fe_drop_o |-> rsp_qualifies && (&entry_valid_q));

  a_enqueued :
  assert property (@(posedge clk_i) disable iff (reset_active) expect_q |-> expect_found);

  a_valid_prefix :
  assert property (@(posedge clk_i) disable iff (reset_active)
      (entry_valid_q & (entry_valid_q + FixDepth'(1))) == '0);

  c_fix_writeback :
  cover property (@(posedge clk_i) disable iff (reset_active) grant_fix);

  c_fix_stale_drop :
  cover property (@(posedge clk_i) disable iff (reset_active)
      (rsp_correctable && (pool_fix_rsp_i.stale || rsp_same_cycle_write)) || queued_drop);

  c_fix_queued_drop :
  cover property (@(posedge clk_i) disable iff (reset_active) queued_drop);

  c_fix_full_drop :
  cover property (@(posedge clk_i) disable iff (reset_active) fix_fe_drop_o);

endmodule

bind iv_fix_queue iv_fix_queue_checker u_iv_fix_queue_checker (.*);
