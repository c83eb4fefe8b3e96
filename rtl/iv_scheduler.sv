// Scheduler: start arbitration, age-ordered reservations of waiting commands,
// slice round-robin, per-channel saved progress, status and retirement. Every
// state bit lives in a TMR register; the running command's fields are read
// from its FIFO head, which holds it from push to retire.
module iv_scheduler
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    parameter int unsigned SLICE = 16,
    // FIFO level width: counts 0 to 8 entries
    localparam int unsigned LevelW = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Command FIFOs
    input  logic [CHANNELS-1:0] fifo_sched_head_valid_i,
    input  logic [  LevelW-1:0] fifo_sched_level_i       [CHANNELS],
    input  logic [CHANNELS-1:0] fifo_sched_head_dirty_i,
    input  logic [CHANNELS-1:0] fifo_sched_head_ecc_err_i,
    input  cmd_t                fifo_sched_head_fixed_i  [CHANNELS],
    output logic [CHANNELS-1:0] sched_fifo_pop_o,
    output logic [CHANNELS-1:0] sched_fifo_flush_o,

    // Group checker: pick, candidate, active commands, verdict
    output logic                        sched_chk_pick_valid_o,
    output logic         [CHANNELS-1:0] sched_chk_pick_onehot_o,
    output logic                        sched_chk_valid_o,
    output logic         [   ChanW-1:0] sched_chk_chan_o,
    output logic                        sched_chk_ecc_err_o,
    output logic         [CHANNELS-1:0] sched_chk_active_o,
    output logic         [CHANNELS-1:0] sched_chk_reserved_o,
    input  chk_verdict_e                chk_sched_verdict_i,
    input  err_e                        chk_sched_err_i,
    input  logic                        chk_sched_cancel_i,
    input  logic                        chk_sched_zero_i,

    // Access sequencer
    output logic                      sched_seq_ctx_valid_o,
    output slice_ctx_t                sched_seq_ctx_o,
    input  logic                      seq_sched_ctx_ready_i,
    input  logic                      seq_sched_rpt_valid_i,
    input  slice_rpt_t                seq_sched_rpt_i,
    output logic       [CHANNELS-1:0] sched_seq_abort_o,

    // Lane datapath and gather/scatter unit
    output cmd_info_t             sched_dp_info_o       [CHANNELS],
    input  logic                  dp_sched_abort_valid_i,
    input  logic      [ChanW-1:0] dp_sched_abort_chan_i,
    input  err_e                  dp_sched_abort_code_i,
    input  logic                  gs_sched_abort_valid_i,
    input  logic      [ChanW-1:0] gs_sched_abort_chan_i,
    input  err_e                  gs_sched_abort_code_i,

    // Write queue
    input logic             wq_sched_retire_valid_i,
    input logic [ChanW-1:0] wq_sched_retire_chan_i,
    input logic             wq_sched_retire_aborted_i,
    input logic             wq_sched_write_valid_i,
    input logic [ChanW-1:0] wq_sched_write_chan_i,
    input logic [StepW-1:0] wq_sched_write_inc_i,
    input logic             wq_sched_flag_valid_i,
    input logic [ChanW-1:0] wq_sched_flag_chan_i,
    input logic [FlagW-1:0] wq_sched_flags_i,

    // Front end
    input  logic         [CHANNELS-1:0] fe_sched_push_i,
    input  logic         [CHANNELS-1:0] fe_sched_resume_i,
    input  logic         [CHANNELS-1:0] fe_sched_flush_i,
    input  logic         [CHANNELS-1:0] fe_sched_clear_flags_i,
    output chan_status_t                sched_fe_status_o     [CHANNELS],
    output logic         [CHANNELS-1:0] sched_fe_done_o,
    output logic         [CHANNELS-1:0] sched_fe_error_o,
    output logic         [CHANNELS-1:0] sched_fe_flag_o,

    input  logic init_done_i,
    output logic tmr_mismatch_o
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  localparam int unsigned MaxSlice = 64;
  // Index width of the per-channel arrays; picks never exceed CHANNELS-1.
  localparam int unsigned ChanIdxW = (CHANNELS > 1) ? $clog2(CHANNELS) : 1;

  if (CHANNELS < 1 || CHANNELS > MaxChannels) begin : gen_bad_channels
    $error("iv_scheduler: CHANNELS must be 1 to 8");
  end
  if (SLICE < 1 || SLICE > MaxSlice) begin : gen_bad_slice
    $error("iv_scheduler: SLICE must be 1 to 64");
  end
  if (NREG != 256 && NREG != 512 && NREG != 1024) begin : gen_bad_nreg
    $error("iv_scheduler: NREG must be 256, 512 or 1024");
  end

  // ---------------------------------------------------------------------------
  // State types
  // ---------------------------------------------------------------------------
  // Reservations of waiting commands and their age order: older[i][j] is set
  // when channel i's reservation is older than channel j's. A new reservation
  // clears its row and copies the reserved vector into its column, so it is
  // younger than every existing one and the order stays total and acyclic.
  typedef struct packed {
    logic [CHANNELS-1:0]               reserved;
    logic [CHANNELS-1:0][CHANNELS-1:0] older;
  } resv_t;

  // Control state and progress of a channel.
  typedef struct packed {
    chan_state_e      state;
    logic [StepW-1:0] next_step;
    logic [StepW-1:0] written;
    logic             all_issued;
    logic             in_seq;       // a context of this channel is in the sequencer
    logic [TagW-1:0]  tag;
    err_e             err_code;
    logic [TagW-1:0]  err_tag;
    logic [StepW-1:0] err_written;
    logic [FlagW-1:0] flags;
    err_e             abort_code;   // cause of an abort, reported at the marker's retire
    // Steps of the running command. Derived from the head's count, but kept
    // here: the gather/scatter unit's start compares it after its channel
    // select, and the corrector and the step adder in front would not fit.
    logic [StepW-1:0] nsteps;
  } chan_ctl_t;

  // Start candidate: the channel whose head is checked next cycle. The
  // group checker registers the head's decoded ranges beside it.
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic             ecc_err;
  } cand_t;

  // Registered one-cycle events to the front end.
  typedef struct packed {
    logic [CHANNELS-1:0] flag;
    logic [CHANNELS-1:0] error;
    logic [CHANNELS-1:0] done;
  } fe_event_t;

  typedef struct packed {
    logic                found;
    logic [ChanW-1:0]    chan;
    logic [CHANNELS-1:0] onehot;
  } rr_pick_t;

  // First requesting channel at or after the pointer, wrapping at CHANNELS:
  // the lowest request at or above the pointer, else the lowest of all. Two
  // masked priority picks side by side keep the pick shallow; the one-hot
  // result selects a decoded FIFO head with one AND-OR level per bit.
  function automatic rr_pick_t rr_pick(input logic [CHANNELS-1:0] request,
                                       input logic [ChanW-1:0] pointer);
    rr_pick_t pick;
    logic [CHANNELS-1:0] upper;
    logic [CHANNELS-1:0] pool;
    logic [CHANNELS-1:0] taken;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      upper[chan] = request[chan] && (ChanW'(chan) >= pointer);
    end
    pool  = (upper != '0) ? upper : request;
    // Lowest set bit: a bit wins when no lower bit of the pool is set.
    taken = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      taken[chan] = pool[chan] && ((pool & ((CHANNELS'(1) << chan) - CHANNELS'(1))) == '0);
    end
    pick.found  = (request != '0);
    pick.onehot = taken;
    pick.chan   = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (taken[chan]) begin
        pick.chan = pick.chan | ChanW'(chan);
      end
    end
    return pick;
  endfunction

  function automatic logic [ChanW-1:0] next_chan(input logic [ChanW-1:0] chan);
    logic [ChanW-1:0] following;
    if (chan == ChanW'(CHANNELS - 1)) begin
      following = '0;
    end else begin
      following = chan + 1'b1;
    end
    return following;
  endfunction

  // Steps of a command: ceil(count / lanes), lanes 8 (int8) or 4 (int16).
  // A count too large for the step field is rejected as RANGE, so the
  // truncation never reaches a running command.
  function automatic logic [StepW-1:0] head_nsteps(logic [CountW-1:0] count, logic ew16);
    logic [StepW-1:0] whole;
    logic             partial;
    whole   = ew16 ? StepW'(count >> 2) : StepW'(count >> 3);
    partial = ew16 ? (|count[1:0]) : (|count[2:0]);
    return whole + StepW'(partial);
  endfunction

  // The fields the sequencer, datapath and gather/scatter unit read, from a
  // corrected head; nsteps comes from the channel's TMR copy.
  function automatic cmd_info_t head_info(cmd_t head, logic [StepW-1:0] nsteps);
    cmd_info_t info;
    exe_e      exe;
    logic      unused_rsvd;
    // A started command's reserved fields are zero.
    unused_rsvd = ^{head.rsvd_hi, head.rsvd_lo};
    case (head.opcode)
      OP_SUB:     exe = EXE_SUB;
      OP_MUL:     exe = EXE_MUL;
      OP_AXPY:    exe = EXE_AXPY;
      OP_DOT:     exe = EXE_DOT;
      OP_GATHER:  exe = EXE_GATHER;
      OP_SCATTER: exe = EXE_SCATTER;
      default:    exe = EXE_ADD;
    endcase
    info.exe         = exe;
    info.ew16        = head.ew16;
    info.scalar_form = head.scalar_form;
    info.tag         = head.tag;
    info.scalar      = head.scalar;
    info.vd_head     = head.vd_head;
    info.vs1_head    = head.vs1_head;
    info.vs2_head    = head.vs2_head;
    info.nsteps      = nsteps;
    if (head.ew16) begin
      info.last_lanes = (head.count[1:0] == '0) ? LaneCntW'(4) : LaneCntW'(head.count[1:0]);
    end else begin
      info.last_lanes = (head.count[2:0] == '0) ? LaneCntW'(8) : LaneCntW'(head.count[2:0]);
    end
    return info;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers (voted outputs) and their next values
  // ---------------------------------------------------------------------------
  chan_ctl_t                  chan_ctl_q          [CHANNELS];
  // The running command's fields, from its corrected FIFO head.
  cmd_info_t                  chan_info           [CHANNELS];
  logic                       pick_dirty;
  logic                       cand_valid_q;
  logic                       cand_valid_d;
  cand_t                      cand_q;
  cand_t                      cand_d;
  logic        [   ChanW-1:0] start_ptr_q;
  logic        [   ChanW-1:0] start_ptr_d;
  logic        [   ChanW-1:0] slice_ptr_q;
  logic        [   ChanW-1:0] slice_ptr_d;
  logic                       slice_ptr_en;
  fe_event_t                  fe_event_q;
  fe_event_t                  fe_event_d;

  // Per-channel views, also observed by the bound checker.
  chan_state_e                chan_state_q        [CHANNELS];
  logic        [CHANNELS-1:0] chan_in_seq_q;
  logic        [CHANNELS-1:0] chan_all_issued_q;

  // Reservations, their per-channel views and this cycle's events.
  resv_t                      resv_q;
  resv_t                      resv_d;
  logic                       resv_en;
  logic        [CHANNELS-1:0] chan_reserved_q;
  logic        [CHANNELS-1:0] resv_take;
  logic        [CHANNELS-1:0] resv_keep;
  // Age view of the registered candidate.
  logic                       cand_reserved;
  logic        [CHANNELS-1:0] cand_younger_than;
  // Age matrix rows: chan_older_q[i][j] is resv_q.older[i][j].
  logic        [CHANNELS-1:0] chan_older_q        [CHANNELS];

  logic        [CHANNELS-1:0] start_request;
  logic        [CHANNELS-1:0] slice_request;
  rr_pick_t                   start_pick;
  rr_pick_t                   slice_pick;
  logic                       ctx_handshake;

  logic        [CHANNELS-1:0] chan_ctl_mismatch;
  logic                       resv_mismatch;
  logic                       cand_valid_mismatch;
  logic                       cand_mismatch;
  logic                       start_ptr_mismatch;
  logic                       slice_ptr_mismatch;
  logic                       fe_event_mismatch;

  // ---------------------------------------------------------------------------
  // Start arbitration: one candidate a cycle among waiting channels whose head
  // is valid. A push makes its channel WAITING in the cycle the command is
  // visible, so it becomes a candidate in that cycle; a head refilled from the
  // command store joins once it is valid. The channel under check this cycle is
  // skipped: its verdict is applied now and it may no longer be waiting. A
  // channel whose previous context is still in the sequencer is skipped too,
  // so a late progress report can never land on the next command. The group
  // checker decodes every FIFO head in this cycle, beside the pick, selects
  // the picked one's decode by the one-hot and registers it with the
  // candidate: the check of the next cycle then starts from flops.
  // ---------------------------------------------------------------------------
  assign start_pick  = rr_pick(start_request, start_ptr_q);
  assign start_ptr_d = next_chan(start_pick.chan);

  assign pick_dirty  = |(start_pick.onehot & fifo_sched_head_dirty_i & ~fifo_sched_head_ecc_err_i);

  always_comb begin
    cand_valid_d = init_done_i && start_pick.found && !pick_dirty;
    cand_d.chan = start_pick.chan;
    cand_d.ecc_err = |(fifo_sched_head_ecc_err_i & start_pick.onehot);
  end

  // Zero without a pick, so the checker's select is zero as well.
  assign sched_chk_pick_valid_o  = cand_valid_d;
  assign sched_chk_pick_onehot_o = start_pick.onehot & {CHANNELS{cand_valid_d}};

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_cand_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (cand_valid_d),
      .q_o       (cand_valid_q),
      .mismatch_o(cand_valid_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH($bits(cand_t))
  ) u_cand (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cand_valid_d),
      .d_i       (cand_d),
      .q_o       (cand_q),
      .mismatch_o(cand_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(ChanW)
  ) u_start_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cand_valid_d),
      .d_i       (start_ptr_d),
      .q_o       (start_ptr_q),
      .mismatch_o(start_ptr_mismatch)
  );

  assign sched_chk_valid_o   = cand_valid_q;
  assign sched_chk_chan_o    = cand_q.chan;
  assign sched_chk_ecc_err_o = cand_q.ecc_err;

  // ---------------------------------------------------------------------------
  // Slice offer: round-robin among active channels with steps left and no
  // context in the sequencer. The offer comes from registered state only. While
  // an offer waits the pointer stays on the offered channel, so the context
  // holds still until the preload slot frees; on acceptance it moves past it.
  // ---------------------------------------------------------------------------
  assign slice_pick          = rr_pick(slice_request, slice_ptr_q);
  assign ctx_handshake       = slice_pick.found && seq_sched_ctx_ready_i;
  assign slice_ptr_en        = slice_pick.found;
  assign slice_ptr_d         = seq_sched_ctx_ready_i ? next_chan(slice_pick.chan) : slice_pick.chan;

  always_comb begin
    sched_seq_ctx_valid_o     = slice_pick.found;
    sched_seq_ctx_o.chan      = slice_pick.chan;
    sched_seq_ctx_o.info      = chan_info[slice_pick.chan[ChanIdxW-1:0]];
    sched_seq_ctx_o.next_step = chan_ctl_q[slice_pick.chan[ChanIdxW-1:0]].next_step;
  end

  iv_tmr_reg #(
      .WIDTH(ChanW)
  ) u_slice_ptr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (slice_ptr_en),
      .d_i       (slice_ptr_d),
      .q_o       (slice_ptr_q),
      .mismatch_o(slice_ptr_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Per-channel state
  // ---------------------------------------------------------------------------
  for (genvar chan_idx = 0; chan_idx < CHANNELS; chan_idx++) begin : gen_chan
    localparam logic [ChanW-1:0] ChanId = ChanW'(chan_idx);

    chan_ctl_t               ctl_d;
    logic                    ctl_en;
    logic                    verdict_hit;
    logic                    dp_abort_hit;
    logic                    gs_abort_hit;
    logic                    start_hit;
    logic                    reject_hit;
    logic                    wait_hit;
    logic                    zero_done;
    logic                    ctx_hit;
    logic                    rpt_hit;
    logic                    abort_hit;
    logic                    write_hit;
    logic                    flag_hit;
    logic                    state_event;
    logic                    retire_hit;
    logic                    retire_ok;
    logic                    retire_abort;
    logic                    halt_flush;
    logic                    halt_resume;
    logic                    running;
    logic                    queued_kept;
    logic                    queued_popped;
    chan_state_e             state_kept;
    chan_state_e             state_popped;
    chan_state_e             state_flushed;
    logic        [StepW-1:0] written_now;
    logic        [FlagW-1:0] flag_set;
    logic        [FlagW-1:0] flags_kept;
    logic        [FlagW-1:0] flags_d;

    assign running = (chan_state_q[chan_idx] == CH_ACTIVE) ||
                     (chan_state_q[chan_idx] == CH_ABORTING);

    // The verdict counts only while the channel still waits for it, and not
    // in a cycle the checker cancels (a range it compared against came from
    // a dirty head or from a register with a parity error).
    assign verdict_hit = cand_valid_q && (cand_q.chan == ChanId) &&
                         (chan_state_q[chan_idx] == CH_WAITING) && !chk_sched_cancel_i;
    assign start_hit = verdict_hit && (chk_sched_verdict_i == CHK_START);
    assign reject_hit = verdict_hit && (chk_sched_verdict_i == CHK_REJECT);
    assign wait_hit = verdict_hit && (chk_sched_verdict_i == CHK_WAIT);
    assign zero_done = start_hit && chk_sched_zero_i;

    assign ctx_hit = ctx_handshake && slice_pick.onehot[chan_idx];
    assign rpt_hit = seq_sched_rpt_valid_i && (seq_sched_rpt_i.chan == ChanId);
    // Either abort source may name this channel; the two name different
    // channels when they pulse together.
    assign dp_abort_hit = dp_sched_abort_valid_i && (dp_sched_abort_chan_i == ChanId);
    assign gs_abort_hit = gs_sched_abort_valid_i && (gs_sched_abort_chan_i == ChanId);
    assign abort_hit = (dp_abort_hit || gs_abort_hit) && (chan_state_q[chan_idx] == CH_ACTIVE);
    assign write_hit = wq_sched_write_valid_i && (wq_sched_write_chan_i == ChanId) && running;
    assign flag_hit = wq_sched_flag_valid_i && (wq_sched_flag_chan_i == ChanId) && running;
    assign retire_hit = wq_sched_retire_valid_i && (wq_sched_retire_chan_i == ChanId) && running;
    assign retire_ok = retire_hit && !wq_sched_retire_aborted_i;
    assign retire_abort = retire_hit && wq_sched_retire_aborted_i;

    // FLUSH takes precedence over RESUME.
    assign halt_flush = fe_sched_flush_i[chan_idx] && (chan_state_q[chan_idx] == CH_HALTED);
    assign halt_resume = fe_sched_resume_i[chan_idx] && (chan_state_q[chan_idx] == CH_HALTED);

    // Whether the FIFO holds an entry in the next cycle: with the head kept,
    // after a pop, and after a flush (which keeps only a push of its cycle).
    // From the FIFO's level and this cycle's push: the front end pushes only
    // into a FIFO that is not full, and a push into a queue that would be
    // empty always goes in. A channel with nothing started, aborting or
    // halted is WAITING exactly while its FIFO holds entries, also while the
    // next head is still being refilled from the command store, so STATE
    // never reads idle with commands queued, nor waiting with none.
    assign queued_kept = (fifo_sched_level_i[chan_idx] != '0) || fe_sched_push_i[chan_idx];
    assign queued_popped = (fifo_sched_level_i[chan_idx] > LevelW'(1)) || fe_sched_push_i[chan_idx];
    assign state_kept = queued_kept ? CH_WAITING : CH_IDLE;
    assign state_popped = queued_popped ? CH_WAITING : CH_IDLE;
    assign state_flushed = fe_sched_push_i[chan_idx] ? CH_WAITING : CH_IDLE;

    // The write leaving the queue in the retire cycle still counts. A write
    // adds its entry's increment: one register, or a scatter run's elements.
    assign written_now = write_hit ? (chan_ctl_q[chan_idx].written + wq_sched_write_inc_i) :
        chan_ctl_q[chan_idx].written;

    // Sticky flags: an entry that leaves the queue with flags ORs them in
    // while the command runs, so the last entry's flags land with its retire
    // and before the DONE event. A flag set in the cycle of a CLEAR_FLAGS
    // survives it, like a push in the cycle of a flush: it is the newer event.
    assign flag_set = flag_hit ? wq_sched_flags_i : '0;
    assign flags_kept = chan_ctl_q[chan_idx].flags & ~{FlagW{fe_sched_clear_flags_i[chan_idx]}};
    assign flags_d = flags_kept | flag_set;

    assign start_request[chan_idx] = fifo_sched_head_valid_i[chan_idx] &&
                                     (chan_state_q[chan_idx] == CH_WAITING) &&
                                     !chan_in_seq_q[chan_idx] &&
                                     !(cand_valid_q && (cand_q.chan == ChanId));
    assign slice_request[chan_idx] = (chan_state_q[chan_idx] == CH_ACTIVE) &&
                                     !chan_in_seq_q[chan_idx] &&
                                     !chan_all_issued_q[chan_idx];

    always_comb begin
      ctl_d = chan_ctl_q[chan_idx];
      ctl_d.flags = flags_d;
      ctl_d.written = written_now;

      // Sequencer bookkeeping: a report returns the context of this channel.
      if (ctx_hit) begin
        ctl_d.in_seq = 1'b1;
      end
      if (rpt_hit) begin
        ctl_d.in_seq = 1'b0;
        if (chan_state_q[chan_idx] == CH_ACTIVE) begin
          ctl_d.next_step  = seq_sched_rpt_i.next_step;
          ctl_d.all_issued = seq_sched_rpt_i.all_issued;
        end
      end

      unique case (chan_state_q[chan_idx])
        CH_IDLE: begin
          if (queued_kept) begin
            ctl_d.state = CH_WAITING;
          end
        end
        CH_WAITING: begin
          // The tag and the step count come from the corrected head; the
          // verdict only picks which of the registers load.
          if (start_hit) begin
            ctl_d.tag = fifo_sched_head_fixed_i[chan_idx].tag;
            ctl_d.nsteps = head_nsteps(fifo_sched_head_fixed_i[chan_idx].count,
                                       fifo_sched_head_fixed_i[chan_idx].ew16);
            ctl_d.next_step = '0;
            ctl_d.written = '0;
            ctl_d.all_issued = 1'b0;
            // A zero count retires at once, with no pool access.
            ctl_d.state = zero_done ? state_popped : CH_ACTIVE;
          end else if (reject_hit) begin
            ctl_d.tag         = fifo_sched_head_fixed_i[chan_idx].tag;
            ctl_d.err_code    = chk_sched_err_i;
            ctl_d.err_tag     = fifo_sched_head_fixed_i[chan_idx].tag;
            ctl_d.err_written = '0;
            ctl_d.state       = CH_HALTED;
          end else if (!queued_kept) begin
            ctl_d.state = CH_IDLE;
          end
        end
        CH_ACTIVE, CH_ABORTING: begin
          if (retire_abort) begin
            ctl_d.err_code    = chan_ctl_q[chan_idx].abort_code;
            ctl_d.err_tag     = chan_ctl_q[chan_idx].tag;
            ctl_d.err_written = written_now;
            ctl_d.state       = CH_HALTED;
          end else if (retire_ok) begin
            // Commands queued behind it wait, also while the next head is
            // refilled.
            ctl_d.state = state_popped;
          end else if (abort_hit) begin
            ctl_d.state      = CH_ABORTING;
            ctl_d.abort_code = dp_abort_hit ? dp_sched_abort_code_i : gs_sched_abort_code_i;
          end
        end
        CH_HALTED: begin
          if (halt_flush) begin
            ctl_d.state = state_flushed;
          end else if (halt_resume) begin
            ctl_d.state = state_kept;
          end
        end
        default: begin
          ctl_d.state = CH_IDLE;
        end
      endcase
    end

    // The enables come from registered state and this cycle's inputs, never
    // from the verdict: the verdict is the end of the start-check path and
    // only steers the data of the registers it updates.
    assign state_event = ((chan_state_q[chan_idx] == CH_IDLE) && queued_kept) ||
                         ((chan_state_q[chan_idx] == CH_WAITING) && !queued_kept) ||
                         abort_hit || halt_flush || halt_resume ||
                         (chan_state_q[chan_idx] > CH_HALTED);
    assign ctl_en = ctx_hit || rpt_hit || write_hit || flag_hit ||
                    fe_sched_clear_flags_i[chan_idx] || verdict_hit || retire_hit || state_event;
    // The first WAIT reserves the head's ranges: the checker reads them from
    // the head itself, which cannot change until it starts or is rejected.
    assign resv_take[chan_idx] = wait_hit && !chan_reserved_q[chan_idx];
    // A reservation ends with its head: START, REJECT or the head going
    // away. A zero count leaves the channel WAITING for the next head, but
    // its reservation ends.
    assign resv_keep[chan_idx] = (ctl_d.state == CH_WAITING) && !zero_done &&
                                 fifo_sched_head_valid_i[chan_idx];

    iv_tmr_reg #(
        .WIDTH($bits(chan_ctl_t))
    ) u_ctl (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (ctl_en),
        .d_i       (ctl_d),
        .q_o       (chan_ctl_q[chan_idx]),
        .mismatch_o(chan_ctl_mismatch[chan_idx])
    );


    assign sched_fifo_pop_o[chan_idx] = reject_hit || zero_done || retire_hit;
    assign sched_fifo_flush_o[chan_idx] = halt_flush;

    assign fe_event_d.done[chan_idx] = zero_done || retire_ok;
    assign fe_event_d.error[chan_idx] = reject_hit || retire_abort;
    assign fe_event_d.flag[chan_idx] = |(flag_set & ~flags_kept);

    assign sched_chk_active_o[chan_idx] = running;
    // Reservations older than the candidate's, or all of them when the
    // candidate holds none; never the candidate itself. From flops only.
    assign sched_chk_reserved_o[chan_idx] = chan_reserved_q[chan_idx] &&
                                            (cand_q.chan != ChanId) &&
                                            (!cand_reserved || cand_younger_than[chan_idx]);
    assign sched_seq_abort_o[chan_idx] = (chan_state_q[chan_idx] == CH_ABORTING);
    // A head with a correctable upset reads corrected here in every cycle;
    // the fields are meaningful while the channel runs.
    assign chan_info[chan_idx] = head_info(
        fifo_sched_head_fixed_i[chan_idx], chan_ctl_q[chan_idx].nsteps
    );
    assign sched_dp_info_o[chan_idx] = chan_info[chan_idx];

    assign sched_fe_status_o[chan_idx].state = chan_ctl_q[chan_idx].state;
    assign sched_fe_status_o[chan_idx].err_code = chan_ctl_q[chan_idx].err_code;
    assign sched_fe_status_o[chan_idx].err_tag = chan_ctl_q[chan_idx].err_tag;
    assign sched_fe_status_o[chan_idx].err_written = chan_ctl_q[chan_idx].err_written;
    assign sched_fe_status_o[chan_idx].tag = chan_ctl_q[chan_idx].tag;
    assign sched_fe_status_o[chan_idx].next_step = chan_ctl_q[chan_idx].next_step;
    assign sched_fe_status_o[chan_idx].written = chan_ctl_q[chan_idx].written;
    assign sched_fe_status_o[chan_idx].flags = chan_ctl_q[chan_idx].flags;

    assign chan_state_q[chan_idx] = chan_ctl_q[chan_idx].state;
    assign chan_in_seq_q[chan_idx] = chan_ctl_q[chan_idx].in_seq;
    assign chan_all_issued_q[chan_idx] = chan_ctl_q[chan_idx].all_issued;
  end

  // ---------------------------------------------------------------------------
  // Reservations: at most one is taken a cycle (one candidate), any number end.
  // ---------------------------------------------------------------------------
  assign chan_reserved_q = resv_q.reserved;
  for (genvar chan_idx = 0; chan_idx < CHANNELS; chan_idx++) begin : gen_older
    assign chan_older_q[chan_idx] = resv_q.older[chan_idx];
  end

  // The candidate's reservation and the reservations older than it, selected
  // by a one-hot compare so that no index leaves the arrays.
  always_comb begin
    cand_reserved = 1'b0;
    cand_younger_than = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (cand_q.chan == ChanW'(chan)) begin
        cand_reserved = chan_reserved_q[chan];
        for (int unsigned other = 0; other < CHANNELS; other++) begin
          cand_younger_than[other] = chan_older_q[other][chan];
        end
      end
    end
  end

  always_comb begin
    resv_d.reserved = (chan_reserved_q | resv_take) & resv_keep;
    resv_d.older = resv_q.older;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (resv_take[chan]) begin
        for (int unsigned other = 0; other < CHANNELS; other++) begin
          resv_d.older[chan][other] = 1'b0;
          resv_d.older[other][chan] = chan_reserved_q[other];
        end
      end
    end
  end

  // A reservation is taken only on a verdict and dropped only while held.
  assign resv_en = cand_valid_q || (|chan_reserved_q);

  iv_tmr_reg #(
      .WIDTH($bits(resv_t))
  ) u_resv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (resv_en),
      .d_i       (resv_d),
      .q_o       (resv_q),
      .mismatch_o(resv_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Front-end events and mismatch
  // ---------------------------------------------------------------------------
  iv_tmr_reg #(
      .WIDTH($bits(fe_event_t))
  ) u_fe_event (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (fe_event_d),
      .q_o       (fe_event_q),
      .mismatch_o(fe_event_mismatch)
  );

  assign sched_fe_done_o = fe_event_q.done;
  assign sched_fe_error_o = fe_event_q.error;
  assign sched_fe_flag_o = fe_event_q.flag;

  assign tmr_mismatch_o = (|chan_ctl_mismatch) || resv_mismatch || cand_valid_mismatch ||
                          cand_mismatch || start_ptr_mismatch || slice_ptr_mismatch ||
                          fe_event_mismatch;

endmodule
