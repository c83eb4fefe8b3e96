// Formal wrapper of iv_group_checker's decode: a candidate that passes the
// ILLEGAL and RANGE checks carries the operand ranges of the specification's
// start-check table, and one with a group past the pool is rejected.
module iv_group_checker_decode_formal
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 1,
    parameter int unsigned NREG = 512
) (
    input logic                clk_i,
    input logic                rst_ni,
    input cmd_t                new_head_i,
    input logic                pick_i,
    input logic                win_we_i,
    input logic                win_sel_i,
    input logic [RegAddrW-1:0] win_base_i,
    input logic [RegAddrW-1:0] win_limit_i
);

  localparam int unsigned WideW = 40;

  // Reference ranges from the specification's start-check table: n elements
  // of EW bits fill ceil(n / L) registers, L = 8 (int8) or 4 (int16); an
  // index group of n 16-bit indices ceil(n / 4); a zero count uses none.
  typedef struct packed {
    logic             valid;
    logic [WideW-1:0] head;
    logic [WideW-1:0] tail;
  } ref_range_t;

  typedef struct packed {
    ref_range_t vd;
    ref_range_t vs1;
    ref_range_t vs2;
  } ref_ranges_t;

  function automatic logic [WideW-1:0] regs_for(logic [WideW-1:0] elements, logic ew16);
    return ew16 ? ((elements + WideW'(3)) >> 2) : ((elements + WideW'(7)) >> 3);
  endfunction

  function automatic ref_range_t group(logic [RegAddrW-1:0] head, logic [WideW-1:0] regs);
    ref_range_t range;
    range.valid = (regs != '0);
    range.head  = WideW'(head);
    range.tail  = WideW'(head) + regs - WideW'(1);
    return range;
  endfunction

  function automatic ref_ranges_t ref_decode(cmd_t cmd);
    ref_ranges_t             ranges;
    logic        [WideW-1:0] count_regs;
    logic        [WideW-1:0] index_regs;
    logic        [WideW-1:0] scalar_regs;
    count_regs  = regs_for(WideW'(cmd.count), cmd.ew16);
    index_regs  = (WideW'(cmd.count) + WideW'(3)) >> 2;
    scalar_regs = regs_for(WideW'(cmd.scalar), cmd.ew16);
    ranges      = '0;
    case (cmd.opcode)
      OP_ADD, OP_SUB, OP_MUL, OP_AXPY: begin
        ranges.vd  = group(cmd.vd_head, count_regs);
        ranges.vs1 = group(cmd.vs1_head, count_regs);
        if (!cmd.scalar_form || (cmd.opcode == OP_AXPY)) begin
          ranges.vs2 = group(cmd.vs2_head, count_regs);
        end
      end
      OP_DOT: begin
        ranges.vd  = group(cmd.vd_head, WideW'(1));
        ranges.vs1 = group(cmd.vs1_head, count_regs);
        if (!cmd.scalar_form) begin
          ranges.vs2 = group(cmd.vs2_head, count_regs);
        end
      end
      OP_GATHER: begin
        ranges.vd  = group(cmd.vd_head, count_regs);
        ranges.vs1 = group(cmd.vs1_head, scalar_regs);
        ranges.vs2 = group(cmd.vs2_head, index_regs);
      end
      OP_SCATTER: begin
        ranges.vd  = group(cmd.vd_head, scalar_regs);
        ranges.vs1 = group(cmd.vs1_head, count_regs);
        ranges.vs2 = group(cmd.vs2_head, index_regs);
      end
      default: begin
        ranges = '0;
      end
    endcase
    if (cmd.count == '0) begin
      ranges = '0;
    end
    return ranges;
  endfunction

  cmd_t                        head_q;
  logic                        cand_valid_q;
  logic                        pick;
  chk_verdict_e                verdict;
  err_e                        err;
  logic                        cancel;
  logic                        zero_unused;
  cmd_ranges_t                 obs_ranges_unused   [CHANNELS];
  logic         [CHANNELS-1:0] lock_unused;
  logic         [RegAddrW-1:0] rd_base_unused      [CHANNELS];
  logic         [RegAddrW-1:0] rd_limit_unused     [CHANNELS];
  logic         [RegAddrW-1:0] wr_base_unused      [CHANNELS];
  logic         [RegAddrW-1:0] wr_limit_unused     [CHANNELS];
  logic                        query_hit_unused;
  logic                        tmr_mismatch_unused;
  cmd_t                        heads               [CHANNELS];

  // The head under check is frozen from its pick to its verdict.
  assign pick = pick_i && !cand_valid_q;
  assign heads[0] = head_q;

  iv_group_checker #(
      .CHANNELS(CHANNELS),
      .NREG    (NREG)
  ) dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .fifo_chk_head_i        (heads),
      .fifo_chk_head_dirty_i  ('0),
      .sched_chk_pick_valid_i (pick),
      .sched_chk_pick_onehot_i(CHANNELS'(pick)),
      .sched_chk_valid_i      (cand_valid_q),
      .sched_chk_chan_i       ('0),
      .sched_chk_ecc_err_i    (1'b0),
      .sched_chk_active_i     ('0),
      .sched_chk_reserved_i   ('0),
      .chk_sched_verdict_o    (verdict),
      .chk_sched_err_o        (err),
      .chk_sched_cancel_o     (cancel),
      .chk_sched_zero_o       (zero_unused),
      .chk_obs_ranges_o       (obs_ranges_unused),
      .fe_chk_win_we_i        (win_we_i),
      .fe_chk_win_chan_i      ('0),
      .fe_chk_win_sel_i       (win_sel_i),
      .fe_chk_win_base_i      (win_base_i),
      .fe_chk_win_limit_i     (win_limit_i),
      .fe_chk_lock_set_i      ('0),
      .chk_fe_lock_o          (lock_unused),
      .chk_fe_rd_base_o       (rd_base_unused),
      .chk_fe_rd_limit_o      (rd_limit_unused),
      .chk_fe_wr_base_o       (wr_base_unused),
      .chk_fe_wr_limit_o      (wr_limit_unused),
      .fe_chk_query_addr_i    ('0),
      .chk_fe_query_hit_o     (query_hit_unused),
      .tmr_mismatch_o         (tmr_mismatch_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      head_q       <= '0;
    end else begin
      cand_valid_q <= pick;
      if (!pick && !cand_valid_q) begin
        head_q <= new_head_i;
      end
    end
  end

  // Reference ranges of the candidate, and whether they lie in the pool.
  ref_ranges_t ref_ranges;
  logic        ref_in_pool;
  logic        ref_legal;
  logic        decode_matches;
  cmd_ranges_t cand_ranges;

  function automatic logic range_matches(range_t range_dut, ref_range_t range_ref);
    return (range_dut.valid == range_ref.valid) && (!range_ref.valid ||
        ((WideW'(range_dut.head) == range_ref.head) && (WideW'(range_dut.tail) == range_ref.tail)));
  endfunction

  assign ref_ranges = ref_decode(head_q);
  assign cand_ranges = dut.cand_ranges;
  assign ref_in_pool = (!ref_ranges.vd.valid || (ref_ranges.vd.tail < WideW'(NREG))) &&
      (!ref_ranges.vs1.valid || (ref_ranges.vs1.tail < WideW'(NREG))) &&
      (!ref_ranges.vs2.valid || (ref_ranges.vs2.tail < WideW'(NREG)));
  // Rule 1 of the start checks: listed opcode, reserved fields zero, no
  // scalar form on axpy, gather or scatter.
  assign ref_legal = (head_q.opcode >= OP_ADD) && (head_q.opcode <= OP_SCATTER) &&
      (head_q.rsvd_lo == '0) && (head_q.rsvd_hi == '0) && !(head_q.scalar_form &&
      ((head_q.opcode == OP_AXPY) || (head_q.opcode == OP_GATHER) ||
      (head_q.opcode == OP_SCATTER)));
  assign decode_matches = range_matches(
      cand_ranges.vd, ref_ranges.vd
  ) && range_matches(
      cand_ranges.vs1, ref_ranges.vs1
  ) && range_matches(
      cand_ranges.vs2, ref_ranges.vs2
  );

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

  logic checked;
  assign checked = rst_ni && !start_q && cand_valid_q && !cancel;

  always_comb begin
    if (checked) begin
      p_illegal_rejected : assert (ref_legal || ((verdict == CHK_REJECT) && (err == ERR_ILLEGAL)));
      p_range_rejected :
      assert (!ref_legal || ref_in_pool || ((verdict == CHK_REJECT) && (err == ERR_RANGE)));
      p_decode_matches_spec : assert (!(ref_legal && ref_in_pool) || decode_matches);
    end
  end

endmodule
