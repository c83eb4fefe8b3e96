// Group checker: decodes the start candidate into operand ranges and step
// counts, applies the start checks in priority order (CMD_ECC, ILLEGAL, RANGE,
// WINDOW, OVERLAP, hazard against active commands and older reservations) in
// one combinational cycle, and holds each channel's windows and lock bit in TMR.
module iv_group_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512
) (
    input logic clk_i,
    input logic rst_ni,
    // Start candidate, registered by the scheduler
    input logic sched_chk_valid_i,
    input logic [ChanW-1:0] sched_chk_chan_i,
    input cmd_t sched_chk_cmd_i,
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
  // Offset of a group's last register from its head: wide enough for a
  // 32-bit scalar length, so a large count or length cannot wrap.
  localparam int unsigned SpanW = ScalarW;
  localparam int unsigned TailW = RegAddrW + 1;
  localparam logic [TailW-1:0] TailLimit = TailW'(NREG);
  localparam logic [RegAddrW-1:0] LastReg = RegAddrW'(NREG - 1);
  localparam logic WinSelWrite = 1'b1;

  typedef struct packed {
    logic [RegAddrW-1:0] limit;
    logic [RegAddrW-1:0] base;
  } window_t;

  localparam window_t WindowReset = '{limit: LastReg, base: '0};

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

  assign tmr_mismatch_o = (|rd_window_mismatch) || (|wr_window_mismatch) || (|lock_mismatch);

  // ---------------------------------------------------------------------------
  // Candidate decode
  // ---------------------------------------------------------------------------
  cmd_t cand_cmd;
  logic cand_count_zero;
  logic cand_scalar_zero;
  logic [CountW-1:0] cand_count_last;
  logic [ScalarW-1:0] cand_scalar_last;
  logic [SpanW-1:0] count_span;
  logic [SpanW-1:0] scalar_span;
  logic [SpanW-1:0] index_span;

  assign cand_cmd = sched_chk_cmd_i;
  assign cand_count_zero = (cand_cmd.count == '0);
  assign cand_scalar_zero = (cand_cmd.scalar == '0);

  // ceil(n / L) - 1 = floor((n - 1) / L) for n >= 1: one decrement and a shift
  // give the last register's offset; n = 0 has no range at all.
  assign cand_count_last = cand_cmd.count - CountW'(1);
  assign cand_scalar_last = cand_cmd.scalar - ScalarW'(1);
  assign count_span = cand_cmd.ew16 ? SpanW'(cand_count_last >> Int16LaneShift) :
      SpanW'(cand_count_last >> Int8LaneShift);
  assign scalar_span = cand_cmd.ew16 ? SpanW'(cand_scalar_last >> Int16LaneShift) :
      SpanW'(cand_scalar_last >> Int8LaneShift);
  assign index_span = SpanW'(cand_count_last >> IndexLaneShift);

  logic op_elementwise;
  logic op_dot;
  logic op_gather;
  logic op_scatter;
  logic op_listed;
  exe_e cand_exe;

  always_comb begin
    op_elementwise = 1'b0;
    op_dot = 1'b0;
    op_gather = 1'b0;
    op_scatter = 1'b0;
    op_listed = 1'b1;
    cand_exe = EXE_ADD;
    case (cand_cmd.opcode)
      OP_ADD: begin
        op_elementwise = 1'b1;
        cand_exe = EXE_ADD;
      end
      OP_SUB: begin
        op_elementwise = 1'b1;
        cand_exe = EXE_SUB;
      end
      OP_MUL: begin
        op_elementwise = 1'b1;
        cand_exe = EXE_MUL;
      end
      OP_AXPY: begin
        op_elementwise = 1'b1;
        cand_exe = EXE_AXPY;
      end
      OP_DOT: begin
        op_dot   = 1'b1;
        cand_exe = EXE_DOT;
      end
      OP_GATHER: begin
        op_gather = 1'b1;
        cand_exe  = EXE_GATHER;
      end
      OP_SCATTER: begin
        op_scatter = 1'b1;
        cand_exe   = EXE_SCATTER;
      end
      default: begin
        op_listed = 1'b0;
      end
    endcase
  end

  // Operand lengths per the start-check table: the last register's offset
  // from the head, and whether the operand is used at all.
  logic vd_used;
  logic vs1_used;
  logic vs2_used;
  logic [SpanW-1:0] vd_span;
  logic [SpanW-1:0] vs1_span;
  logic [SpanW-1:0] vs2_span;

  always_comb begin
    vd_used  = 1'b0;
    vs1_used = 1'b0;
    vs2_used = 1'b0;
    vd_span  = count_span;
    vs1_span = count_span;
    vs2_span = count_span;
    if (op_elementwise) begin
      vd_used  = 1'b1;
      vs1_used = 1'b1;
      // AXPY has no scalar form; its sf bit is rejected as ILLEGAL.
      vs2_used = !cand_cmd.scalar_form || (cand_cmd.opcode == OP_AXPY);
    end else if (op_dot) begin
      vd_used  = 1'b1;
      vd_span  = '0;
      vs1_used = 1'b1;
      vs2_used = !cand_cmd.scalar_form;
    end else if (op_gather) begin
      vd_used  = 1'b1;
      vs1_used = !cand_scalar_zero;
      vs1_span = scalar_span;
      vs2_used = 1'b1;
      vs2_span = index_span;
    end else if (op_scatter) begin
      vd_used  = !cand_scalar_zero;
      vd_span  = scalar_span;
      vs1_used = 1'b1;
      vs2_used = 1'b1;
      vs2_span = index_span;
    end
    // A zero count touches no register.
    if (cand_count_zero) begin
      vd_used  = 1'b0;
      vs1_used = 1'b0;
      vs2_used = 1'b0;
    end
  end

  // Tails: an offset of 2^13 or more is out of range by itself, so only the
  // low offset bits enter a 14-bit add that cannot wrap.
  logic [TailW-1:0] vd_tail_sum;
  logic [TailW-1:0] vs1_tail_sum;
  logic [TailW-1:0] vs2_tail_sum;
  logic vd_range_bad;
  logic vs1_range_bad;
  logic vs2_range_bad;

  assign vd_tail_sum = TailW'(cand_cmd.vd_head) + TailW'(vd_span[RegAddrW-1:0]);
  assign vs1_tail_sum = TailW'(cand_cmd.vs1_head) + TailW'(vs1_span[RegAddrW-1:0]);
  assign vs2_tail_sum = TailW'(cand_cmd.vs2_head) + TailW'(vs2_span[RegAddrW-1:0]);

  assign vd_range_bad = vd_used && ((|vd_span[SpanW-1:RegAddrW]) || (vd_tail_sum >= TailLimit));
  assign vs1_range_bad = vs1_used && ((|vs1_span[SpanW-1:RegAddrW]) || (vs1_tail_sum >= TailLimit));
  assign vs2_range_bad = vs2_used && ((|vs2_span[SpanW-1:RegAddrW]) || (vs2_tail_sum >= TailLimit));

  cmd_ranges_t cand_ranges;

  assign cand_ranges.vd = '{
          valid: vd_used,
          head: cand_cmd.vd_head,
          tail: vd_tail_sum[RegAddrW-1:0]
      };
  assign cand_ranges.vs1 = '{
          valid: vs1_used,
          head: cand_cmd.vs1_head,
          tail: vs1_tail_sum[RegAddrW-1:0]
      };
  assign cand_ranges.vs2 = '{
          valid: vs2_used,
          head: cand_cmd.vs2_head,
          tail: vs2_tail_sum[RegAddrW-1:0]
      };

  // Steps: destination registers (element-wise, gather) or source registers
  // (dot, scatter); both are ceil(count / L). A count too large for the step
  // field is rejected as RANGE, so the truncation never reaches a unit.
  logic [StepW-1:0] cand_nsteps;
  logic [LaneCntW-1:0] cand_last_lanes;

  assign cand_nsteps = cand_count_zero ? '0 : (StepW'(count_span) + StepW'(1));

  always_comb begin
    if (cand_cmd.ew16) begin
      cand_last_lanes = (cand_cmd.count[Int16LaneShift-1:0] == '0) ? Int16Lanes :
          LaneCntW'(cand_cmd.count[Int16LaneShift-1:0]);
    end else begin
      cand_last_lanes = (cand_cmd.count[Int8LaneShift-1:0] == '0) ? Int8Lanes :
          LaneCntW'(cand_cmd.count[Int8LaneShift-1:0]);
    end
  end

  assign chk_sched_info_o = '{
          exe: cand_exe,
          ew16: cand_cmd.ew16,
          scalar_form: cand_cmd.scalar_form,
          tag: cand_cmd.tag,
          scalar: cand_cmd.scalar,
          vd_head: cand_cmd.vd_head,
          vs1_head: cand_cmd.vs1_head,
          vs2_head: cand_cmd.vs2_head,
          nsteps: cand_nsteps,
          last_lanes: cand_last_lanes
      };
  assign chk_sched_ranges_o = cand_ranges;

  // ---------------------------------------------------------------------------
  // Start checks
  // ---------------------------------------------------------------------------
  logic illegal_fail;
  logic range_fail;
  logic window_fail;
  logic overlap_fail;
  logic hazard_wait;
  window_t cand_rd_window;
  window_t cand_wr_window;
  logic [CHANNELS-1:0] chan_hazard;

  assign illegal_fail = !op_listed || (cand_cmd.rsvd_lo != '0) || (cand_cmd.rsvd_hi != '0) ||
      (cand_cmd.scalar_form && ((cand_cmd.opcode == OP_AXPY) || op_gather || op_scatter)) ||
      ((op_gather || op_scatter) && !GatherScatterBuilt);

  assign range_fail = vd_range_bad || vs1_range_bad || vs2_range_bad;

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
  assign vd_vs1_partial = vd_vs1_overlap && (cand_cmd.vd_head != cand_cmd.vs1_head);
  assign vd_vs2_partial = vd_vs2_overlap && (cand_cmd.vd_head != cand_cmd.vs2_head);
  assign overlap_fail = (op_elementwise && (vd_vs1_partial || vd_vs2_partial)) ||
      ((op_gather || op_scatter) && (vd_vs1_overlap || vd_vs2_overlap));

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
    end else if (illegal_fail) begin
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
