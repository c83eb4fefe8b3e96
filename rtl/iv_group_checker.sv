// Group checker: decodes every raw FIFO head into operand ranges in the pick
// cycle, registers the picked one beside the scheduler's candidate and every
// head's tails per channel; in the next cycle applies the start checks in
// order (CMD_ECC, ILLEGAL, RANGE, WINDOW, OVERLAP, hazards against active
// commands and older reservations), and holds the windows and lock bits.
module iv_group_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512
) (
    input logic clk_i,
    input logic rst_ni,
    // Pick: the raw FIFO heads, their dirty flags (non-zero syndrome) and the
    // scheduler's start pick (one-hot, zero without a pick)
    input cmd_t fifo_chk_head_i[CHANNELS],
    input logic [CHANNELS-1:0] fifo_chk_head_dirty_i,
    input logic sched_chk_pick_valid_i,
    input logic [CHANNELS-1:0] sched_chk_pick_onehot_i,
    // Candidate under check, registered by the scheduler
    input logic sched_chk_valid_i,
    input logic [ChanW-1:0] sched_chk_chan_i,
    input logic sched_chk_ecc_err_i,
    // Active commands and reservations older than the candidate's
    input logic [CHANNELS-1:0] sched_chk_active_i,
    input logic [CHANNELS-1:0] sched_chk_reserved_i,
    // Verdict; cancel: this cycle's verdict must not be applied
    output chk_verdict_e chk_sched_verdict_o,
    output err_e chk_sched_err_o,
    output logic chk_sched_cancel_o,
    output logic chk_sched_zero_o,
    // Every head's ranges as the hazard compares see them, for observation
    output cmd_ranges_t chk_obs_ranges_o[CHANNELS],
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
  localparam int unsigned TailW = RegAddrW + 1;
  // A tail that passed the range check is below NREG: only these bits are
  // registered.
  localparam int unsigned ShortW = $clog2(NREG);
  localparam logic [TailW-1:0] TailLimit = TailW'(NREG);
  localparam logic [RegAddrW-1:0] LastReg = RegAddrW'(NREG - 1);
  localparam logic WinSelWrite = 1'b1;

  typedef struct packed {
    logic [RegAddrW-1:0] limit;
    logic [RegAddrW-1:0] base;
  } window_t;

  localparam window_t WindowReset = '{limit: LastReg, base: '0};

  // The used flags and tails of a head: what the hazard compares need beyond
  // the raw head fields.
  typedef struct packed {
    logic              vd_used;
    logic              vs1_used;
    logic              vs2_used;
    logic [ShortW-1:0] vd_tail;
    logic [ShortW-1:0] vs1_tail;
    logic [ShortW-1:0] vs2_tail;
  } tails_t;

  // Everything about the candidate that does not depend on other channels or
  // on the windows: computed from the picked head, registered with it.
  typedef struct packed {
    logic                illegal;
    logic                range_fail;      // a used group ends at or past NREG
    logic                zero_count;
    logic                elementwise;
    logic                gather_scatter;
    logic [RegAddrW-1:0] vd_head;
    logic [RegAddrW-1:0] vs1_head;
    logic [RegAddrW-1:0] vs2_head;
    tails_t              tails;
  } cand_dec_t;

  // Plain flops with an even-parity bit: a candidate register found odd
  // cancels its check, and the candidate is picked again.
  typedef struct packed {
    logic      parity;
    cand_dec_t dec;
  } cand_reg_t;

  // Per-channel tails, reloaded every cycle from the head's decode; fresh
  // when that head was clean. Parity as above.
  typedef struct packed {
    logic   parity;
    logic   fresh;
    tails_t tails;
  } tails_reg_t;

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
  // heads are the FIFO head registers' raw bits, with no corrector in front;
  // the decode is kept to the opcode class, the tail adders and the RANGE
  // compare against the pool size, and the select sits behind the adders.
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
    cand_dec_t               dec;
    logic                    count_zero;
    logic                    scalar_zero;
    // n elements at L = 2^shift a register cover ceil(n / L) = q + p
    // registers, q = n >> shift and p set when the low bits are not zero; the
    // tail is then head + q + p - 1, one three-input add with no decrement in
    // front of it.
    logic      [ CountW-1:0] count_whole;
    logic                    count_partial;
    logic      [ScalarW-1:0] scalar_whole;
    logic                    scalar_partial;
    logic      [ CountW-1:0] index_whole;
    logic                    index_partial;
    logic                    op_elementwise;
    logic                    op_dot;
    logic                    op_gather;
    logic                    op_scatter;
    logic                    op_listed;
    logic                    vd_used;
    logic                    vs1_used;
    logic                    vs2_used;
    logic      [ScalarW-1:0] vd_whole;
    logic      [ScalarW-1:0] vs1_whole;
    logic      [ScalarW-1:0] vs2_whole;
    logic                    vd_partial;
    logic                    vs1_partial;
    logic                    vs2_partial;
    logic      [  TailW-1:0] vd_tail;
    logic      [  TailW-1:0] vs1_tail;
    logic      [  TailW-1:0] vs2_tail;
    logic                    unused_tag;

    // The tag plays no part in the checks.
    unused_tag = ^head.tag;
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
    case (head.opcode)
      OP_ADD: begin
        op_elementwise = 1'b1;
      end
      OP_SUB: begin
        op_elementwise = 1'b1;
      end
      OP_MUL: begin
        op_elementwise = 1'b1;
      end
      OP_AXPY: begin
        op_elementwise = 1'b1;
      end
      OP_DOT: begin
        op_dot = 1'b1;
      end
      OP_GATHER: begin
        op_gather = 1'b1;
      end
      OP_SCATTER: begin
        op_scatter = 1'b1;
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

    dec.illegal = !op_listed || (head.rsvd_lo != '0) || (head.rsvd_hi != '0) ||
        (head.scalar_form && ((head.opcode == OP_AXPY) || op_gather || op_scatter));
    dec.zero_count = count_zero;
    dec.elementwise = op_elementwise;
    dec.gather_scatter = op_gather || op_scatter;
    dec.vd_head = head.vd_head;
    dec.vs1_head = head.vs1_head;
    dec.vs2_head = head.vs2_head;
    // Tails: 2^13 whole registers or more are out of range by themselves, so
    // only the low bits enter the 14-bit add, which cannot wrap. RANGE is a
    // used group that is that long or whose tail is at or past NREG.
    vd_tail = group_tail(head.vd_head, vd_whole[RegAddrW-1:0], vd_partial);
    vs1_tail = group_tail(head.vs1_head, vs1_whole[RegAddrW-1:0], vs1_partial);
    vs2_tail = group_tail(head.vs2_head, vs2_whole[RegAddrW-1:0], vs2_partial);
    dec.range_fail = (vd_used && ((|vd_whole[ScalarW-1:RegAddrW]) || (vd_tail >= TailLimit))) ||
        (vs1_used && ((|vs1_whole[ScalarW-1:RegAddrW]) || (vs1_tail >= TailLimit))) ||
        (vs2_used && ((|vs2_whole[ScalarW-1:RegAddrW]) || (vs2_tail >= TailLimit)));
    dec.tails.vd_used = vd_used;
    dec.tails.vs1_used = vs1_used;
    dec.tails.vs2_used = vs2_used;
    dec.tails.vd_tail = vd_tail[ShortW-1:0];
    dec.tails.vs1_tail = vs1_tail[ShortW-1:0];
    dec.tails.vs2_tail = vs2_tail[ShortW-1:0];
    return dec;
  endfunction

  cand_dec_t head_dec[CHANNELS];
  logic [CHANNELS-1:0] head_dec_parity;
  cand_dec_t pick_dec;
  cand_reg_t cand_d;
  cand_reg_t cand_q;
  cand_dec_t cand_dec_q;
  logic cand_parity_err;
  tails_reg_t chan_tails_q[CHANNELS];
  logic [CHANNELS-1:0] chan_ok;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_head_dec
    tails_reg_t tails_d;

    assign head_dec[chan] = head_decode(fifo_chk_head_i[chan]);
    // Each decode's parity in parallel with the pick, so the candidate
    // register's parity bit is one more bit of the one-hot select, not an
    // XOR tree behind it.
    assign head_dec_parity[chan] = ^head_dec[chan];

    // Every head's tails are registered each cycle, so the hazard compares of
    // the next cycle start from flops. A dirty head's decode is marked stale;
    // the FIFO has corrected the head by the cycle after.
    assign tails_d.fresh = !fifo_chk_head_dirty_i[chan];
    assign tails_d.tails = head_dec[chan].tails;
    assign tails_d.parity = ^{!fifo_chk_head_dirty_i[chan], head_dec[chan].tails};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        chan_tails_q[chan] <= '0;
      end else begin
        chan_tails_q[chan] <= tails_d;
      end
    end

    // The channel's ranges hold this cycle when the raw head is clean now,
    // its registered tails came from a clean head and their parity is even.
    // The head cannot change under an active or reserved command, so the
    // registered tails belong to the head fields beside them.
    assign chan_ok[chan] = chan_tails_q[chan].fresh && !(^chan_tails_q[chan]) &&
        !fifo_chk_head_dirty_i[chan];
    assign chk_obs_ranges_o[chan].vd = '{
            valid: chan_tails_q[chan].tails.vd_used,
            head: fifo_chk_head_i[chan].vd_head,
            tail: RegAddrW'(chan_tails_q[chan].tails.vd_tail)
        };
    assign chk_obs_ranges_o[chan].vs1 = '{
            valid: chan_tails_q[chan].tails.vs1_used,
            head: fifo_chk_head_i[chan].vs1_head,
            tail: RegAddrW'(chan_tails_q[chan].tails.vs1_tail)
        };
    assign chk_obs_ranges_o[chan].vs2 = '{
            valid: chan_tails_q[chan].tails.vs2_used,
            head: fifo_chk_head_i[chan].vs2_head,
            tail: RegAddrW'(chan_tails_q[chan].tails.vs2_tail)
        };
  end

  // One-hot AND-OR select of the picked channel's decode; zero without a
  // pick, when the register below does not load.
  always_comb begin
    pick_dec = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      pick_dec = pick_dec | (head_dec[chan] & {$bits(cand_dec_t) {sched_chk_pick_onehot_i[chan]}});
    end
  end

  assign cand_d.dec = pick_dec;
  assign cand_d.parity = |(head_dec_parity & sched_chk_pick_onehot_i);

  // Loaded with the scheduler's candidate register, so the two always hold
  // the same command. Plain flops: a parity error cancels the check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else if (sched_chk_pick_valid_i) begin
      cand_q <= cand_d;
    end
  end

  assign cand_dec_q = cand_q.dec;
  assign cand_parity_err = ^cand_q;

  assign tmr_mismatch_o = (|rd_window_mismatch) || (|wr_window_mismatch) || (|lock_mismatch);

  // ---------------------------------------------------------------------------
  // Check cycle: windows, intra-command overlap and hazards on the registered
  // ranges, side by side, then the verdict
  // ---------------------------------------------------------------------------
  cmd_ranges_t cand_ranges;

  assign cand_ranges.vd = '{
          valid: cand_dec_q.tails.vd_used,
          head: cand_dec_q.vd_head,
          tail: RegAddrW'(cand_dec_q.tails.vd_tail)
      };
  assign cand_ranges.vs1 = '{
          valid: cand_dec_q.tails.vs1_used,
          head: cand_dec_q.vs1_head,
          tail: RegAddrW'(cand_dec_q.tails.vs1_tail)
      };
  assign cand_ranges.vs2 = '{
          valid: cand_dec_q.tails.vs2_used,
          head: cand_dec_q.vs2_head,
          tail: RegAddrW'(cand_dec_q.tails.vs2_tail)
      };

  assign chk_sched_zero_o = cand_dec_q.zero_count;

  logic window_fail;
  logic overlap_fail;
  logic hazard_wait;
  window_t cand_rd_window;
  window_t cand_wr_window;
  logic [CHANNELS-1:0] chan_hazard;
  logic [CHANNELS-1:0] chan_in_scope;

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

    assign other_ranges = chk_obs_ranges_o[chan];
    assign vs1_reads_other_vd = ranges_overlap(cand_ranges.vs1, other_ranges.vd);
    assign vs2_reads_other_vd = ranges_overlap(cand_ranges.vs2, other_ranges.vd);
    assign vd_writes_other_vd = ranges_overlap(cand_ranges.vd, other_ranges.vd);
    assign vd_writes_other_vs1 = ranges_overlap(cand_ranges.vd, other_ranges.vs1);
    assign vd_writes_other_vs2 = ranges_overlap(cand_ranges.vd, other_ranges.vs2);
    assign chan_in_scope[chan] = (sched_chk_active_i[chan] || sched_chk_reserved_i[chan]) &&
        (sched_chk_chan_i != ChanW'(chan));
    assign chan_hazard[chan] = chan_in_scope[chan] &&
        (vs1_reads_other_vd || vs2_reads_other_vd || vd_writes_other_vd ||
         vd_writes_other_vs1 || vd_writes_other_vs2);
  end

  assign hazard_wait = |chan_hazard;

  // A check is cancelled when its own registered decode is odd or when a
  // range it compares against is not known good this cycle (dirty head,
  // stale or odd tails). Nothing of the verdict is applied; the candidate is
  // checked again on clean bits. The candidate's own head is not read in the
  // check cycle, so its dirt does not cancel.
  assign chk_sched_cancel_o = sched_chk_valid_i &&
      (cand_parity_err || (|(chan_in_scope & ~chan_ok)));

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
    end else if (cand_dec_q.range_fail) begin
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
  // (a reservation writes nothing yet, so it does not lock the pool window).
  // An active command whose ranges are not known good this cycle counts as a
  // hit: the write is refused rather than let into a running command.
  // ---------------------------------------------------------------------------
  logic [CHANNELS-1:0] chan_query_hit;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_query
    logic vd_holds_addr;
    logic vs1_holds_addr;
    logic vs2_holds_addr;

    assign vd_holds_addr = range_holds(chk_obs_ranges_o[chan].vd, fe_chk_query_addr_i);
    assign vs1_holds_addr = range_holds(chk_obs_ranges_o[chan].vs1, fe_chk_query_addr_i);
    assign vs2_holds_addr = range_holds(chk_obs_ranges_o[chan].vs2, fe_chk_query_addr_i);
    assign chan_query_hit[chan] = sched_chk_active_i[chan] &&
        (vd_holds_addr || vs1_holds_addr || vs2_holds_addr || !chan_ok[chan]);
  end

  assign chk_fe_query_hit_o = |chan_query_hit;

endmodule
