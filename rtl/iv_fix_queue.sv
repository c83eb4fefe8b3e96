// Correction write-back queue: corrected codewords of correctable reads wait
// here for a port slot. An entry dies as soon as any write to its address is
// granted, so a stale corrected word never overwrites a newer result.
module iv_fix_queue
  import iv_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  pool_rsp_t   pool_fix_rsp_i,
    input  pool_grant_t arb_fix_grant_i,
    output logic        fix_arb_valid_o,
    output pool_req_t   fix_arb_req_o,
    output logic        fix_fe_writeback_o,
    output logic        fix_fe_drop_o
);

  localparam int unsigned SlotW = $clog2(FixDepth);
  localparam int unsigned FillW = $clog2(FixDepth + 1);
  localparam logic [FillW-1:0] FillFull = FillW'(FixDepth);

  typedef struct packed {
    logic [RegAddrW-1:0] addr;
    logic [CodeW-1:0]    codeword;
  } fix_entry_t;

  // Valid entries always form a prefix of the array, so entry 0 is the head
  // and the port request comes straight from its flops.
  fix_entry_t [FixDepth-1:0] entry_q;
  fix_entry_t [FixDepth-1:0] entry_d;
  logic       [FixDepth-1:0] entry_valid_q;
  logic       [FixDepth-1:0] entry_valid_d;
  logic       [FixDepth-1:0] entry_keep;
  logic                      entry_en;
  logic       [   FillW-1:0] keep_count;
  logic       [   SlotW-1:0] fill_slot;
  fix_entry_t                new_entry;

  logic                      grant_write;
  logic                      grant_own;
  logic                      rsp_write_hit;
  logic                      rsp_correctable;
  logic                      fix_enqueue;
  logic                      fix_drop_full;
  logic                      unused_fields;

  assign grant_write = arb_fix_grant_i.valid && arb_fix_grant_i.we;
  assign grant_own   = arb_fix_grant_i.valid && (arb_fix_grant_i.src == SRC_FIX);

  // An entry leaves on its own grant or on any write to its address.
  always_comb begin
    for (int unsigned slot = 0; slot < FixDepth; slot++) begin
      entry_keep[slot] = entry_valid_q[slot] &&
          !(grant_write && (arb_fix_grant_i.addr == entry_q[slot].addr));
    end
    entry_keep[0] = entry_keep[0] && !grant_own;
  end

  // A write granted in the cycle the response is visible is newer than it.
  assign rsp_write_hit = grant_write && (arb_fix_grant_i.addr == pool_fix_rsp_i.addr);
  assign rsp_correctable = pool_fix_rsp_i.valid && pool_fix_rsp_i.corrected &&
      !pool_fix_rsp_i.uncorrectable && !pool_fix_rsp_i.stale && !rsp_write_hit;

  always_comb begin
    keep_count = '0;
    for (int unsigned slot = 0; slot < FixDepth; slot++) begin
      if (entry_keep[slot]) begin
        keep_count = keep_count + FillW'(1);
      end
    end
  end

  // A second entry for an address is harmless: the first write-back is a
  // matching write and removes it.
  assign fix_enqueue = rsp_correctable && (keep_count != FillFull);
  assign fix_drop_full = rsp_correctable && (keep_count == FillFull);

  assign new_entry.addr = pool_fix_rsp_i.addr;
  assign new_entry.codeword = pool_fix_rsp_i.codeword;

  // Compact the surviving entries towards the head and append the new one.
  always_comb begin
    entry_d = entry_q;
    entry_valid_d = '0;
    fill_slot = '0;
    for (int unsigned slot = 0; slot < FixDepth; slot++) begin
      if (entry_keep[slot]) begin
        entry_d[fill_slot]       = entry_q[slot];
        entry_valid_d[fill_slot] = 1'b1;
        fill_slot                = fill_slot + SlotW'(1);
      end
    end
    if (fix_enqueue) begin
      entry_d[fill_slot]       = new_entry;
      entry_valid_d[fill_slot] = 1'b1;
    end
  end

  assign entry_en = (entry_keep != entry_valid_q) || fix_enqueue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (entry_en) begin
      entry_valid_q <= entry_valid_d;
    end
  end

  // Entry contents are qualified by the valid bits and need no reset.
  always_ff @(posedge clk_i) begin
    if (entry_en) begin
      entry_q <= entry_d;
    end
  end

  assign fix_arb_valid_o = entry_valid_q[0];

  always_comb begin
    fix_arb_req_o       = '0;
    fix_arb_req_o.we    = 1'b1;
    fix_arb_req_o.addr  = entry_q[0].addr;
    fix_arb_req_o.wdata = entry_q[0].codeword;
  end

  assign fix_fe_writeback_o = grant_own;
  assign fix_fe_drop_o = fix_drop_full;

  assign unused_fields = ^{
      pool_fix_rsp_i.src,
      pool_fix_rsp_i.tag,
      pool_fix_rsp_i.data,
      pool_fix_rsp_i.syndrome,
      arb_fix_grant_i.wdata,
      arb_fix_grant_i.tag
  };

endmodule
