// Gather/scatter unit: index and source read-ahead, an element walk over up
// to four elements of an index word a cycle, one port request register, a
// response queue, the assembly with scatter forwarding, and Hsiao encode into
// the write queue's second input. Sequencing state is TMR; queue payloads
// are plain flops with a parity bit per entry.
module iv_gs_unit
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG     = 512,
    parameter int unsigned SLICE    = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Slice hand-over from the access sequencer
    input  logic                        seq_gs_start_i,
    input  logic      [      ChanW-1:0] seq_gs_chan_i,
    input  logic      [      StepW-1:0] seq_gs_next_step_i,
    input  logic                        seq_gs_run_i,
    input  logic                        seq_gs_pre_live_i,
    input  logic                        seq_gs_credit_avail_i,
    output logic                        gs_seq_credit_take_o,
    // Pool window request at the port (the front end's request flop)
    input  logic                        fe_gs_win_req_i,
    output logic                        gs_seq_done_o,
    output logic      [      StepW-1:0] gs_seq_next_step_o,
    output logic                        gs_seq_all_issued_o,
    // Command fields and aborts from the scheduler
    input  cmd_info_t                   sched_gs_info_i       [CHANNELS],
    input  logic      [MaxChannels-1:0] sched_gs_abort_i,
    // Pool port
    output logic                        gs_arb_valid_o,
    output pool_req_t                   gs_arb_req_o,
    input  logic                        arb_gs_grant_i,
    input  pool_rsp_t                   pool_gs_rsp_i,
    // Write queue, second input
    output logic                        gs_wq_valid_o,
    output wq_entry_t                   gs_wq_entry_o,
    input  logic                        wq_gs_ready_i,
    // Abort events to the scheduler
    output logic                        gs_sched_abort_valid_o,
    output logic      [      ChanW-1:0] gs_sched_abort_chan_o,
    output err_e                        gs_sched_abort_code_o,
    // One pulse per queue entry found with a parity error
    output logic                        gs_fe_parity_err_o,
    output logic                        tmr_mismatch_o
);

  if ((CHANNELS < 1) || (CHANNELS > MaxChannels)) begin : gen_bad_channels
    $error("iv_gs_unit: CHANNELS must be 1 to 8");
  end
  if ((NREG != 256) && (NREG != 512) && (NREG != 1024)) begin : gen_bad_nreg
    $error("iv_gs_unit: NREG must be 256, 512 or 1024");
  end
  if ((SLICE < 1) || (SLICE > 64)) begin : gen_bad_slice
    $error("iv_gs_unit: SLICE must be 1 to 64");
  end

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned Bytes = DataW / 8;
  localparam int unsigned IdxPerWord = 4;  // 16-bit indices in one pool word
  localparam int unsigned LaneSelW = 3;  // byte lane of a word
  // Pool words and register indices of the configured pool: in-range
  // elements address words below NREG (the start check bounds every range).
  localparam int unsigned AddrW = $clog2(NREG);
  // Queue depths, the smallest that keep the port busy (see the unit's
  // internals page): the index queue covers the loop from a front read's load
  // to its decoded entry with IdxAhead words in hand; the source queue lets
  // the fetch fill the port cycles a scatter's walk waits on merge reads;
  // the response and descriptor queues a back read from its load to the
  // assembly.
  localparam int unsigned IdxDepth = 8;
  localparam int unsigned SrcDepth = 7;
  // Index words (queued or in flight) that cover the walk for the loop from a
  // front read's load to its decoded entry: with this many in hand the walk's
  // back read goes before the next front read, and front reads fill the
  // cycles the walk has no read for.
  localparam int unsigned IdxAhead = 6;
  localparam int unsigned RspDepth = 5;
  localparam int unsigned DescDepth = 6;
  localparam int unsigned FwdDepth = GsFwdRuns;
  localparam int unsigned IdxCntW = $clog2(IdxDepth + 1);
  localparam int unsigned SrcCntW = $clog2(SrcDepth + 1);
  localparam int unsigned RspCntW = $clog2(RspDepth + 1);
  localparam int unsigned DescCntW = $clog2(DescDepth + 1);
  localparam int unsigned DescPtrW = $clog2(DescDepth);
  localparam int unsigned RspPtrW = $clog2(RspDepth);
  localparam int unsigned FwdSelW = $clog2(FwdDepth);
  localparam int unsigned BudgetW = 10;
  localparam int unsigned WorstW = 5;
  localparam int unsigned GenW = 2;
  localparam int unsigned RegIdxW = RegAddrW - GenW;  // register index in a front read's tag
  localparam int unsigned SliceSlots = GsSliceFactor * SLICE;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // The command fields the unit needs, latched at a slice start.
  typedef struct packed {
    logic [ChanW-1:0]    chan;
    logic                gather;
    logic                ew16;
    logic                scalar_big;  // s >= 2^16: every index is in range
    logic [15:0]         scalar;
    logic [RegAddrW-1:0] vd_head;
    logic [RegAddrW-1:0] vs1_head;
    logic [RegAddrW-1:0] vs2_head;
    logic [StepW-1:0]    nsteps;
    logic [LaneCntW-1:0] last_lanes;
  } gs_ctx_t;

  // Slice control: running, ending at the next idle point, stopped by a
  // poisoned word the walk met, and the generation of its front reads.
  typedef struct packed {
    logic            active;
    logic            ending;
    logic            dead;
    logic [GenW-1:0] gen;
  } gs_slice_t;

  // An index word as the walk uses it, decoded when its response arrives:
  // per element the range check, the absolute word address (gather: source,
  // scatter: destination), the lane in that word, and the pairwise equality
  // of the addresses.
  typedef struct packed {
    logic                                poison;
    logic [AddrW-1:0]                    reg_idx;
    logic                                sub;            // second word of an int8 register
    logic                                last_reg;       // the command's last register
    logic                                reg_last_word;  // last index word of its register
    logic [2:0]                          nvalid;         // elements of the word, 1..4
    logic [IdxPerWord-1:0]               in_range;
    logic [IdxPerWord-1:0][AddrW-1:0]    addr;
    logic [IdxPerWord-1:0][LaneSelW-1:0] lane;
    logic [5:0]                          pair_eq;
  } idx_ent_t;

  typedef struct packed {
    logic [RegAddrW-1:0] addr;
    cmd_tag_t            tag;
  } gs_req_t;

  // A descriptor tells the assembly what to do with one response (or with
  // none): gather chunks fill lanes of the destination register, a scatter
  // descriptor carries a whole run. The fields that pace the assembly (its
  // channel, whether it takes a response, whether it ends a unit or enters
  // the forwarding window) are TMR beside the queue; everything else only
  // shapes the unit's own entry and is payload with parity.
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic             rd;        // takes the next back response
    logic             unit_end;  // completes a write unit: one entry
    logic             run;       // scatter run: enters the forwarding window
  } desc_steer_t;

  typedef struct packed {
    logic [AddrW-1:0]   addr;
    logic               scatter;
    logic               tail;        // gather: the old word of a partial last register
    logic               unit_start;
    logic               poison;
    logic               perr;        // the poison is a queue entry's parity error
    logic               write;
    logic               last;
    logic [FlagW-1:0]   flags;
    logic [StepW-1:0]   wr_inc;
    logic               fwd;         // scatter base from the forwarding window
    logic [FwdSelW-1:0] fwd_dist;
  } desc_ctl_t;

  // A gather chunk's lane controls share the bits of a scatter run word: a
  // descriptor carries one or the other.
  typedef struct packed {
    logic [DataW-Bytes*(LaneSelW+1)-1:0] spare;
    logic [Bytes-1:0]                    zero;   // out-of-range lanes
    logic [Bytes-1:0][LaneSelW-1:0]      sel;    // source byte of each byte
  } gather_lanes_t;

  typedef union packed {
    logic [DataW-1:0] word;  // scatter run word
    gather_lanes_t    lanes;
  } desc_payload_t;

  typedef struct packed {
    desc_payload_t    payload;
    logic [Bytes-1:0] mask;  // bytes this descriptor writes
  } desc_data_t;

  typedef struct packed {
    desc_ctl_t  ctl;
    desc_data_t data;
  } desc_pay_t;

  // A scatter source word as queued.
  typedef struct packed {
    logic             poison;
    logic [DataW-1:0] word;
  } src_ent_t;

  // Forwarding window tag: a scatter run of the unit, newest first.
  typedef struct packed {
    logic             valid;
    logic [ChanW-1:0] chan;
    logic [AddrW-1:0] addr;
  } fwd_tag_t;

  // Walk position and the open write unit.
  typedef struct packed {
    logic [1:0]        pos;         // next element of the head index word
    logic              ref_valid;   // gather: last source word; scatter: open run
    logic [AddrW-1:0]  ref_addr;
    logic              reg_begun;   // gather: the register has descriptors
    logic              tail_done;
    logic              reg_oor;
    logic              reg_open;    // scatter: the walked register is not closed
    logic [WorstW-1:0] reg_used;    // slots of the walked register so far
    logic [StepW-1:0]  unit_first;  // scatter: first element of the pending unit
    logic              pend_any;    // scatter: the pending unit holds elements
    logic              pend_oor;
    logic [Bytes-1:0]  run_hit;
  } walk_t;

  // The output register's control: the entry, and what the write unit met.
  // An entry whose unit was poisoned or found a parity error is turned into
  // the abort marker in the register, a cycle after its load.
  typedef struct packed {
    logic             write;
    logic             last;
    logic             aborted;
    logic [FlagW-1:0] flags;
    logic [StepW-1:0] wr_inc;
    logic [ChanW-1:0] chan;
    logic [AddrW-1:0] addr;
    logic             dead;        // the channel was aborted: no write, no last
    logic             abort_pend;  // becomes the marker and reports the abort
    logic             perr;        // a parity error: the abort's code is GS_PARITY
  } out_ctl_t;

  function automatic logic [WorstW-1:0] worst_case(input logic gather, input logic ew16);
    if (gather) begin
      return ew16 ? WorstW'(GsWorstGather16) : WorstW'(GsWorstGather8);
    end
    return ew16 ? WorstW'(GsWorstScatter16) : WorstW'(GsWorstScatter8);
  endfunction

  function automatic logic [BudgetW-1:0] slice_budget(input logic [WorstW-1:0] worst);
    return (BudgetW'(worst) > BudgetW'(SliceSlots)) ? BudgetW'(worst) : BudgetW'(SliceSlots);
  endfunction

  // Position of the pair (first, second), first < second, in pair_eq.
  function automatic int unsigned pair_slot(input int unsigned first, input int unsigned second);
    if (first == 0) begin
      return second - 1;
    end
    if (first == 1) begin
      return second + 1;
    end
    return 5;
  endfunction

  // ---------------------------------------------------------------------------
  // State (declared here, loaded below)
  // ---------------------------------------------------------------------------
  gs_ctx_t                     ctx_q;
  gs_slice_t                   slice_q;
  logic      [    BudgetW-1:0] budget_q;
  logic      [    BudgetW-1:0] refund_q;
  logic      [    BudgetW-1:0] refund;  // reservation returned by the walk this cycle
  logic      [      StepW-1:0] fetch_reg_q;
  logic      [            1:0] fetch_sub_q;
  walk_t                       walk_q;
  logic      [      DataW-1:0] run_buf_q;
  fwd_tag_t  [   FwdDepth-1:0] fwd_tag_q;
  logic      [    IdxCntW-1:0] idx_resv_q;
  logic      [    SrcCntW-1:0] src_resv_q;
  logic      [    RspCntW-1:0] back_cnt_q;
  logic                        req_valid_q;
  gs_req_t                     req_q;
  logic      [  DescDepth-1:0] cancel_q;
  logic      [MaxChannels-1:0] aborted_q;
  logic                        poison_acc_q;
  logic      [      DataW-1:0] held_q;
  logic      [      DataW-1:0] asm_q;
  // Forwarding words, {parity, word}: checked where the assembly takes one.
  logic      [        DataW:0] fwd_word_q                                             [FwdDepth];
  logic                        out_valid_q;
  out_ctl_t                    out_ctl_q;
  logic      [      CodeW-1:0] out_code_q;
  logic                        abort_valid_q;
  logic      [      ChanW-1:0] abort_chan_q;
  logic                        abort_perr_q;
  logic                        perr_found_q;

  // ---------------------------------------------------------------------------
  // Command context
  // ---------------------------------------------------------------------------
  cmd_info_t                   start_info;
  gs_ctx_t                     ctx_d;
  logic                        ctx_mismatch;

  always_comb begin
    start_info = sched_gs_info_i[0];
    for (int unsigned chan_index = 1; chan_index < CHANNELS; chan_index++) begin
      if (seq_gs_chan_i == ChanW'(chan_index)) begin
        start_info = sched_gs_info_i[chan_index];
      end
    end
  end

  always_comb begin
    ctx_d.chan       = seq_gs_chan_i;
    ctx_d.gather     = (start_info.exe == EXE_GATHER);
    ctx_d.ew16       = start_info.ew16;
    ctx_d.scalar_big = (start_info.scalar[ScalarW-1:16] != '0);
    ctx_d.scalar     = start_info.scalar[15:0];
    ctx_d.vd_head    = start_info.vd_head;
    ctx_d.vs1_head   = start_info.vs1_head;
    ctx_d.vs2_head   = start_info.vs2_head;
    ctx_d.nsteps     = start_info.nsteps;
    ctx_d.last_lanes = start_info.last_lanes;
  end

  iv_tmr_reg #(
      .WIDTH($bits(gs_ctx_t))
  ) u_ctx (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (seq_gs_start_i),
      .d_i       (ctx_d),
      .q_o       (ctx_q),
      .mismatch_o(ctx_mismatch)
  );

  logic [ WorstW-1:0] worst;
  logic [BudgetW-1:0] budget_full;
  logic [  StepW-1:0] last_step;
  logic               tail_partial;
  logic [        3:0] tail_bytes;  // bytes of the last register inside the count
  logic               scatter;

  assign scatter = !ctx_q.gather;
  assign worst = worst_case(ctx_q.gather, ctx_q.ew16);
  assign budget_full = slice_budget(worst);
  assign last_step = ctx_q.nsteps - StepW'(1);
  assign tail_partial = ctx_q.ew16 ? (ctx_q.last_lanes < LaneCntW'(4)) :
      (ctx_q.last_lanes < LaneCntW'(8));
  assign tail_bytes = ctx_q.ew16 ? {ctx_q.last_lanes[2:0], 1'b0} : ctx_q.last_lanes;

  // Index words of register k: one for int16, two for int8 unless the last
  // register holds four elements or fewer.
  function automatic logic [1:0] index_words(input logic ew16, input logic last_reg,
                                             input logic [LaneCntW-1:0] last_lanes);
    if (ew16 || (last_reg && (last_lanes <= LaneCntW'(4)))) begin
      return 2'd1;
    end
    return 2'd2;
  endfunction

  // ---------------------------------------------------------------------------
  // Queues (instances below); their counts and heads are used by the stages
  // ---------------------------------------------------------------------------
  idx_ent_t                   idx_head;
  logic                       idx_head_valid;
  logic                       idx_head_perr;  // found at its read from the ring
  logic                       idx_bad;  // poisoned or parity: steers nothing
  logic                       src_head_valid;
  logic                       src_head_perr;
  logic                       rsp_head_unused;
  logic                       desc_head_unused;
  logic        [ IdxCntW-1:0] idx_cnt;
  src_ent_t                   src_head;
  logic        [   DataW-1:0] src_head_word;
  logic                       src_head_poison;
  logic        [ SrcCntW-1:0] src_cnt;
  src_ent_t                   rsp_head;
  logic                       rsp_head_perr;  // the slot at the read pointer fails its check
  logic        [   DataW-1:0] rsp_head_word;
  logic                       rsp_head_poison;
  logic        [ RspCntW-1:0] rsp_cnt;
  desc_pay_t                  desc_head;
  logic                       desc_head_perr;
  desc_steer_t                desc_head_steer;
  desc_ctl_t                  desc_head_ctl;
  desc_data_t                 desc_head_data;
  logic        [DescCntW-1:0] desc_cnt;
  logic        [DescPtrW-1:0] desc_rd_ptr;
  logic        [DescPtrW-1:0] desc_wr_ptr;
  // Back response as the assembly sees it: the queue head, or the response of
  // this cycle when the queue is empty.
  logic                       a_rsp_ready;
  logic        [   DataW-1:0] a_rsp_word;
  logic                       a_rsp_poison;
  logic                       rsp_q_push;
  logic                       rsp_q_pop;

  // ---------------------------------------------------------------------------
  // Slice control and issue permission
  // ---------------------------------------------------------------------------
  logic                       chan_dead;
  logic                       issue_ok;
  logic                       slice_over;
  logic                       cmd_end;
  logic                       front_idle;
  logic                       walk_idle;
  logic                       done;
  logic                       abandon;

  // A channel is dead once the unit reported its abort or the scheduler holds
  // it ABORTING: nothing more is issued or committed for it.
  assign chan_dead = aborted_q[ctx_q.chan] || sched_gs_abort_i[ctx_q.chan];
  assign issue_ok = slice_q.active && seq_gs_run_i && !chan_dead && !slice_q.dead;
  assign cmd_end = (fetch_reg_q == ctx_q.nsteps);
  assign slice_over = slice_q.ending || cmd_end;
  assign front_idle = (fetch_sub_q == '0) && (idx_cnt == '0) && (idx_resv_q == '0) &&
      (src_cnt == '0) && (src_resv_q == '0);
  assign walk_idle = front_idle && (ctx_q.gather ? !walk_q.reg_begun :
      (!walk_q.ref_valid && !walk_q.pend_any));
  // The slice is over when every started register is walked and committed and
  // the request register is empty; without a preload only the command's end
  // ends it.
  assign done = issue_ok && slice_over && walk_idle && !req_valid_q &&
      (cmd_end || seq_gs_pre_live_i);
  assign abandon = slice_q.active && !seq_gs_run_i;

  // A write unit commits only with a free credit and while no pool window
  // request stands: the write queue outranks the bus at the port, so a
  // commit from words the unit already holds would refill the queue ahead of
  // the bus. Held off, the queue drains and the bus is next. Both terms are
  // flops (the credit count, the front end's request).
  logic commit_ok;
  assign commit_ok = seq_gs_credit_avail_i && !fe_gs_win_req_i;

  // ---------------------------------------------------------------------------
  // Fetch: index words (and scatter source words) of the started registers
  // ---------------------------------------------------------------------------
  logic                   fetch_last_reg;
  logic    [         1:0] fetch_nidx;
  logic    [         1:0] fetch_nreads;
  logic                   fetch_is_src;
  logic                   fetch_word;
  logic                   fetch_begin;
  logic                   fetch_space;
  logic                   walk_first;
  logic                   walk_rd;  // the walk loads a back read (below)
  logic                   fetch_want;
  logic                   budget_fits;
  logic                   fetch_can;
  logic                   fetch_load;
  logic                   fetch_reg_start;
  logic                   fetch_reg_end;
  logic                   rollover;
  logic                   end_set;
  logic                   req_free;
  gs_req_t                fetch_req;
  logic    [RegAddrW-1:0] fetch_idx_off;

  assign fetch_last_reg = (fetch_reg_q == last_step);
  assign fetch_nidx = index_words(ctx_q.ew16, fetch_last_reg, ctx_q.last_lanes);
  assign fetch_nreads = fetch_nidx + 2'(scatter);
  assign fetch_is_src = scatter && (fetch_sub_q == '0);
  assign fetch_word = scatter ? (fetch_sub_q == 2'd2) : (fetch_sub_q == 2'd1);
  assign fetch_begin = (fetch_sub_q == '0);
  // A front read needs a free slot in its queue, counted with the reads in
  // flight.
  assign fetch_space = fetch_is_src ?
      ((SrcCntW + 1)'(src_cnt) + (SrcCntW + 1)'(src_resv_q) < (SrcCntW + 1)'(SrcDepth)) :
      ((IdxCntW + 1)'(idx_cnt) + (IdxCntW + 1)'(idx_resv_q) < (IdxCntW + 1)'(IdxDepth));
  // From flops only: the walk has enough index words in hand to go first.
  assign walk_first = ((IdxCntW + 1)'(idx_cnt) + (IdxCntW + 1)'(idx_resv_q) >=
      (IdxCntW + 1)'(IdxAhead));
  assign fetch_want = issue_ok && !slice_q.ending && (fetch_reg_q < ctx_q.nsteps) && fetch_space;
  assign budget_fits = (budget_q >= BudgetW'(worst));
  // A register starts only if its worst case fits the budget left; at the
  // budget's end a live preload ends the slice, otherwise a fresh budget
  // starts with no gap.
  assign fetch_can = fetch_want && (!fetch_begin || budget_fits || !seq_gs_pre_live_i);
  assign req_free = !req_valid_q || arb_gs_grant_i;
  // The request register takes one read a cycle: the walk's back read when
  // the walk goes first and has one, otherwise the front read.
  assign fetch_load = req_free && fetch_can && !(walk_first && walk_rd);
  assign fetch_reg_start = fetch_load && fetch_begin;
  assign fetch_reg_end = fetch_load && (fetch_sub_q == (fetch_nreads - 2'd1));
  assign rollover = fetch_reg_start && !budget_fits;
  // The slice ends only once every started register has returned the unused
  // part of its reservation: what is left is then the budget less the slots
  // really used.
  assign end_set = fetch_want && fetch_begin && !budget_fits && seq_gs_pre_live_i && front_idle &&
      (refund == '0) && (refund_q == '0);

  assign fetch_idx_off = ctx_q.ew16 ? fetch_reg_q : {fetch_reg_q[RegAddrW-2:0], fetch_word};

  always_comb begin
    fetch_req = '0;
    fetch_req.addr = fetch_is_src ? ctx_q.vs1_head + fetch_reg_q : ctx_q.vs2_head + fetch_idx_off;
    fetch_req.tag.chan = ctx_q.chan;
    fetch_req.tag.opnd = fetch_is_src ? OPND_VS1 : OPND_VS2;
    fetch_req.tag.dest = {slice_q.gen, fetch_reg_q[RegIdxW-1:0]};
    fetch_req.tag.first = fetch_word;
    fetch_req.tag.last = fetch_last_reg;
    // step_end marks a front read (index or scatter source word).
    fetch_req.tag.step_end = 1'b1;
  end

  // The slice's first front read is loaded in the start cycle itself, from
  // the incoming command fields, so a slice's first port slot comes a cycle
  // earlier.
  logic                 start_gather;
  logic                 start_last_reg;
  logic                 start_single;
  logic                 start_load;
  logic    [WorstW-1:0] start_worst;
  gs_req_t              start_req;

  assign start_gather = (start_info.exe == EXE_GATHER);
  assign start_last_reg = (seq_gs_next_step_i == start_info.nsteps - StepW'(1));
  // A register with a single front read: a gather with one index word.
  assign start_single = start_gather && (index_words(
      start_info.ew16, start_last_reg, start_info.last_lanes
  ) == 2'd1);
  assign start_worst = worst_case(start_gather, start_info.ew16);
  assign start_load = seq_gs_start_i && seq_gs_run_i && !req_valid_q &&
      !sched_gs_abort_i[seq_gs_chan_i] && !(aborted_q[seq_gs_chan_i] && (seq_gs_next_step_i != '0));

  always_comb begin
    start_req = '0;
    start_req.addr         = !start_gather ? start_info.vs1_head + seq_gs_next_step_i :
        start_info.vs2_head + (start_info.ew16 ? seq_gs_next_step_i :
        {seq_gs_next_step_i[RegAddrW-2:0], 1'b0});
    start_req.tag.chan = seq_gs_chan_i;
    start_req.tag.opnd = start_gather ? OPND_VS2 : OPND_VS1;
    start_req.tag.dest = {slice_q.gen + GenW'(1), seq_gs_next_step_i[RegIdxW-1:0]};
    start_req.tag.first = 1'b0;
    start_req.tag.last = start_last_reg;
    start_req.tag.step_end = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Responses: front words into their queues, back words into the response
  // queue
  // ---------------------------------------------------------------------------
  logic                                    rsp_mine;
  logic                                    rsp_front;
  logic                                    rsp_idx;
  logic                                    rsp_src;
  logic                                    rsp_back;
  logic                                    rsp_gen_ok;
  logic                                    idx_push;
  logic                                    src_push;
  idx_ent_t                                idx_new;
  logic     [  RegAddrW-1:0]               idx_base;
  logic     [IdxPerWord-1:0][        15:0] idx_value;
  logic     [IdxPerWord-1:0][RegAddrW-1:0] word_off;

  assign rsp_mine = pool_gs_rsp_i.valid && (pool_gs_rsp_i.src == SRC_GS);
  assign rsp_front = rsp_mine && pool_gs_rsp_i.tag.step_end;
  assign rsp_idx = rsp_front && (pool_gs_rsp_i.tag.opnd == OPND_VS2);
  assign rsp_src = rsp_front && (pool_gs_rsp_i.tag.opnd == OPND_VS1);
  assign rsp_back = rsp_mine && !pool_gs_rsp_i.tag.step_end;
  // Front words of an abandoned slice are dropped: their generation is old.
  assign rsp_gen_ok = slice_q.active && !seq_gs_start_i &&
      (pool_gs_rsp_i.tag.dest[RegAddrW-1-:GenW] == slice_q.gen);
  assign idx_push = rsp_idx && rsp_gen_ok;
  assign src_push = rsp_src && rsp_gen_ok;

  assign idx_base = ctx_q.gather ? ctx_q.vs1_head : ctx_q.vd_head;
  assign idx_value = pool_gs_rsp_i.data;

  always_comb begin
    logic [LaneCntW-1:0] lanes_left;
    idx_new = '0;
    idx_new.poison = pool_gs_rsp_i.uncorrectable;
    idx_new.reg_idx = pool_gs_rsp_i.tag.dest[AddrW-1:0];
    idx_new.sub = pool_gs_rsp_i.tag.first;
    idx_new.last_reg = pool_gs_rsp_i.tag.last;
    idx_new.reg_last_word = ctx_q.ew16 || pool_gs_rsp_i.tag.first ||
        (pool_gs_rsp_i.tag.last && (ctx_q.last_lanes <= LaneCntW'(4)));
    lanes_left = pool_gs_rsp_i.tag.first ? ctx_q.last_lanes - LaneCntW'(4) : ctx_q.last_lanes;
    if (!pool_gs_rsp_i.tag.last || (lanes_left >= LaneCntW'(4))) begin
      idx_new.nvalid = 3'd4;
    end else begin
      idx_new.nvalid = lanes_left[2:0];
    end
    for (int unsigned elem = 0; elem < IdxPerWord; elem++) begin
      word_off[elem] = ctx_q.ew16 ? idx_value[elem][RegAddrW+1:2] :
          {1'b0, idx_value[elem][RegAddrW+1:3]};
      idx_new.in_range[elem] = ctx_q.scalar_big || (idx_value[elem] < ctx_q.scalar);
      idx_new.addr[elem] = AddrW'(idx_base + word_off[elem]);
      idx_new.lane[elem] = ctx_q.ew16 ? {1'b0, idx_value[elem][1:0]} : idx_value[elem][2:0];
    end
    // Equal offsets give equal addresses (both modulo the address width), so
    // the comparison runs beside the adders rather than after them.
    for (int unsigned first = 0; first < IdxPerWord; first++) begin
      for (int unsigned second = first + 1; second < IdxPerWord; second++) begin
        idx_new.pair_eq[pair_slot(first, second)] = (word_off[first] == word_off[second]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk: one chunk of the head index word a cycle, elements up to the next
  // one that needs another word
  // ---------------------------------------------------------------------------
  logic                  head_valid;
  logic [IdxPerWord-1:0] elem_valid;
  logic [IdxPerWord-1:0] need;
  logic [IdxPerWord-1:0] eq_ref;
  logic [IdxPerWord-1:0] same;
  logic [IdxPerWord-1:0] stop;
  logic [IdxPerWord-1:0] in_chunk;
  logic                  need_pos;
  logic                  cw_valid;
  logic [     AddrW-1:0] cw_addr;
  logic [           2:0] chunk_end;
  logic                  entry_done;
  logic                  chunk_oor;
  logic [           1:0] head_nidx;
  logic                  back_space;
  logic                  desc_space;
  logic                  back_slot;

  assign head_valid = idx_head_valid;
  // An entry found with a parity error on its way to the head is treated as
  // a poisoned index word: it steers no request.
  assign idx_bad = idx_head.poison || idx_head_perr;

  always_comb begin
    for (int unsigned elem = 0; elem < IdxPerWord; elem++) begin
      elem_valid[elem] = (3'(elem) < idx_head.nvalid);
      eq_ref[elem] = (idx_head.addr[elem] == walk_q.ref_addr);
      need[elem] = idx_head.in_range[elem] && (!walk_q.ref_valid || !eq_ref[elem]);
    end
  end

  assign need_pos = need[walk_q.pos];
  assign cw_valid = need_pos || walk_q.ref_valid;
  assign cw_addr  = need_pos ? idx_head.addr[walk_q.pos] : walk_q.ref_addr;

  always_comb begin
    for (int unsigned elem = 0; elem < IdxPerWord; elem++) begin
      same[elem] = eq_ref[elem];
      if (need_pos && (2'(elem) > walk_q.pos)) begin
        same[elem] = idx_head.pair_eq[pair_slot(32'(walk_q.pos), elem)];
      end
      stop[elem] = (2'(elem) > walk_q.pos) && elem_valid[elem] && idx_head.in_range[elem] &&
          (!cw_valid || !same[elem]);
    end
    chunk_end = idx_head.nvalid;
    for (int elem = IdxPerWord - 1; elem >= 0; elem--) begin
      if (stop[elem]) begin
        chunk_end = 3'(elem);
      end
    end
    for (int unsigned elem = 0; elem < IdxPerWord; elem++) begin
      in_chunk[elem] = (2'(elem) >= walk_q.pos) && (3'(elem) < chunk_end);
    end
  end

  assign entry_done = (chunk_end == idx_head.nvalid);
  assign chunk_oor  = |(in_chunk & ~idx_head.in_range);
  assign head_nidx  = index_words(ctx_q.ew16, idx_head.last_reg, ctx_q.last_lanes);

  // A back read needs the request register (the front read goes first unless
  // the walk has enough index words in hand), a slot in the response queue
  // counted from its load, and a descriptor slot.
  assign back_space = (back_cnt_q < RspCntW'(RspDepth));
  assign desc_space = (desc_cnt < DescCntW'(DescDepth));
  assign back_slot  = req_free && (walk_first || !fetch_can) && back_space;

  // Gather ------------------------------------------------------------------
  logic                    g_poison_act;
  logic                    g_tail_act;
  logic                    g_chunk_act;
  logic                    g_unit_end;
  logic                    g_need_rd;
  logic                    g_commit;
  logic                    g_fire;
  logic       [WorstW-1:0] g_used_base;
  logic       [WorstW-1:0] g_used_after;
  logic       [WorstW-1:0] g_close_left;

  desc_data_t              g_chunk_data;
  desc_data_t              g_tail_data;

  assign g_poison_act = idx_bad;
  assign g_tail_act = !idx_bad && idx_head.last_reg && !idx_head.sub &&
      (walk_q.pos == '0) && tail_partial && !walk_q.tail_done;
  assign g_chunk_act = !g_poison_act && !g_tail_act;
  assign g_unit_end = entry_done && idx_head.reg_last_word;
  assign g_need_rd = g_tail_act || (g_chunk_act && need_pos);
  assign g_commit = g_poison_act || (g_chunk_act && g_unit_end);
  assign g_fire = ctx_q.gather && issue_ok && head_valid && desc_space &&
      (!g_need_rd || back_slot) && (!g_commit || commit_ok);
  assign g_used_base = walk_q.reg_begun ? walk_q.reg_used : WorstW'(head_nidx);
  assign g_used_after = g_used_base + WorstW'(g_need_rd);
  assign g_close_left = worst - g_used_after - WorstW'(1);

  // Lanes of a gather chunk: each destination byte of a chunk element takes
  // its source byte, or zero when the index is out of range.
  always_comb begin
    g_chunk_data = '0;
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      int unsigned elem;
      logic        owned;
      if (ctx_q.ew16) begin
        elem = byte_index / 2;
        owned = 1'b1;
        g_chunk_data.payload.lanes.sel[byte_index] = {idx_head.lane[elem][1:0], 1'(byte_index % 2)};
      end else begin
        elem = byte_index % IdxPerWord;
        owned = ((byte_index / IdxPerWord) == 32'(idx_head.sub));
        g_chunk_data.payload.lanes.sel[byte_index] = idx_head.lane[elem];
      end
      g_chunk_data.mask[byte_index] = owned && in_chunk[elem];
      g_chunk_data.payload.lanes.zero[byte_index] = !idx_head.in_range[elem];
    end
  end

  always_comb begin
    g_tail_data = '0;
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      g_tail_data.mask[byte_index] = (4'(byte_index) >= tail_bytes);
      g_tail_data.payload.lanes.sel[byte_index] = LaneSelW'(byte_index);
    end
  end

  // Scatter -------------------------------------------------------------------
  logic                s_head_ok;
  logic                s_src_poison;
  logic [  WorstW-1:0] s_used_after;
  logic                s_reg_walked;
  logic [  WorstW-1:0] s_prev_left;
  logic [  WorstW-1:0] s_walked_left;
  logic [   StepW-1:0] cur_elem;
  logic [   StepW-1:0] cmd_elems;
  logic [   StepW-1:0] end_elem;
  logic [   StepW-1:0] end_elem_d;
  logic [   StepW-1:0] chunk_inc;
  logic [   StepW-1:0] flush_inc;
  logic                s_close_act;
  logic                s_poison_act;
  logic                s_chunk_act;
  logic                s_flush_act;
  logic                s_chunk_ends_run;
  logic                s_commit;
  logic                s_run_commit;
  logic                s_full;
  logic [FwdDepth-1:0] fwd_match;
  logic                fwd_hit;
  logic [ FwdSelW-1:0] fwd_dist;
  logic                s_need_rd;
  logic                s_fire;
  logic                s_first_of_reg;
  logic [  WorstW-1:0] s_slots;
  logic [   DataW-1:0] s_buf_next;
  logic [   Bytes-1:0] s_hit_next;

  assign s_head_ok = head_valid && src_head_valid;
  // A poisoned source word still has good indices: when the first element of
  // its register ends the open run, that run is closed and written first, and
  // the marker is the unit the element opens. A poisoned index word makes the
  // open run the marker.
  assign s_src_poison = s_head_ok && (walk_q.pos == '0) && !idx_head.sub &&
      (src_head_poison || src_head_perr);
  assign s_close_act = s_src_poison && !idx_bad && need_pos && walk_q.ref_valid;
  assign s_poison_act = s_head_ok && (walk_q.pos == '0) && !s_close_act &&
      (idx_bad || s_src_poison);
  assign s_chunk_act = s_head_ok && !s_poison_act && !s_close_act;
  // The open run is written out (and skipped elements behind no run get their
  // entry) once every started register is walked at the slice's end.
  assign s_flush_act = !head_valid && slice_over && front_idle &&
      (walk_q.ref_valid || walk_q.pend_any);
  assign s_chunk_ends_run = s_chunk_act && need_pos && walk_q.ref_valid;
  assign s_run_commit = s_chunk_ends_run || s_close_act || (s_flush_act && walk_q.ref_valid);
  assign s_commit = s_poison_act || s_run_commit || s_flush_act;
  assign s_full = (walk_q.run_hit == '1);

  // Newest unit of the window that wrote the run's word for this command.
  always_comb begin
    fwd_dist = '0;
    for (int unsigned slot = 0; slot < FwdDepth; slot++) begin
      fwd_match[slot] = fwd_tag_q[slot].valid && (fwd_tag_q[slot].chan == ctx_q.chan) &&
          (fwd_tag_q[slot].addr == walk_q.ref_addr);
    end
    for (int slot = FwdDepth - 1; slot >= 0; slot--) begin
      if (fwd_match[slot]) begin
        fwd_dist = FwdSelW'(slot);
      end
    end
  end

  assign fwd_hit = |fwd_match;
  assign s_need_rd = s_run_commit && !s_full && !fwd_hit;
  assign s_fire = scatter && issue_ok && (s_head_ok || s_flush_act) &&
      (!s_commit || (commit_ok && desc_space)) && (!s_need_rd || back_slot);
  assign s_first_of_reg = !idx_head.sub && (walk_q.pos == '0);
  assign s_slots = s_run_commit ? WorstW'(1) + WorstW'(s_need_rd) : '0;
  // A run ended by the first element of a register is charged to the
  // register before it: the register holding the run's last element.
  assign s_used_after = s_first_of_reg ? WorstW'(1) + WorstW'(head_nidx) :
      walk_q.reg_used + s_slots;
  assign s_reg_walked = entry_done && idx_head.reg_last_word;
  // wr_inc from element indices held in flops, so no adder follows the chunk.
  assign cur_elem = ctx_q.ew16 ? StepW'({idx_head.reg_idx, walk_q.pos}) :
      StepW'({idx_head.reg_idx, idx_head.sub, walk_q.pos});
  assign cmd_elems = ctx_q.ew16 ? {last_step[StepW-3:0], 2'b00} + StepW'(ctx_q.last_lanes) :
      {last_step[StepW-4:0], 3'b000} + StepW'(ctx_q.last_lanes);
  assign end_elem_d = cmd_end ? cmd_elems : (ctx_q.ew16 ? {fetch_reg_q[StepW-3:0], 2'b00} :
      {fetch_reg_q[StepW-4:0], 3'b000});

  // The element where the slice's last unit ends: the fetch position is
  // still for several cycles before the flush that uses it.
  logic end_elem_mismatch;

  iv_tmr_reg #(
      .WIDTH(StepW)
  ) u_end_elem (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (end_elem_d),
      .q_o       (end_elem),
      .mismatch_o(end_elem_mismatch)
  );
  assign chunk_inc = cur_elem - walk_q.unit_first;
  assign flush_inc = end_elem - walk_q.unit_first;
  assign s_prev_left = worst - walk_q.reg_used - s_slots;
  assign s_walked_left = worst - WorstW'(2) - s_used_after;

  // Merge of the chunk into the run word, in element order: the last element
  // on a lane wins.
  always_comb begin
    s_buf_next = run_buf_q;
    s_hit_next = s_chunk_ends_run ? '0 : walk_q.run_hit;
    for (int unsigned elem = 0; elem < IdxPerWord; elem++) begin
      if (in_chunk[elem] && idx_head.in_range[elem]) begin
        if (ctx_q.ew16) begin
          for (int unsigned half = 0; half < 2; half++) begin
            s_buf_next[{idx_head.lane[elem][1:0], 1'(half)}*8+:8] =
                src_head_word[(elem*2+half)*8+:8];
            s_hit_next[{idx_head.lane[elem][1:0], 1'(half)}] = 1'b1;
          end
        end else begin
          s_buf_next[idx_head.lane[elem]*8+:8] =
              src_head_word[(32'(idx_head.sub) * IdxPerWord + elem)*8+:8];
          s_hit_next[idx_head.lane[elem]] = 1'b1;
        end
      end
    end
  end

  // Descriptor of the walk's action ------------------------------------------
  logic                       walk_fire;
  logic                       walk_commit;
  logic        [RegAddrW-1:0] walk_rd_addr;
  opnd_e                      walk_rd_opnd;
  logic                       desc_push;
  desc_steer_t                desc_new_steer;
  desc_ctl_t                  desc_new_ctl;
  desc_data_t                 desc_new_data;
  walk_t                      walk_d;
  logic                       walk_en;
  logic                       idx_pop;
  logic                       src_pop;
  logic                       dead_set;

  assign walk_fire = g_fire || s_fire;
  assign walk_commit = (g_fire && g_commit) || (s_fire && s_commit);
  assign walk_rd = (g_fire && g_need_rd) || (s_fire && s_need_rd);
  assign desc_push = g_fire || (s_fire && s_commit);
  assign dead_set = (g_fire && g_poison_act) || (s_fire && s_poison_act);

  always_comb begin
    if (ctx_q.gather) begin
      walk_rd_addr = g_tail_act ? ctx_q.vd_head + RegAddrW'(idx_head.reg_idx) :
          RegAddrW'(idx_head.addr[walk_q.pos]);
      walk_rd_opnd = g_tail_act ? OPND_VD : OPND_VS1;
    end else begin
      walk_rd_addr = RegAddrW'(walk_q.ref_addr);
      walk_rd_opnd = OPND_VD;
    end
  end

  always_comb begin
    desc_new_ctl         = '0;
    desc_new_data        = '0;
    desc_new_steer       = '0;
    desc_new_steer.chan  = ctx_q.chan;
    desc_new_ctl.scatter = scatter;
    if (ctx_q.gather) begin
      desc_new_ctl.addr                 = AddrW'(ctx_q.vd_head + RegAddrW'(idx_head.reg_idx));
      desc_new_ctl.unit_start           = !walk_q.reg_begun;
      desc_new_ctl.write                = 1'b1;
      desc_new_ctl.last                 = idx_head.last_reg;
      desc_new_ctl.wr_inc               = StepW'(1);
      desc_new_ctl.flags[FlagGatherOor] = walk_q.reg_oor || chunk_oor;
      if (g_poison_act) begin
        desc_new_ctl.poison     = 1'b1;
        desc_new_ctl.perr       = idx_head_perr;
        desc_new_steer.unit_end = 1'b1;
      end else if (g_tail_act) begin
        desc_new_steer.rd = 1'b1;
        desc_new_ctl.tail = 1'b1;
        desc_new_data     = g_tail_data;
      end else begin
        desc_new_steer.rd       = need_pos;
        desc_new_steer.unit_end = g_unit_end;
        desc_new_data           = g_chunk_data;
      end
    end else begin
      desc_new_ctl.addr                  = walk_q.ref_addr;
      desc_new_ctl.unit_start            = 1'b1;
      desc_new_steer.unit_end            = 1'b1;
      desc_new_ctl.wr_inc                = s_flush_act ? flush_inc : chunk_inc;
      desc_new_ctl.flags[FlagScatterOor] = walk_q.pend_oor;
      desc_new_ctl.last                  = s_flush_act && cmd_end;
      if (s_poison_act) begin
        desc_new_ctl.poison = 1'b1;
        // The marker's code: a parity error in the index or source entry
        // that poisons the unit.
        desc_new_ctl.perr   = idx_head_perr || (s_src_poison && src_head_perr);
        desc_new_ctl.wr_inc = '0;
        desc_new_ctl.flags  = '0;
      end else if (s_run_commit) begin
        desc_new_ctl.write         = 1'b1;
        desc_new_steer.run         = 1'b1;
        desc_new_steer.rd          = s_need_rd;
        desc_new_ctl.fwd           = !s_full && fwd_hit;
        desc_new_ctl.fwd_dist      = fwd_dist;
        desc_new_data.payload.word = run_buf_q;
        desc_new_data.mask         = walk_q.run_hit;
      end
    end
  end

  // Walk state, budget refunds ----------------------------------------------
  always_comb begin
    walk_d  = walk_q;
    refund  = '0;
    idx_pop = 1'b0;
    src_pop = 1'b0;
    if (seq_gs_start_i) begin
      walk_d = '0;
      walk_d.unit_first = start_info.ew16 ? {seq_gs_next_step_i[StepW-3:0], 2'b00} :
          {seq_gs_next_step_i[StepW-4:0], 3'b000};
    end else if (g_fire && g_tail_act) begin
      walk_d.tail_done = 1'b1;
      walk_d.reg_begun = 1'b1;
      walk_d.reg_used  = g_used_after;
    end else if (g_fire && g_chunk_act) begin
      walk_d.pos       = entry_done ? '0 : chunk_end[1:0];
      walk_d.ref_valid = cw_valid;
      walk_d.ref_addr  = cw_addr;
      idx_pop          = entry_done;
      if (g_unit_end) begin
        walk_d.reg_begun = 1'b0;
        walk_d.tail_done = 1'b0;
        walk_d.reg_oor   = 1'b0;
        walk_d.reg_used  = '0;
        refund           = BudgetW'(g_close_left);
      end else begin
        walk_d.reg_begun = 1'b1;
        walk_d.reg_oor   = walk_q.reg_oor || chunk_oor;
        walk_d.reg_used  = g_used_after;
      end
    end else if (s_fire && s_chunk_act) begin
      walk_d.pos        = entry_done ? '0 : chunk_end[1:0];
      walk_d.ref_valid  = cw_valid;
      walk_d.ref_addr   = cw_addr;
      walk_d.run_hit    = s_hit_next;
      walk_d.unit_first = s_chunk_ends_run ? cur_elem : walk_q.unit_first;
      walk_d.pend_any   = 1'b1;
      walk_d.pend_oor   = (s_chunk_ends_run ? 1'b0 : walk_q.pend_oor) || chunk_oor;
      idx_pop           = entry_done;
      src_pop           = entry_done && idx_head.reg_last_word;
      if (s_first_of_reg && walk_q.reg_open) begin
        refund = BudgetW'(s_prev_left);
      end
      walk_d.reg_open = 1'b1;
      walk_d.reg_used = s_used_after;
      // Once its last element is walked a register can be charged at most one
      // more run (merge read and write): the rest of its reservation returns.
      if (s_reg_walked) begin
        refund = refund + BudgetW'(s_walked_left);
        walk_d.reg_used = worst - WorstW'(2);
      end
    end else if (s_fire && s_close_act) begin
      walk_d.ref_valid  = 1'b0;
      walk_d.unit_first = cur_elem;
      walk_d.pend_any   = 1'b0;
      walk_d.pend_oor   = 1'b0;
      walk_d.run_hit    = '0;
    end else if (s_fire && s_flush_act) begin
      walk_d.ref_valid  = 1'b0;
      walk_d.unit_first = end_elem;
      walk_d.pend_any   = 1'b0;
      walk_d.pend_oor   = 1'b0;
      walk_d.run_hit    = '0;
      walk_d.reg_open   = 1'b0;
      walk_d.reg_used   = '0;
      refund            = walk_q.reg_open ? BudgetW'(s_prev_left) : '0;
    end
  end

  assign walk_en = seq_gs_start_i || walk_fire;

  logic walk_mismatch;

  iv_tmr_reg #(
      .WIDTH($bits(walk_t))
  ) u_walk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (walk_en),
      .d_i       (walk_d),
      .q_o       (walk_q),
      .mismatch_o(walk_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (s_fire && s_chunk_act) begin
      run_buf_q <= s_buf_next;
    end
  end

  // Forwarding window tags: shifted by every scatter run the walk commits; a
  // command's first slice drops the channel's older entries.
  fwd_tag_t [FwdDepth-1:0] fwd_tag_d;
  logic                    fwd_tag_en;
  logic                    fwd_clear;
  logic                    fwd_tag_mismatch;

  assign fwd_clear  = seq_gs_start_i && (seq_gs_next_step_i == '0);
  assign fwd_tag_en = fwd_clear || (s_fire && s_run_commit);

  always_comb begin
    fwd_tag_d = fwd_tag_q;
    if (fwd_clear) begin
      for (int unsigned slot = 0; slot < FwdDepth; slot++) begin
        if (fwd_tag_q[slot].chan == seq_gs_chan_i) begin
          fwd_tag_d[slot].valid = 1'b0;
        end
      end
    end else begin
      for (int slot = FwdDepth - 1; slot > 0; slot--) begin
        fwd_tag_d[slot] = fwd_tag_q[slot-1];
      end
      fwd_tag_d[0].valid = 1'b1;
      fwd_tag_d[0].chan  = ctx_q.chan;
      fwd_tag_d[0].addr  = walk_q.ref_addr;
    end
  end

  iv_tmr_reg #(
      .WIDTH($bits(fwd_tag_t) * FwdDepth)
  ) u_fwd_tag (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fwd_tag_en),
      .d_i       (fwd_tag_d),
      .q_o       (fwd_tag_q),
      .mismatch_o(fwd_tag_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Slice state, budget, fetch position
  // ---------------------------------------------------------------------------
  gs_slice_t               slice_d;
  logic                    slice_en;
  logic                    slice_mismatch;
  logic      [BudgetW-1:0] budget_d;
  logic                    budget_en;
  logic                    budget_mismatch;
  logic      [  StepW-1:0] fetch_reg_d;
  logic                    fetch_reg_en;
  logic                    fetch_reg_mismatch;
  logic      [        1:0] fetch_sub_d;
  logic                    fetch_sub_en;
  logic                    fetch_sub_mismatch;

  always_comb begin
    slice_d = slice_q;
    if (seq_gs_start_i) begin
      slice_d.active = 1'b1;
      slice_d.ending = 1'b0;
      slice_d.dead   = 1'b0;
      slice_d.gen    = slice_q.gen + GenW'(1);
    end else begin
      if (done || abandon) begin
        slice_d.active = 1'b0;
      end
      if (end_set) begin
        slice_d.ending = 1'b1;
      end else if (slice_q.ending && !seq_gs_pre_live_i) begin
        // The preload went away before the slice ended: carry on.
        slice_d.ending = 1'b0;
      end
      if (dead_set) begin
        slice_d.dead = 1'b1;
      end
    end
  end

  assign slice_en = seq_gs_start_i || done || abandon || end_set || dead_set ||
      (slice_q.ending && !seq_gs_pre_live_i);

  iv_tmr_reg #(
      .WIDTH($bits(gs_slice_t))
  ) u_slice (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (slice_en),
      .d_i       (slice_d),
      .q_o       (slice_q),
      .mismatch_o(slice_mismatch)
  );

  // The three outcomes are summed from flops; the fetch decision only selects.
  logic [BudgetW-1:0] budget_kept;
  logic [BudgetW-1:0] budget_started;
  logic [BudgetW-1:0] budget_rolled;

  assign budget_kept    = budget_q + refund_q;
  assign budget_started = budget_kept - BudgetW'(worst);
  assign budget_rolled  = budget_started + budget_full;

  always_comb begin
    if (seq_gs_start_i) begin
      budget_d = slice_budget(start_worst) - (start_load ? BudgetW'(start_worst) : '0);
    end else if (rollover) begin
      budget_d = budget_rolled;
    end else if (fetch_reg_start) begin
      budget_d = budget_started;
    end else begin
      budget_d = budget_kept;
    end
  end

  assign budget_en = seq_gs_start_i || fetch_reg_start || (refund_q != '0);

  // Refunds reach the budget a cycle after the walk closes a register, which
  // keeps the walk's decision out of the budget adder.
  logic refund_mismatch;

  iv_tmr_reg #(
      .WIDTH(BudgetW)
  ) u_refund (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (seq_gs_start_i ? '0 : refund),
      .q_o       (refund_q),
      .mismatch_o(refund_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(BudgetW)
  ) u_budget (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (budget_en),
      .d_i       (budget_d),
      .q_o       (budget_q),
      .mismatch_o(budget_mismatch)
  );

  assign fetch_reg_d = seq_gs_start_i ? seq_gs_next_step_i + StepW'(start_load && start_single) :
      fetch_reg_q + StepW'(1);
  assign fetch_reg_en = seq_gs_start_i || fetch_reg_end;

  iv_tmr_reg #(
      .WIDTH(StepW)
  ) u_fetch_reg (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fetch_reg_en),
      .d_i       (fetch_reg_d),
      .q_o       (fetch_reg_q),
      .mismatch_o(fetch_reg_mismatch)
  );

  assign fetch_sub_d = seq_gs_start_i ? 2'(start_load && !start_single) :
      (fetch_reg_end ? '0 : fetch_sub_q + 2'd1);
  assign fetch_sub_en = seq_gs_start_i || fetch_load;

  iv_tmr_reg #(
      .WIDTH(2)
  ) u_fetch_sub (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (fetch_sub_en),
      .d_i       (fetch_sub_d),
      .q_o       (fetch_sub_q),
      .mismatch_o(fetch_sub_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Request register: front reads first, then the walk's back read; an
  // ungranted request of a dropped or dead channel is withdrawn.
  // ---------------------------------------------------------------------------
  logic    back_load;
  logic    req_load;
  logic    req_kill;
  logic    req_valid_en;
  gs_req_t back_req;
  gs_req_t req_d;
  logic    req_valid_mismatch;
  logic    req_mismatch;
  logic    withdraw_idx;
  logic    withdraw_src;
  logic    withdraw_back;

  assign back_load = walk_rd;
  assign req_load = start_load || fetch_load || back_load;
  assign req_kill  = req_valid_q && !arb_gs_grant_i &&
      (!seq_gs_run_i || aborted_q[req_q.tag.chan] || sched_gs_abort_i[req_q.tag.chan]);
  assign req_valid_en = req_free || req_kill;

  always_comb begin
    back_req              = '0;
    back_req.addr         = walk_rd_addr;
    back_req.tag.chan     = ctx_q.chan;
    back_req.tag.opnd     = walk_rd_opnd;
    // A back read names its descriptor, so a withdrawn one can be cancelled.
    back_req.tag.dest     = RegAddrW'(desc_wr_ptr);
    back_req.tag.step_end = 1'b0;
  end

  assign req_d = start_load ? start_req : (fetch_load ? fetch_req : back_req);

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_req_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (req_valid_en),
      .d_i       (req_load),
      .q_o       (req_valid_q),
      .mismatch_o(req_valid_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH($bits(gs_req_t))
  ) u_req (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (req_load),
      .d_i       (req_d),
      .q_o       (req_q),
      .mismatch_o(req_mismatch)
  );

  assign gs_arb_valid_o = req_valid_q;

  always_comb begin
    gs_arb_req_o      = '0;
    gs_arb_req_o.we   = 1'b0;
    gs_arb_req_o.addr = req_q.addr;
    gs_arb_req_o.tag  = req_q.tag;
  end

  assign withdraw_idx  = req_kill && req_q.tag.step_end && (req_q.tag.opnd == OPND_VS2);
  assign withdraw_src  = req_kill && req_q.tag.step_end && (req_q.tag.opnd == OPND_VS1);
  assign withdraw_back = req_kill && !req_q.tag.step_end;

  // ---------------------------------------------------------------------------
  // Read counters: front reads in flight per queue, back reads from load to
  // the assembly
  // ---------------------------------------------------------------------------
  logic [IdxCntW-1:0] idx_resv_d;
  logic [SrcCntW-1:0] src_resv_d;
  logic [RspCntW-1:0] back_cnt_d;
  logic               idx_resv_mismatch;
  logic               src_resv_mismatch;
  logic               back_cnt_mismatch;
  logic               a_rsp_pop;

  assign idx_resv_d = idx_resv_q + IdxCntW'((fetch_load && !fetch_is_src) || (start_load && start_gather)) - IdxCntW'(rsp_idx) -
      IdxCntW'(withdraw_idx);
  assign src_resv_d = src_resv_q + SrcCntW'((fetch_load && fetch_is_src) || (start_load && !start_gather)) - SrcCntW'(rsp_src) -
      SrcCntW'(withdraw_src);
  assign back_cnt_d = back_cnt_q + RspCntW'(back_load) - RspCntW'(a_rsp_pop) -
      RspCntW'(withdraw_back);

  iv_tmr_reg #(
      .WIDTH(IdxCntW)
  ) u_idx_resv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (idx_resv_d),
      .q_o       (idx_resv_q),
      .mismatch_o(idx_resv_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(SrcCntW)
  ) u_src_resv (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (src_resv_d),
      .q_o       (src_resv_q),
      .mismatch_o(src_resv_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(RspCntW)
  ) u_back_cnt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (back_cnt_d),
      .q_o       (back_cnt_q),
      .mismatch_o(back_cnt_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  logic                            idx_mismatch;
  logic                            src_mismatch;
  logic                            rsp_mismatch;
  logic                            desc_mismatch;
  logic                            idx_found;
  logic                            src_found;
  logic                            rsp_found_unused;
  logic                            desc_found_unused;
  logic     [$clog2(IdxDepth)-1:0] idx_rd_unused;
  logic     [$clog2(IdxDepth)-1:0] idx_wr_unused;
  logic     [$clog2(SrcDepth)-1:0] src_rd_unused;
  logic     [$clog2(SrcDepth)-1:0] src_wr_unused;
  logic     [         RspPtrW-1:0] rsp_rd_unused;
  logic     [         RspPtrW-1:0] rsp_wr_unused;
  logic                            a_fire;
  logic                            queue_flush;
  src_ent_t                        rsp_new;

  // A start drops whatever the last slice left in the front queues (only an
  // abandoned slice leaves anything).
  assign queue_flush = seq_gs_start_i;
  assign rsp_new.poison = pool_gs_rsp_i.uncorrectable;
  assign rsp_new.word = pool_gs_rsp_i.data;

  iv_gs_fifo #(
      .DEPTH   (IdxDepth),
      .WIDTH   ($bits(idx_ent_t)),
      .HEAD_REG(1'b1)
  ) u_idx_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (queue_flush),
      .push_i        (idx_push),
      .push_data_i   (idx_new),
      .pop_i         (idx_pop),
      .head_valid_o  (idx_head_valid),
      .head_data_o   (idx_head),
      .head_perr_o   (idx_head_perr),
      .found_o       (idx_found),
      .count_o       (idx_cnt),
      .rd_ptr_o      (idx_rd_unused),
      .wr_ptr_o      (idx_wr_unused),
      .tmr_mismatch_o(idx_mismatch)
  );

  iv_gs_fifo #(
      .DEPTH   (SrcDepth),
      .WIDTH   ($bits(src_ent_t)),
      .HEAD_REG(1'b1)
  ) u_src_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (queue_flush),
      .push_i        (src_push),
      .push_data_i   (rsp_new),
      .pop_i         (src_pop),
      .head_valid_o  (src_head_valid),
      .head_data_o   (src_head),
      .head_perr_o   (src_head_perr),
      .found_o       (src_found),
      .count_o       (src_cnt),
      .rd_ptr_o      (src_rd_unused),
      .wr_ptr_o      (src_wr_unused),
      .tmr_mismatch_o(src_mismatch)
  );

  assign src_head_poison = src_head.poison;
  assign src_head_word   = src_head.word;

  iv_gs_fifo #(
      .DEPTH   (RspDepth),
      .WIDTH   ($bits(src_ent_t)),
      .HEAD_REG(1'b0)
  ) u_rsp_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (1'b0),
      .push_i        (rsp_q_push),
      .push_data_i   (rsp_new),
      .pop_i         (rsp_q_pop),
      .head_valid_o  (rsp_head_unused),
      .head_data_o   (rsp_head),
      .head_perr_o   (rsp_head_perr),
      .found_o       (rsp_found_unused),
      .count_o       (rsp_cnt),
      .rd_ptr_o      (rsp_rd_unused),
      .wr_ptr_o      (rsp_wr_unused),
      .tmr_mismatch_o(rsp_mismatch)
  );

  assign rsp_head_poison = rsp_head.poison;
  assign rsp_head_word   = rsp_head.word;

  desc_pay_t desc_new_pay;

  assign desc_new_pay.ctl  = desc_new_ctl;
  assign desc_new_pay.data = desc_new_data;

  iv_gs_fifo #(
      .DEPTH   (DescDepth),
      .WIDTH   ($bits(desc_pay_t)),
      .HEAD_REG(1'b0)
  ) u_desc_fifo (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (1'b0),
      .push_i        (desc_push),
      .push_data_i   (desc_new_pay),
      .pop_i         (a_fire),
      .head_valid_o  (desc_head_unused),
      .head_data_o   (desc_head),
      .head_perr_o   (desc_head_perr),
      .found_o       (desc_found_unused),
      .count_o       (desc_cnt),
      .rd_ptr_o      (desc_rd_ptr),
      .wr_ptr_o      (desc_wr_ptr),
      .tmr_mismatch_o(desc_mismatch)
  );

  assign desc_head_ctl  = desc_head.ctl;
  assign desc_head_data = desc_head.data;

  // Descriptor fields that pace the assembly, TMR per slot beside the queue,
  // and the cancel bits: a back read withdrawn before its grant gets no
  // response; its descriptor is marked so the assembly does not wait for one.
  desc_steer_t [DescDepth-1:0] steer_q;
  desc_steer_t [DescDepth-1:0] steer_d;
  logic                        steer_mismatch;
  logic        [DescDepth-1:0] cancel_d;
  logic                        cancel_en;
  logic                        cancel_mismatch;

  always_comb begin
    steer_d = steer_q;
    steer_d[desc_wr_ptr] = desc_new_steer;
  end

  iv_tmr_reg #(
      .WIDTH($bits(desc_steer_t) * DescDepth)
  ) u_steer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (desc_push),
      .d_i       (steer_d),
      .q_o       (steer_q),
      .mismatch_o(steer_mismatch)
  );

  assign desc_head_steer = steer_q[desc_rd_ptr];

  always_comb begin
    cancel_d = cancel_q;
    if (desc_push) begin
      cancel_d[desc_wr_ptr] = 1'b0;
    end
    if (withdraw_back) begin
      cancel_d[req_q.tag.dest[DescPtrW-1:0]] = 1'b1;
    end
  end

  assign cancel_en = desc_push || withdraw_back;

  iv_tmr_reg #(
      .WIDTH(DescDepth)
  ) u_cancel (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cancel_en),
      .d_i       (cancel_d),
      .q_o       (cancel_q),
      .mismatch_o(cancel_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Assembly: descriptors in walk order, each with its response when it has
  // a read; a unit's last descriptor loads the output register.
  // ---------------------------------------------------------------------------
  logic             a_valid;
  logic             a_cancel;
  logic             a_need_rsp;
  logic             a_out_free;
  logic             a_unit_bad;
  logic             a_unit_dead;
  logic             a_rsp_queued;
  logic             a_rsp_perr;
  logic             a_fwd_use;
  logic             a_fwd_perr;
  logic             a_perr;
  logic [DataW-1:0] a_src_word;
  logic [DataW-1:0] a_gather_word;
  logic [DataW-1:0] a_base_word;
  logic [DataW-1:0] a_scatter_word;
  logic [DataW-1:0] a_unit_word;
  logic [CodeW-1:0] a_codeword;
  logic             a_out_load;
  logic             poison_acc_d;
  logic             poison_acc_mismatch;
  logic             perr_acc_q;
  logic             perr_acc_d;
  logic             perr_acc_mismatch;
  logic             out_offer;

  assign a_valid = (desc_cnt != '0);
  assign a_cancel = cancel_q[desc_rd_ptr];
  assign a_need_rsp = desc_head_steer.rd && !a_cancel;
  assign a_out_free = !out_valid_q || (out_offer && wq_gs_ready_i);
  assign a_rsp_queued = (rsp_cnt != '0);
  assign a_rsp_ready = a_rsp_queued || rsp_back;
  assign a_rsp_word = a_rsp_queued ? rsp_head_word : pool_gs_rsp_i.data;
  assign a_rsp_poison = a_rsp_queued ? rsp_head_poison : pool_gs_rsp_i.uncorrectable;
  // A response the assembly takes in its own cycle does not enter the queue.
  assign rsp_q_push = rsp_back && !(a_rsp_pop && !a_rsp_queued);
  assign rsp_q_pop = a_rsp_pop && a_rsp_queued;

  assign a_fire = a_valid && (!a_need_rsp || a_rsp_ready) &&
      (!desc_head_steer.unit_end || a_out_free);
  assign a_rsp_pop = a_fire && a_need_rsp;

  // Gather: a chunk's source is the response word, or the word held from the
  // chunk before when it shares that word.
  assign a_src_word = (desc_head_steer.rd && !desc_head_ctl.tail) ? a_rsp_word : held_q;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      logic [7:0] lane_value;
      if (desc_head_data.payload.lanes.zero[byte_index]) begin
        lane_value = '0;
      end else if (desc_head_ctl.tail) begin
        lane_value = a_rsp_word[byte_index*8+:8];
      end else begin
        lane_value = a_src_word[desc_head_data.payload.lanes.sel[byte_index]*8+:8];
      end
      a_gather_word[byte_index*8+:8] = desc_head_data.mask[byte_index] ? lane_value :
          asm_q[byte_index*8+:8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire && !desc_head_ctl.scatter) begin
      asm_q <= a_gather_word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire && a_need_rsp && !desc_head_ctl.scatter && !desc_head_ctl.tail) begin
      held_q <= a_rsp_word;
    end
  end

  // Scatter: the run's lanes over its base (read, forwarded or not needed).
  always_comb begin
    if (desc_head_steer.rd) begin
      a_base_word = a_rsp_word;
    end else if (desc_head_ctl.fwd) begin
      a_base_word = fwd_word_q[desc_head_ctl.fwd_dist][DataW-1:0];
    end else begin
      a_base_word = '0;
    end
  end

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      a_scatter_word[byte_index*8+:8] = desc_head_data.mask[byte_index] ?
          desc_head_data.payload.word[byte_index*8+:8] : a_base_word[byte_index*8+:8];
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_fire && desc_head_steer.run) begin
      fwd_word_q[0] <= {^a_scatter_word, a_scatter_word};
      for (int unsigned slot = 1; slot < FwdDepth; slot++) begin
        fwd_word_q[slot] <= fwd_word_q[slot-1];
      end
    end
  end

  assign a_unit_word = desc_head_ctl.scatter ? a_scatter_word : a_gather_word;

  iv_secded_enc u_enc (
      .data_i    (a_unit_word),
      .codeword_o(a_codeword)
  );

  // Parity checks of the entries the assembly takes: its descriptor, a queued
  // response, a forwarding word. They only feed flops (the unit's error
  // accumulator and the output register), never this cycle's decisions: the
  // output register turns the unit into the marker a cycle later.
  assign a_rsp_perr = a_need_rsp && a_rsp_queued && rsp_head_perr;
  assign a_fwd_use = !desc_head_steer.rd && desc_head_ctl.fwd;
  assign a_fwd_perr = a_fwd_use && (^fwd_word_q[desc_head_ctl.fwd_dist]);
  assign a_perr = desc_head_perr || a_rsp_perr || a_fwd_perr;

  // Poison of the write unit: a poisoned word, a cancelled read or a walk
  // poison anywhere in its descriptors; beside it, whether a parity error
  // was met (found here, or found by the walk and carried as its poison).
  assign poison_acc_d = (desc_head_ctl.unit_start ? 1'b0 : poison_acc_q) ||
      desc_head_ctl.poison || (desc_head_steer.rd && (a_cancel || a_rsp_poison));
  assign perr_acc_d = (desc_head_ctl.unit_start ? 1'b0 : perr_acc_q) || a_perr ||
      (desc_head_ctl.poison && desc_head_ctl.perr);

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_poison_acc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (a_fire),
      .d_i       (poison_acc_d),
      .q_o       (poison_acc_q),
      .mismatch_o(poison_acc_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_perr_acc (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (a_fire),
      .d_i       (perr_acc_d),
      .q_o       (perr_acc_q),
      .mismatch_o(perr_acc_mismatch)
  );

  assign a_unit_bad  = poison_acc_d;
  assign a_unit_dead = aborted_q[desc_head_steer.chan] || sched_gs_abort_i[desc_head_steer.chan];
  assign a_out_load  = a_fire && desc_head_steer.unit_end;

  // ---------------------------------------------------------------------------
  // Output register, abort state and report
  // ---------------------------------------------------------------------------
  out_ctl_t                   out_ctl_d;
  out_ctl_t                   out_ctl_load;
  out_ctl_t                   out_ctl_marker;
  logic                       out_ctl_en;
  logic                       out_valid_d;
  logic                       out_valid_en;
  logic                       out_valid_mismatch;
  logic                       out_ctl_mismatch;
  logic                       abort_now;
  logic     [MaxChannels-1:0] aborted_d;
  logic                       aborted_en;
  logic                       aborted_mismatch;
  logic                       abort_valid_mismatch;
  logic                       abort_chan_mismatch;

  // Entries of a dead channel leave without a write and without last. A
  // poisoned unit, or one that met a parity error, of a live channel waits
  // one cycle in the register: there it becomes the marker and the abort is
  // reported, so the report reaches the scheduler before the marker can
  // retire, and the parity checks never reach this cycle's load decision.
  always_comb begin
    out_ctl_load      = '0;
    out_ctl_load.chan = desc_head_steer.chan;
    out_ctl_load.addr = desc_head_ctl.addr;
    if (a_unit_dead) begin
      out_ctl_load.dead = 1'b1;
    end else begin
      out_ctl_load.write      = desc_head_ctl.write;
      out_ctl_load.last       = desc_head_ctl.last;
      out_ctl_load.flags      = desc_head_ctl.flags;
      out_ctl_load.wr_inc     = desc_head_ctl.wr_inc;
      out_ctl_load.abort_pend = a_unit_bad || perr_acc_d;
      out_ctl_load.perr       = perr_acc_d;
    end
  end

  always_comb begin
    out_ctl_marker            = out_ctl_q;
    out_ctl_marker.write      = 1'b0;
    out_ctl_marker.last       = 1'b1;
    out_ctl_marker.aborted    = 1'b1;
    out_ctl_marker.flags      = '0;
    out_ctl_marker.wr_inc     = '0;
    out_ctl_marker.abort_pend = 1'b0;
  end

  assign abort_now    = out_valid_q && out_ctl_q.abort_pend;
  assign out_offer    = out_valid_q && !out_ctl_q.abort_pend;
  assign out_ctl_d    = abort_now ? out_ctl_marker : out_ctl_load;
  assign out_ctl_en   = a_out_load || abort_now;
  assign out_valid_d  = a_out_load;
  assign out_valid_en = a_out_load || (out_offer && wq_gs_ready_i);

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_out_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (out_valid_en),
      .d_i       (out_valid_d),
      .q_o       (out_valid_q),
      .mismatch_o(out_valid_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH($bits(out_ctl_t))
  ) u_out_ctl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (out_ctl_en),
      .d_i       (out_ctl_d),
      .q_o       (out_ctl_q),
      .mismatch_o(out_ctl_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (a_out_load) begin
      out_code_q <= a_codeword;
    end
  end

  assign gs_wq_valid_o = out_offer;

  always_comb begin
    gs_wq_entry_o          = '0;
    gs_wq_entry_o.write    = out_ctl_q.write;
    gs_wq_entry_o.last     = out_ctl_q.last;
    gs_wq_entry_o.aborted  = out_ctl_q.aborted;
    gs_wq_entry_o.flags    = out_ctl_q.flags;
    gs_wq_entry_o.wr_inc   = out_ctl_q.wr_inc;
    gs_wq_entry_o.chan     = out_ctl_q.chan;
    gs_wq_entry_o.addr     = RegAddrW'(out_ctl_q.addr);
    gs_wq_entry_o.codeword = out_code_q;
  end

  // A channel is marked aborted with its marker and cleared by the first
  // slice of its next command.
  always_comb begin
    aborted_d = aborted_q;
    if (fwd_clear) begin
      aborted_d[seq_gs_chan_i] = 1'b0;
    end
    if (abort_now) begin
      aborted_d[out_ctl_q.chan] = 1'b1;
    end
  end

  assign aborted_en = fwd_clear || abort_now;

  iv_tmr_reg #(
      .WIDTH(MaxChannels)
  ) u_aborted (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (aborted_en),
      .d_i       (aborted_d),
      .q_o       (aborted_q),
      .mismatch_o(aborted_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_abort_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (abort_now || abort_valid_q),
      .d_i       (abort_now),
      .q_o       (abort_valid_q),
      .mismatch_o(abort_valid_mismatch)
  );

  iv_tmr_reg #(
      .WIDTH(ChanW + 1)
  ) u_abort_chan (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (abort_now),
      .d_i       ({out_ctl_q.perr, out_ctl_q.chan}),
      .q_o       ({abort_perr_q, abort_chan_q}),
      .mismatch_o(abort_chan_mismatch)
  );

  assign gs_sched_abort_valid_o = abort_valid_q;
  assign gs_sched_abort_chan_o  = abort_chan_q;
  assign gs_sched_abort_code_o  = abort_perr_q ? ERR_GS_PARITY : ERR_UNCORRECTABLE;

  // Parity errors found: at an entry's move into the index or source head,
  // or in an entry the assembly takes (a forwarding word only for a live
  // unit: later units of an aborted command may take the same word again).
  // Several found in one cycle give one pulse.
  logic perr_found_d;
  logic perr_found_mismatch;

  assign perr_found_d = idx_found || src_found ||
      (a_fire && (desc_head_perr || a_rsp_perr || (a_fwd_perr && !a_unit_dead)));

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_perr_found (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (1'b1),
      .d_i       (perr_found_d),
      .q_o       (perr_found_q),
      .mismatch_o(perr_found_mismatch)
  );

  assign gs_fe_parity_err_o   = perr_found_q;

  // ---------------------------------------------------------------------------
  // Sequencer outputs
  // ---------------------------------------------------------------------------
  assign gs_seq_credit_take_o = walk_commit;
  assign gs_seq_done_o        = done;
  assign gs_seq_next_step_o   = fetch_reg_q;
  assign gs_seq_all_issued_o  = cmd_end;

  // Fields the unit does not use: the tag, scalar form and execution class of
  // other operations, other requesters' response fields.
  logic unused_fields;
  assign unused_fields = ^{start_info.tag, start_info.scalar_form, pool_gs_rsp_i.addr,
                           pool_gs_rsp_i.codeword, pool_gs_rsp_i.corrected,
                           pool_gs_rsp_i.syndrome, pool_gs_rsp_i.stale, idx_rd_unused,
                           idx_wr_unused, rsp_head_unused, desc_head_unused, src_rd_unused,
                           src_wr_unused, rsp_rd_unused, rsp_wr_unused, rsp_found_unused,
                           desc_found_unused, NREG};

  assign tmr_mismatch_o = ctx_mismatch | slice_mismatch | budget_mismatch | fetch_reg_mismatch |
      fetch_sub_mismatch | walk_mismatch | fwd_tag_mismatch | req_valid_mismatch | req_mismatch |
      idx_resv_mismatch | src_resv_mismatch | back_cnt_mismatch | idx_mismatch | src_mismatch |
      rsp_mismatch | desc_mismatch | steer_mismatch | cancel_mismatch | refund_mismatch |
      end_elem_mismatch | poison_acc_mismatch | perr_acc_mismatch | out_valid_mismatch |
      out_ctl_mismatch | aborted_mismatch | abort_valid_mismatch | abort_chan_mismatch |
      perr_found_mismatch;

endmodule
