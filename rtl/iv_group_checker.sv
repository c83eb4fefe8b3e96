// Group checker: decodes every FIFO head into operand ranges and step counts
// in the pick cycle, selects the picked one and holds it in TMR beside the
// scheduler's candidate; in the next cycle applies the start checks in order
// (CMD_ECC, ILLEGAL, RANGE, WINDOW, OVERLAP, hazard against active commands
// and older reservations), and holds each channel's windows and lock bit.
module iv_group_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512
) (
    input logic clk_i,
    input logic rst_ni,
    // Pick: the corrected FIFO heads and the scheduler's start pick (one-hot,
    // zero without a pick), registered as next cycle's candidate
    input cmd_t fifo_chk_head_i[CHANNELS],
    input logic sched_chk_pick_valid_i,
    input logic [CHANNELS-1:0] sched_chk_pick_onehot_i,
    // Candidate under check, registered by the scheduler
    input logic sched_chk_valid_i,
    input logic [ChanW-1:0] sched_chk_chan_i,
    input logic sched_chk_ecc_err_i,
    // Active commands, reservations older than the candidate's, their ranges
    input logic [CHANNELS-1:0] sched_chk_active_i,
    input logic [CHANNELS-1:0] sched_chk_reserved_i,
    input cmd_ranges_t sched_chk_ranges_i[CHANNELS],
    // Verdict
    output chk_verdict_e chk_sched_verdict_o,
    output err_e chk_sched_err_o,
    output cmd_info_t chk_sched_info_o,
    output cmd_ranges_t chk_sched_ranges_o,
    // Channel windows and lock bits
    input logic fe_chk_win_we_i,
    input logic [ChanW-1:0] fe_chk_win_chan_i,
    input logic fe_chk_win_sel_i,
    input logic [RegAddrW-1:0] fe_chk_win_base_i,
    input logic [RegAddrW-1:0] fe_chk_win_limit_i,
    input logic [CHANNELS-1:0] fe_chk_lock_set_i,
    output logic [CHANNELS-1:0] chk_fe_lock_o,
    output logic [RegAddrW-1:0] chk_fe_rd_base_o[CHANNELS],
    output logic [RegAddrW-1:0] chk_fe_rd_limit_o[CHANNELS],
    output logic [RegAddrW-1:0] chk_fe_wr_base_o[CHANNELS],
    output logic [RegAddrW-1:0] chk_fe_wr_limit_o[CHANNELS],
    // Pool window lock query
    input logic [RegAddrW-1:0] fe_chk_query_addr_i,
    output logic chk_fe_query_hit_o,
    output logic tmr_mismatch_o
);

  if ((CHANNELS == 0) || (CHANNELS > MaxChannels)) begin : gen_bad_channels
    $error("iv_group_checker: CHANNELS must be 1 to 8");
  end
  if ((NREG != 256) && (NREG != 512) && (NREG != 1024)) begin : gen_bad_nreg
    $error("iv_group_checker: NREG must be 256, 512 or 1024");
  end

  // Registers per group: an int8 register holds 8 lanes, an int16 register 4,
  // and an index register four unsigned 16-bit indices.
  localparam int unsigned Int8LaneShift = 3;
  localparam int unsigned Int16LaneShift = 2;
  localparam int unsigned IndexLaneShift = 2;
  localparam logic [LaneCntW-1:0] Int8Lanes = LaneCntW'(8);
  localparam logic [LaneCntW-1:0] Int16Lanes = LaneCntW'(4);
  localparam int unsigned TailW = RegAddrW + 1;
  localparam logic [TailW-1:0] TailLimit = TailW'(NREG);
  localparam logic [RegAddrW-1:0] LastReg = RegAddrW'(NREG - 1);
  localparam logic WinSelWrite = 1'b1;

  typedef struct packed {
    logic [RegAddrW-1:0] limit;
    logic [RegAddrW-1:0] base;
  } window_t;

  localparam window_t WindowReset = '{limit: LastReg, base: '0};

  // Everything about the candidate that does not depend on other channels or
  // on the windows: computed from the picked head, registered with it.
  // The tails keep their carry bit and a flag for 2^13 whole registers or
  // more, so the compare against the pool size runs in the check cycle,
  // beside the hazard compares, and not behind the adders.
  typedef struct packed {
    cmd_info_t        info;
    logic             illegal;
    logic             elementwise;
    logic             gather_scatter;
    logic             vd_used;
    logic             vs1_used;
    logic             vs2_used;
    logic             vd_huge;
    logic             vs1_huge;
    logic             vs2_huge;
    logic [TailW-1:0] vd_tail;
    logic [TailW-1:0] vs1_tail;
    logic [TailW-1:0] vs2_tail;
  } cand_dec_t;

  // Inclusive register ranges a and b share a register.
  function automatic logic ranges_overlap(range_t range_a, range_t range_b);
    return range_a.valid && range_b.valid && (range_a.head <= range_b.tail) &&
        (range_b.head <= range_a.tail);
  endfunction

  function automatic logic range_holds(range_t range_in, logic [RegAddrW-1:0] addr);
    return range_in.valid && (range_in.head <= addr) && (addr <= range_in.tail);
  endfunction

  // An unused operand is inside every window.
  function automatic logic range_inside(range_t range_in, window_t window);
    return !range_in.valid || ((range_in.head >= window.base) && (range_in.tail <= window.limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Windows and lock bits (TMR)
  // ---------------------------------------------------------------------------
  window_t chan_rd_window[CHANNELS];
  window_t chan_wr_window[CHANNELS];
  window_t win_write_value;
  logic [CHANNELS-1:0] rd_window_mismatch;
  logic [CHANNELS-1:0] wr_window_mismatch;
  logic [CHANNELS-1:0] lock_mismatch;

  assign win_write_value = '{limit: fe_chk_win_limit_i, base: fe_chk_win_base_i};

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_window
    logic win_chan_sel;
    logic rd_window_en;
    logic wr_window_en;

    // The front end refuses writes to a locked channel's windows; this unit
    // stores whatever it is given.
    assign win_chan_sel = fe_chk_win_we_i && (fe_chk_win_chan_i == ChanW'(chan));
    assign rd_window_en = win_chan_sel && (fe_chk_win_sel_i != WinSelWrite);
    assign wr_window_en = win_chan_sel && (fe_chk_win_sel_i == WinSelWrite);

    iv_tmr_reg #(
        .WIDTH      ($bits(window_t)),
        .RESET_VALUE(WindowReset)
    ) u_rd_window_tmr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (rd_window_en),
        .d_i       (win_write_value),
        .q_o       (chan_rd_window[chan]),
        .mismatch_o(rd_window_mismatch[chan])
    );

    iv_tmr_reg #(
        .WIDTH      ($bits(window_t)),
        .RESET_VALUE(WindowReset)
    ) u_wr_window_tmr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (wr_window_en),
        .d_i       (win_write_value),
        .q_o       (chan_wr_window[chan]),
        .mismatch_o(wr_window_mismatch[chan])
    );

    // The lock bit only ever sets; reset is the one way to clear it.
    iv_tmr_reg #(
        .WIDTH      (1),
        .RESET_VALUE(1'b0)
    ) u_lock_tmr (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (fe_chk_lock_set_i[chan]),
        .d_i       (1'b1),
        .q_o       (chk_fe_lock_o[chan]),
        .mismatch_o(lock_mismatch[chan])
    );

    assign chk_fe_rd_base_o[chan]  = chan_rd_window[chan].base;
    assign chk_fe_rd_limit_o[chan] = chan_rd_window[chan].limit;
    assign chk_fe_wr_base_o[chan]  = chan_wr_window[chan].base;
    assign chk_fe_wr_limit_o[chan] = chan_wr_window[chan].limit;
  end

  // ---------------------------------------------------------------------------
  // Pick cycle: every channel's head is decoded in parallel, beside the
  // scheduler's start pick, and the pick's one-hot selects one decode. The
  // heads leave the FIFOs' correctors combinationally, so the decode is kept
  // to the opcode class and the tail adders, every compare waits for the
  // check cycle, and the select sits behind the adders instead of in front.
  // ---------------------------------------------------------------------------

  // head + regs + partial - 1 modulo 2^14: adding all ones for the -1 turns
  // the three operands into one carry-save row (sum ~(h ^ r), carry h | r)
  // and a single carry chain; the partial bit enters as its carry in, through
  // an extra low bit that is 1 in one operand. Exact for a used operand,
  // whose group holds at least one register.
  function automatic logic [TailW-1:0] group_tail(logic [RegAddrW-1:0] head,
                                                  logic [RegAddrW-1:0] regs, logic partial);
    logic [TailW-1:0] sum_row;
    logic [TailW-1:0] carry_row;
    logic [  TailW:0] total;
    sum_row   = ~({1'b0, head} ^{1'b0, regs});
    carry_row = {(head | regs), 1'b0};
    total     = {sum_row, 1'b1} + {carry_row, partial};
    return TailW'(total >> 1);
  endfunction

  // Decode of one FIFO head into the candidate fields, written once and
  // instantiated per channel.
  function automatic cand_dec_t head_decode(cmd_t head);
    cand_dec_t                dec;
    logic                     count_zero;
    logic                     scalar_zero;
    // n elements at L = 2^shift a register cover ceil(n / L) = q + p
    // registers, q = n >> shift and p set when the low bits are not zero; the
    // tail is then head + q + p - 1, one three-input add with no decrement in
    // front of it.
    logic      [  CountW-1:0] count_whole;
    logic                     count_partial;
    logic      [ ScalarW-1:0] scalar_whole;
    logic                     scalar_partial;
    logic      [  CountW-1:0] index_whole;
    logic                     index_partial;
    logic                     op_elementwise;
    logic                     op_dot;
    logic                     op_gather;
    logic                     op_scatter;
    logic                     op_listed;
    exe_e                     exe;
    logic                     vd_used;
    logic                     vs1_used;
    logic                     vs2_used;
    logic      [ ScalarW-1:0] vd_whole;
    logic      [ ScalarW-1:0] vs1_whole;
    logic      [ ScalarW-1:0] vs2_whole;
    logic                     vd_partial;
    logic                     vs1_partial;
    logic                     vs2_partial;
    logic      [   StepW-1:0] nsteps;
    logic      [LaneCntW-1:0] last_lanes;

    count_zero = (head.count == '0);
    scalar_zero = (head.scalar == '0);
    count_whole = head.ew16 ? (head.count >> Int16LaneShift) : (head.count >> Int8LaneShift);
    count_partial = head.ew16 ? (|head.count[Int16LaneShift-1:0]) :
        (|head.count[Int8LaneShift-1:0]);
    scalar_whole = head.ew16 ? (head.scalar >> Int16LaneShift) : (head.scalar >> Int8LaneShift);
    scalar_partial = head.ew16 ? (|head.scalar[Int16LaneShift-1:0]) :
        (|head.scalar[Int8LaneShift-1:0]);
    index_whole = head.count >> IndexLaneShift;
    index_partial = |head.count[IndexLaneShift-1:0];

    op_elementwise = 1'b0;
    op_dot = 1'b0;
    op_gather = 1'b0;
    op_scatter = 1'b0;
    op_listed = 1'b1;
    exe = EXE_ADD;
    case (head.opcode)
      OP_ADD: begin
        op_elementwise = 1'b1;
        exe = EXE_ADD;
      end
      OP_SUB: begin
        op_elementwise = 1'b1;
        exe = EXE_SUB;
      end
      OP_MUL: begin
        op_elementwise = 1'b1;
        exe = EXE_MUL;
      end
      OP_AXPY: begin
        op_elementwise = 1'b1;
        exe = EXE_AXPY;
      end
      OP_DOT: begin
        op_dot = 1'b1;
        exe = EXE_DOT;
      end
      OP_GATHER: begin
        op_gather = 1'b1;
        exe = EXE_GATHER;
      end
      OP_SCATTER: begin
        op_scatter = 1'b1;
        exe = EXE_SCATTER;
      end
      default: begin
        op_listed = 1'b0;
      end
    endcase

    // Operand lengths per the start-check table: the whole registers and the
    // partial flag of each group, and whether the operand is used at all.
    // Gather reads s source elements and scatter writes s destination
    // elements; s = 0 leaves that operand without a range.
    vd_used = 1'b0;
    vs1_used = 1'b0;
    vs2_used = 1'b0;
    vd_whole = ScalarW'(count_whole);
    vs1_whole = ScalarW'(count_whole);
    vs2_whole = ScalarW'(count_whole);
    vd_partial = count_partial;
    vs1_partial = count_partial;
    vs2_partial = count_partial;
    if (op_elementwise) begin
      vd_used  = 1'b1;
      vs1_used = 1'b1;
      // AXPY has no scalar form; its sf bit is rejected as ILLEGAL.
      vs2_used = !head.scalar_form || (head.opcode == OP_AXPY);
    end else if (op_dot) begin
      // One destination register: no whole register and a partial one.
      vd_used = 1'b1;
      vd_whole = '0;
      vd_partial = 1'b1;
      vs1_used = 1'b1;
      vs2_used = !head.scalar_form;
    end else if (op_gather) begin
      vd_used = 1'b1;
      vs1_used = !scalar_zero;
      vs1_whole = scalar_whole;
      vs1_partial = scalar_partial;
      vs2_used = 1'b1;
      vs2_whole = ScalarW'(index_whole);
      vs2_partial = index_partial;
    end else if (op_scatter) begin
      vd_used = !scalar_zero;
      vd_whole = scalar_whole;
      vd_partial = scalar_partial;
      vs1_used = 1'b1;
      vs2_used = 1'b1;
      vs2_whole = ScalarW'(index_whole);
      vs2_partial = index_partial;
    end
    // A zero count touches no register.
    if (count_zero) begin
      vd_used  = 1'b0;
      vs1_used = 1'b0;
      vs2_used = 1'b0;
    end

    // Steps: destination registers (element-wise, gather) or source registers
    // (dot, scatter); both are ceil(count / L). A count too large for the
    // step field is rejected as RANGE, so the truncation never reaches a unit.
    nsteps = StepW'(count_whole) + StepW'(count_partial);
    if (head.ew16) begin
      last_lanes = (head.count[Int16LaneShift-1:0] == '0) ? Int16Lanes :
          LaneCntW'(head.count[Int16LaneShift-1:0]);
    end else begin
      last_lanes = (head.count[Int8LaneShift-1:0] == '0) ? Int8Lanes :
          LaneCntW'(head.count[Int8LaneShift-1:0]);
    end

    dec.info = '{
        exe: exe,
        ew16: head.ew16,
        scalar_form: head.scalar_form,
        tag: head.tag,
        scalar: head.scalar,
        vd_head: head.vd_head,
        vs1_head: head.vs1_head,
        vs2_head: head.vs2_head,
        nsteps: nsteps,
        last_lanes: last_lanes
    };
    dec.illegal = !op_listed || (head.rsvd_lo != '0) || (head.rsvd_hi != '0) ||
        (head.scalar_form && ((head.opcode == OP_AXPY) || op_gather || op_scatter));
    dec.elementwise = op_elementwise;
    dec.gather_scatter = op_gather || op_scatter;
    dec.vd_used = vd_used;
    dec.vs1_used = vs1_used;
    dec.vs2_used = vs2_used;
    dec.vd_huge = |vd_whole[ScalarW-1:RegAddrW];
    dec.vs1_huge = |vs1_whole[ScalarW-1:RegAddrW];
    dec.vs2_huge = |vs2_whole[ScalarW-1:RegAddrW];
    // Tails: 2^13 whole registers or more are out of range by themselves, so
    // only the low bits enter the 14-bit add, which cannot wrap.
    dec.vd_tail = group_tail(head.vd_head, vd_whole[RegAddrW-1:0], vd_partial);
    dec.vs1_tail = group_tail(head.vs1_head, vs1_whole[RegAddrW-1:0], vs1_partial);
    dec.vs2_tail = group_tail(head.vs2_head, vs2_whole[RegAddrW-1:0], vs2_partial);
    return dec;
  endfunction

  cand_dec_t head_dec[CHANNELS];
  cand_dec_t pick_dec;
  cand_dec_t cand_dec_q;
  logic cand_dec_mismatch;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_head_dec
    assign head_dec[chan] = head_decode(fifo_chk_head_i[chan]);
  end

  // One-hot AND-OR select of the picked channel's decode; zero without a
  // pick, when the register below does not load.
  always_comb begin
    pick_dec = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      pick_dec = pick_dec | (head_dec[chan] & {$bits(cand_dec_t) {sched_chk_pick_onehot_i[chan]}});
    end
  end

  // Loaded with the scheduler's candidate register, so the two always hold
  // the same command.
  iv_tmr_reg #(
      .WIDTH($bits(cand_dec_t))
  ) u_cand_dec_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (sched_chk_pick_valid_i),
      .d_i       (pick_dec),
      .q_o       (cand_dec_q),
      .mismatch_o(cand_dec_mismatch)
  );

  assign tmr_mismatch_o = (|rd_window_mismatch) || (|wr_window_mismatch) || (|lock_mismatch) ||
      cand_dec_mismatch;

  // ---------------------------------------------------------------------------
  // Check cycle: windows, intra-command overlap and hazards on the registered
  // ranges, side by side, then the verdict
  // ---------------------------------------------------------------------------
  cmd_ranges_t cand_ranges;

  assign cand_ranges.vd = '{
          valid: cand_dec_q.vd_used,
          head: cand_dec_q.info.vd_head,
          tail: cand_dec_q.vd_tail[RegAddrW-1:0]
      };
  assign cand_ranges.vs1 = '{
          valid: cand_dec_q.vs1_used,
          head: cand_dec_q.info.vs1_head,
          tail: cand_dec_q.vs1_tail[RegAddrW-1:0]
      };
  assign cand_ranges.vs2 = '{
          valid: cand_dec_q.vs2_used,
          head: cand_dec_q.info.vs2_head,
          tail: cand_dec_q.vs2_tail[RegAddrW-1:0]
      };

  // RANGE: a used group with 2^13 whole registers or more, or a tail at or
  // past NREG (the 14-bit tail cannot wrap).
  logic range_fail;

  assign range_fail = (cand_dec_q.vd_used &&
                       (cand_dec_q.vd_huge || (cand_dec_q.vd_tail >= TailLimit))) ||
      (cand_dec_q.vs1_used && (cand_dec_q.vs1_huge || (cand_dec_q.vs1_tail >= TailLimit))) ||
      (cand_dec_q.vs2_used && (cand_dec_q.vs2_huge || (cand_dec_q.vs2_tail >= TailLimit)));

  assign chk_sched_info_o = cand_dec_q.info;
  assign chk_sched_ranges_o = cand_ranges;

  logic window_fail;
  logic overlap_fail;
  logic hazard_wait;
  window_t cand_rd_window;
  window_t cand_wr_window;
  logic [CHANNELS-1:0] chan_hazard;

  // One-hot select of the candidate channel's windows.
  always_comb begin
    cand_rd_window = '0;
    cand_wr_window = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (sched_chk_chan_i == ChanW'(chan)) begin
        cand_rd_window = chan_rd_window[chan];
        cand_wr_window = chan_wr_window[chan];
      end
    end
  end

  logic vd_in_window;
  logic vs1_in_window;
  logic vs2_in_window;

  assign vd_in_window  = range_inside(cand_ranges.vd, cand_wr_window);
  assign vs1_in_window = range_inside(cand_ranges.vs1, cand_rd_window);
  assign vs2_in_window = range_inside(cand_ranges.vs2, cand_rd_window);
  assign window_fail   = !vd_in_window || !vs1_in_window || !vs2_in_window;

  // Element-wise: vd equals a source (in place) or is disjoint from it.
  // Gather and scatter: vd is disjoint from both. Dot: no rule.
  logic vd_vs1_overlap;
  logic vd_vs2_overlap;
  logic vd_vs1_partial;
  logic vd_vs2_partial;

  assign vd_vs1_overlap = ranges_overlap(cand_ranges.vd, cand_ranges.vs1);
  assign vd_vs2_overlap = ranges_overlap(cand_ranges.vd, cand_ranges.vs2);
  assign vd_vs1_partial = vd_vs1_overlap && (cand_ranges.vd.head != cand_ranges.vs1.head);
  assign vd_vs2_partial = vd_vs2_overlap && (cand_ranges.vd.head != cand_ranges.vs2.head);
  assign overlap_fail = (cand_dec_q.elementwise && (vd_vs1_partial || vd_vs2_partial)) ||
      (cand_dec_q.gather_scatter && (vd_vs1_overlap || vd_vs2_overlap));

  // Read-after-write and write-after-anything against other channels' active
  // commands and older reservations; two sources reading the same registers
  // never conflict. An older reservation counts as if it were running, so a
  // later command cannot overtake a waiting one.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_hazard
    cmd_ranges_t other_ranges;
    logic vs1_reads_other_vd;
    logic vs2_reads_other_vd;
    logic vd_writes_other_vd;
    logic vd_writes_other_vs1;
    logic vd_writes_other_vs2;

    assign other_ranges = sched_chk_ranges_i[chan];
    assign vs1_reads_other_vd = ranges_overlap(cand_ranges.vs1, other_ranges.vd);
    assign vs2_reads_other_vd = ranges_overlap(cand_ranges.vs2, other_ranges.vd);
    assign vd_writes_other_vd = ranges_overlap(cand_ranges.vd, other_ranges.vd);
    assign vd_writes_other_vs1 = ranges_overlap(cand_ranges.vd, other_ranges.vs1);
    assign vd_writes_other_vs2 = ranges_overlap(cand_ranges.vd, other_ranges.vs2);
    assign chan_hazard[chan] = (sched_chk_active_i[chan] || sched_chk_reserved_i[chan]) &&
        (sched_chk_chan_i != ChanW'(chan)) &&
        (vs1_reads_other_vd || vs2_reads_other_vd || vd_writes_other_vd ||
         vd_writes_other_vs1 || vd_writes_other_vs2);
  end

  assign hazard_wait = |chan_hazard;

  always_comb begin
    chk_sched_verdict_o = CHK_WAIT;
    chk_sched_err_o = ERR_NONE;
    if (!sched_chk_valid_i) begin
      chk_sched_verdict_o = CHK_WAIT;
    end else if (sched_chk_ecc_err_i) begin
      chk_sched_verdict_o = CHK_REJECT;
      chk_sched_err_o = ERR_CMD_ECC;
    end else if (cand_dec_q.illegal) begin
      chk_sched_verdict_o = CHK_REJECT;
      chk_sched_err_o = ERR_ILLEGAL;
    end else if (range_fail) begin
      chk_sched_verdict_o = CHK_REJECT;
      chk_sched_err_o = ERR_RANGE;
    end else if (window_fail) begin
      chk_sched_verdict_o = CHK_REJECT;
      chk_sched_err_o = ERR_WINDOW;
    end else if (overlap_fail) begin
      chk_sched_verdict_o = CHK_REJECT;
      chk_sched_err_o = ERR_OVERLAP;
    end else if (hazard_wait) begin
      chk_sched_verdict_o = CHK_WAIT;
    end else begin
      chk_sched_verdict_o = CHK_START;
    end
  end

  // ---------------------------------------------------------------------------
  // Pool window query: is the register in a used range of an active command
  // (a reservation writes nothing yet, so it does not lock the pool window)
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0] chan_query_hit;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_query
    logic vd_holds_addr;
    logic vs1_holds_addr;
    logic vs2_holds_addr;

    assign vd_holds_addr = range_holds(sched_chk_ranges_i[chan].vd, fe_chk_query_addr_i);
    assign vs1_holds_addr = range_holds(sched_chk_ranges_i[chan].vs1, fe_chk_query_addr_i);
    assign vs2_holds_addr = range_holds(sched_chk_ranges_i[chan].vs2, fe_chk_query_addr_i);
    assign chan_query_hit[chan] = sched_chk_active_i[chan] &&
        (vd_holds_addr || vs1_holds_addr || vs2_holds_addr);
  end

  assign chk_fe_query_hit_o = |chan_query_hit;

endmodule
