===============
Unit interfaces
===============

Every unit is one module in one file, ``rtl/<module>.sv``; types are from
``iv_pkg`` (``rtl/iv_pkg.sv``). Port names follow source_destination_meaning
with an ``_i``/``_o`` direction suffix. ``clk_i`` and ``rst_ni`` (synchronised
active-low reset) are on every sequential unit and omitted below. Handshakes
are valid/grant or valid/ready: a transfer happens in a cycle where both are
high, valid never waits for the other side, and a request's fields stay
stable while it waits.

Parameters passed down from the top: ``CHANNELS``, ``NREG``, ``SLICE``,
``FIFO_DEPTH``, ``SCRUB_INTERVAL`` (``int unsigned``). Package constants:
``WqDepth = 8``, ``FixDepth = 4``.

Wrappers and primitives
=======================

iv_reset_sync
  ``input rst_ni`` (asynchronous), ``output rst_sync_no``: two flops,
  asserted asynchronously, released on the second clock edge.

iv_tmr_reg #(WIDTH, logic [WIDTH-1:0] RESET_VALUE = '0)
  ``input en_i``, ``input [WIDTH-1:0] d_i``, ``output [WIDTH-1:0] q_o``
  (voted), ``output mismatch_o`` (combinational: some copy differs from the
  vote). Three ``(* keep *)`` copies, asynchronous reset to RESET_VALUE, every
  copy loads ``en_i ? d_i : q_o`` each cycle.

iv_secded_enc
  ``input [63:0] data_i``, ``output [71:0] codeword_o``. Combinational.

iv_secded_dec
  ``input [71:0] codeword_i``, ``output [63:0] data_o`` (corrected),
  ``output [71:0] codeword_o`` (corrected), ``output [7:0] syndrome_o``,
  ``output corrected_o``, ``output uncorrectable_o``. Combinational.

iv_sram_wrap #(NREG)
  ``input cs_i``, ``input we_i``, ``input [12:0] addr_i``,
  ``input [71:0] wdata_i``, ``output [71:0] rdata_o`` (macro output, valid
  the cycle after a read). Instantiates RM_IHPSG13_1P_<NREG>x64_c2_bm_bist
  (data) and the matching check-bit macro (512x8_c3, 256x8_c3, 1024x8_c2);
  bit masks all ones, BIST disabled, A_DLY = 1.

Pool subsystem
==============

iv_port_arb
  ``input init_done_i``,
  ``input [NumSrc-1:0] src_arb_valid_i``, ``input pool_req_t src_arb_req_i [NumSrc]``
  (index by ``src_e``), ``output [NumSrc-1:0] arb_src_grant_o`` (one-hot or
  zero), ``output pool_grant_t arb_pool_grant_o``. Combinational fixed
  priority in ``src_e`` order; before ``init_done_i`` only SRC_INIT.

iv_pool #(NREG)
  ``input pool_grant_t arb_pool_grant_i``, ``output pool_rsp_t pool_rsp_o``
  (registered; a read granted in t is visible in t+3, ``stale`` set when a
  write to the same address was granted in t+1 or t+2),
  ``output pool_dp_valid_dec_o``, ``output src_e pool_dp_src_dec_o``,
  ``output cmd_tag_t pool_dp_tag_dec_o`` (the read in its decode stage, t+2,
  straight from the capture flops).

iv_fix_queue
  ``input pool_rsp_t pool_fix_rsp_i``, ``input pool_grant_t arb_fix_grant_i``
  (the cycle's granted access, to drop entries on matching writes),
  ``output fix_arb_valid_o``, ``output pool_req_t fix_arb_req_o``; the
  queue recognises its own grant as ``arb_fix_grant_i.valid && src ==
  SRC_FIX``.
  ``output fix_fe_writeback_o`` (pulse per write-back granted),
  ``output fix_fe_drop_o`` (pulse when a correctable read is dropped because
  the queue is full). Enqueue: ``valid && corrected && !uncorrectable &&
  !stale`` and no write to the address granted in the same cycle.

iv_scrubber #(NREG, SCRUB_INTERVAL)
  ``input fe_scrub_enable_i``, ``input init_done_i``,
  ``output scrub_arb_valid_o``, ``output pool_req_t scrub_arb_req_o`` (read),
  ``input arb_scrub_grant_i``, ``input pool_rsp_t pool_scrub_rsp_i``,
  ``output [12:0] scrub_fe_addr_o``, ``output [31:0] scrub_fe_sweeps_o``,
  ``output [31:0] scrub_fe_uncorr_count_o``, ``output [12:0]
  scrub_fe_last_addr_o``, ``output [7:0] scrub_fe_last_syndrome_o``,
  ``output scrub_due_o`` (a read has fallen due and is not yet granted).

iv_zeroize #(NREG)
  ``output zero_arb_valid_o``, ``output pool_req_t zero_arb_req_o`` (write of
  the all-zero codeword), ``input arb_zero_grant_i``, ``output init_done_o``.

Control path
============

iv_cmd_fifo #(FIFO_DEPTH)
  Front end: ``input fe_fifo_push_i``, ``output fifo_fe_full_o``,
  ``output [3:0] fifo_fe_level_o``, ``output fifo_fe_corrected_o``
  (registered pulse, once per corrected entry: when a refill brings it in
  with either half corrected, and at each write-back of an upset in the head
  register, or at its pop when it leaves first; not for an uncorrectable or
  flushed entry).
  Scheduler and checker (see the head contract): ``output
  fifo_sched_head_valid_o`` (entries queued and no refill under way),
  ``output cmd_t fifo_sched_head_o`` (raw), ``output
  fifo_sched_head_dirty_o``, ``output fifo_sched_head_ecc_err_o``,
  ``output cmd_t fifo_sched_head_fixed_o`` (corrected, from the head
  register's corrector: for the fields of the active command, which stays
  at its head until it retires), ``input sched_fifo_pop_i``, ``input
  sched_fifo_flush_i``.
  Command store: ``input [71:0] store_fifo_push_lo_i``, ``store_fifo_push_hi_i``
  (the push encoded), ``input store_fe_busy_i``, ``output
  fifo_store_push_o`` (the push goes into the store), ``output
  [log2(FIFO_DEPTH)-1:0] fifo_store_wr_slot_o``, ``output
  fifo_store_rd_req_o``, ``output fifo_store_rd_hi_o``, ``output
  [log2(FIFO_DEPTH)-1:0] fifo_store_rd_slot_o``, ``input
  store_fifo_rd_grant_i``, ``input store_fifo_rsp_valid_i``, ``input
  store_fifo_rsp_hi_i``, ``input [71:0] store_fifo_rsp_codeword_i``
  (corrected), ``input store_fifo_rsp_corrected_i``, ``input
  store_fifo_rsp_uncorrectable_i``. ``output tmr_mismatch_o``.
  Level, read and write pointers and refill state in ``iv_tmr_reg``. Push
  while full, pop without a valid head and a push into the store while busy
  are ignored (and asserted against).

iv_cmd_store #(CHANNELS, FIFO_DEPTH)
  ``input [CHANNELS-1:0] fe_fifo_push_i``, ``input cmd_t fe_fifo_cmd_i``,
  ``output [71:0] store_fifo_push_lo_o``, ``store_fifo_push_hi_o``,
  ``output store_fe_busy_o`` (to the front end: hold STALL while high; high
  in the cycle after a store push), the per-channel
  store ports of ``iv_cmd_fifo`` as ``[CHANNELS]`` vectors and arrays
  (``store_fifo_rsp_*`` shared, with a one-hot ``store_fifo_rsp_valid_o``),
  ``output tmr_mismatch_o``. Holds the push encoders, the push buffer, the
  port arbitration, ``iv_store_sram_wrap`` and the refill capture flops and
  corrector.

iv_store_sram_wrap #(WORDS)
  ``input cs_i``, ``input we_i``, ``input [log2(WORDS)-1:0] addr_i``,
  ``input [71:0] wdata_i``, ``output [71:0] rdata_o`` (one-cycle read, held
  until the next read). Data bits in RM_IHPSG13_1P_64x64 (WORDS <= 64) or
  RM_IHPSG13_1P_256x64 (<= 256), check bits in flops.

Head contract (FIFO to scheduler and group checker)
  ``fifo_sched_head_o`` carries the head register's raw data bits, not
  corrected ones, so that no corrector sits on the start decision path.
  ``output fifo_sched_head_dirty_o``: the head register's syndrome is
  non-zero in either half (combinational from the head register). A dirty
  head cancels every start decision of that cycle that could depend on it:
  its own pick (a correctable dirty head is not picked, so a candidate's
  registered decode is always from clean bits) and any check that compares
  against its ranges;
  the FIFO corrects a correctable head register in place, so the next cycle
  decides on clean bits. ``fifo_sched_head_ecc_err_o``: uncorrectable in
  either half (CMD_ECC); an uncorrectable head stays dirty. The head is
  always loaded corrected from the command store (or straight from the
  push). ``fifo_sched_head_fixed_o``: the corrected head, for consumers off
  the decision path. The scheduler takes ``input [CHANNELS-1:0]
  fifo_sched_head_dirty_i``.

iv_group_checker #(CHANNELS, NREG)
  Pick: ``input cmd_t fifo_chk_head_i [CHANNELS]`` (the RAW FIFO heads, the
  nets the scheduler gets), ``input [CHANNELS-1:0] fifo_chk_head_dirty_i``,
  ``input sched_chk_pick_valid_i``, ``input [CHANNELS-1:0]
  sched_chk_pick_onehot_i`` (the scheduler's start pick, one-hot, zero
  without a pick; the scheduler never picks a correctable dirty head, so the
  decode the checker registers beside the candidate comes from clean bits).
  Every cycle the checker also registers every head's tails (plain flops with
  a parity bit and a fresh flag, not fresh when that head was dirty).
  Candidate: ``input sched_chk_valid_i``, ``input [2:0] sched_chk_chan_i``,
  ``input sched_chk_ecc_err_i``.
  Active commands: ``input [CHANNELS-1:0] sched_chk_active_i``,
  ``input [CHANNELS-1:0] sched_chk_reserved_i`` (channels holding a
  reservation older than the candidate's); their ranges come from their
  own heads (raw head fields and the registered tails). Hazards are checked
  against ``active | reserved``; the pool window query against ``active``
  only.
  Verdict (combinational, same cycle): ``output chk_verdict_e
  chk_sched_verdict_o``, ``output err_e chk_sched_err_o``, ``output
  chk_sched_cancel_o`` (the verdict must not be applied: a compared
  channel's head is dirty, its tails are not fresh or fail parity, or the
  candidate register fails parity), ``output chk_sched_zero_o`` (zero count:
  the command completes at once). ``output cmd_ranges_t chk_obs_ranges_o
  [CHANNELS]`` (every head's ranges as the compares see them, for the
  top-level checker).
  Windows (TMR registers): ``input fe_chk_win_we_i``, ``input [2:0]
  fe_chk_win_chan_i``, ``input fe_chk_win_sel_i`` (0 read, 1 write window),
  ``input [12:0] fe_chk_win_base_i``, ``input [12:0] fe_chk_win_limit_i``,
  ``input [CHANNELS-1:0] fe_chk_lock_set_i``, ``output [CHANNELS-1:0]
  chk_fe_lock_o``, ``output [12:0] chk_fe_rd_base_o [CHANNELS]``,
  ``chk_fe_rd_limit_o``, ``chk_fe_wr_base_o``, ``chk_fe_wr_limit_o`` (same
  shape). The checker writes a window whatever the lock; the front end
  refuses locked writes with ERR_O.
  Pool window lock: ``input [12:0] fe_chk_query_addr_i``, ``output
  chk_fe_query_hit_o`` (the register lies in a used range of any active
  command, or an active command's ranges are not known good this cycle).
  ``output tmr_mismatch_o``.

iv_scheduler #(CHANNELS, NREG, SLICE)
  FIFOs: ``input [CHANNELS-1:0] fifo_sched_head_valid_i``, ``input cmd_t
  fifo_sched_head_i [CHANNELS]``, ``input [3:0] fifo_sched_level_i
  [CHANNELS]`` (each FIFO's ``fifo_fe_level_o``, so the state follows the
  queue while a head is refilled), ``input [CHANNELS-1:0]
  fifo_sched_head_ecc_err_i``, ``output [CHANNELS-1:0] sched_fifo_pop_o``,
  ``output [CHANNELS-1:0] sched_fifo_flush_o``.
  Checker: the pick (``output sched_chk_pick_valid_o``, ``output
  [CHANNELS-1:0] sched_chk_pick_onehot_o``), candidate and active-range
  ports above, mirrored; the checker takes the FIFO heads from the FIFOs.
  Sequencer: ``output sched_seq_ctx_valid_o``, ``output slice_ctx_t
  sched_seq_ctx_o``, ``input seq_sched_ctx_ready_i``, ``input
  seq_sched_rpt_valid_i``, ``input slice_rpt_t seq_sched_rpt_i``,
  ``output [CHANNELS-1:0] sched_seq_abort_o`` (level while ABORTING).
  Datapath: ``output cmd_info_t sched_dp_info_o [CHANNELS]`` (active
  command of each channel, also to iv_gs_unit), ``input dp_sched_abort_valid_i``, ``input [2:0]
  dp_sched_abort_chan_i``, ``input err_e dp_sched_abort_code_i``,
  ``input gs_sched_abort_valid_i``, ``input [2:0] gs_sched_abort_chan_i``,
  ``input err_e gs_sched_abort_code_i`` (both may pulse in one cycle, for
  different channels; the code is UNCORRECTABLE, GS_PARITY or ACC_ECC and is
  saved with the abort and reported when the marker entry retires).
  Write queue: ``input wq_sched_retire_valid_i``, ``input [2:0]
  wq_sched_retire_chan_i``, ``input wq_sched_retire_aborted_i``,
  ``input wq_sched_write_valid_i``, ``input [2:0] wq_sched_write_chan_i``,
  ``input [12:0] wq_sched_write_inc_i`` (added to WRITTEN),
  ``input wq_sched_flag_valid_i``, ``input [2:0] wq_sched_flag_chan_i``,
  ``input [1:0] wq_sched_flags_i`` (ORed into the channel's sticky flags
  while it runs; a newly set flag is a FLAG event).
  Front end: ``input [CHANNELS-1:0] fe_sched_push_i`` (the push pulses),
  ``input [CHANNELS-1:0] fe_sched_resume_i``,
  ``fe_sched_flush_i``, ``fe_sched_clear_flags_i`` (pulses),
  ``output chan_status_t sched_fe_status_o [CHANNELS]``, ``output
  [CHANNELS-1:0] sched_fe_done_o``, ``sched_fe_error_o``,
  ``sched_fe_flag_o`` (one-cycle events, registered).
  ``input init_done_i``, ``output tmr_mismatch_o``.

Data path
=========

iv_access_seq #(SLICE)
  ``input sched_seq_ctx_valid_i``, ``input slice_ctx_t sched_seq_ctx_i``,
  ``output seq_sched_ctx_ready_o`` (the preload slot is free),
  ``output seq_sched_rpt_valid_o``, ``output slice_rpt_t seq_sched_rpt_o``
  (at most one a cycle, exactly one per context accepted),
  ``input [7:0] sched_seq_abort_i``,
  ``output seq_arb_valid_o``, ``output pool_req_t seq_arb_req_o`` (from
  flops), ``input arb_seq_grant_i``, ``input wq_seq_credit_i`` (an entry
  left the write queue), ``output seq_obs_valid_o``, ``output [2:0]
  seq_obs_chan_o`` (channel of the current slice, for measurement),
  ``output tmr_mismatch_o`` (control state is TMR).
  Gather/scatter hand-over: ``output seq_gs_start_o``, ``seq_gs_chan_o``,
  ``seq_gs_next_step_o``, ``seq_gs_run_o``, ``seq_gs_pre_live_o``,
  ``seq_gs_credit_avail_o``, ``input gs_seq_credit_take_i``,
  ``gs_seq_done_i``, ``gs_seq_next_step_i``, ``gs_seq_all_issued_i`` (see
  iv_gs_unit). While the current context is a gather or scatter the sequencer
  issues no read; it leaves the context on done or abort and reports the
  unit's progress.
  Read order of step k: VS1 (vs1_head + k), then VS2 (vs2_head + k) unless
  scalar form or vs1_head == vs2_head, then VD (the destination) only for
  the last step of an element-wise command whose last register is partial.
  DOT reads vs1/vs2 only; its steps are source registers. The step's last
  read carries ``step_end``; ``dest`` is vd_head + k (DOT: vd_head).

iv_gs_unit #(CHANNELS, NREG, SLICE)
  Slice hand-over from the sequencer: ``input seq_gs_start_i`` (one cycle,
  the first cycle a gather/scatter context is the sequencer's current one),
  ``input [2:0] seq_gs_chan_i``, ``input [12:0] seq_gs_next_step_i`` (valid
  with start), ``input seq_gs_run_i`` (level: the context is current and not
  aborted; when it falls without a done the unit abandons the slice at once),
  ``input seq_gs_pre_live_i`` (a live preload waits), ``input
  seq_gs_credit_avail_i`` (the sequencer's credit counter is not zero),
  ``output gs_seq_credit_take_o`` (one credit, only while avail and no window
  request), ``input fe_gs_win_req_i`` (the front end's pool window request,
  the flop the arbiter sees; no write unit commits while it is high),
  ``output gs_seq_done_o`` (one cycle, while run: the slice is over and
  nothing more is issued or committed for it), ``output [12:0]
  gs_seq_next_step_o``, ``output gs_seq_all_issued_o`` (with done).
  Command fields: ``input cmd_info_t sched_gs_info_i [CHANNELS]`` (the
  scheduler's per-channel decoded command, the same array the datapath gets).
  ``input [7:0] sched_gs_abort_i`` (level while a channel is ABORTING).
  Pool port: ``output gs_arb_valid_o``, ``output pool_req_t gs_arb_req_o``
  (reads only, from flops), ``input arb_gs_grant_i``, ``input pool_rsp_t
  pool_gs_rsp_i`` (uses ``src == SRC_GS``).
  Write queue: ``output gs_wq_valid_o``, ``output wq_entry_t gs_wq_entry_o``
  (from flops, held until ready), ``input wq_gs_ready_i``.
  Scheduler: ``output gs_sched_abort_valid_o``, ``output [2:0]
  gs_sched_abort_chan_o``, ``output err_e gs_sched_abort_code_o`` (one pulse
  per aborted command, a cycle after its marker is formed in the output
  register and while it is offered; code UNCORRECTABLE or GS_PARITY).
  Front end: ``output gs_fe_parity_err_o`` (one pulse per queue entry found
  with a parity error, from a flop).
  ``output tmr_mismatch_o``.

iv_lane_dp #(CHANNELS)
  ``input pool_rsp_t pool_dp_rsp_i`` (uses ``src == SRC_CMD``),
  ``input cmd_info_t sched_dp_info_i [CHANNELS]`` (must hold from the
  decode stage of a command's first read to the response of its last),
  ``input pool_dp_valid_dec_i``, ``input src_e pool_dp_src_dec_i``, ``input
  cmd_tag_t pool_dp_tag_dec_i`` (the pool's decode-stage read: the channel's
  fields and operand selects are registered from it, a cycle before the
  response),
  ``output dp_wq_valid_o``, ``output wq_entry_t dp_wq_entry_o``,
  ``output dp_sched_abort_valid_o``, ``output [2:0] dp_sched_abort_chan_o``,
  ``output err_e dp_sched_abort_code_o`` (UNCORRECTABLE for a poisoned
  operand, ACC_ECC for an uncorrectable accumulator; with the abort valid),
  ``output dp_fe_acc_corr_o``, ``output dp_fe_acc_uncorr_o`` (one pulse per
  accumulator word checked on use and found corrected or uncorrectable),
  ``output tmr_mismatch_o`` (poison bits and stage valids are TMR; the
  per-channel accumulators carry a Hsiao (55,48) code instead).
  One entry per step: element-wise steps write; DOT steps write only at the
  last step; a poisoned step gives ``{write 0, last 1, aborted 1}`` and later
  steps of that command ``{write 0, last 0}``.

iv_write_queue
  ``input dp_wq_valid_i``, ``input wq_entry_t dp_wq_entry_i``,
  ``input gs_wq_valid_i``, ``input wq_entry_t gs_wq_entry_i``, ``output
  wq_gs_ready_o`` (``!dp_wq_valid_i``: the datapath cannot wait, the unit
  can), ``output [12:0] wq_sched_write_inc_o`` (with write_valid),
  ``output wq_sched_flag_valid_o``, ``output [2:0] wq_sched_flag_chan_o``,
  ``output [1:0] wq_sched_flags_o`` (an entry with flags left),
  ``output wq_arb_valid_o``, ``output pool_req_t wq_arb_req_o`` (from flops),
  ``input arb_wq_grant_i``, ``output wq_seq_credit_o`` (pulse per entry
  leaving), ``output wq_sched_retire_valid_o``, ``output [2:0]
  wq_sched_retire_chan_o``, ``output wq_sched_retire_aborted_o``,
  ``output wq_sched_write_valid_o``, ``output [2:0] wq_sched_write_chan_o``,
  ``output tmr_mismatch_o`` (pointers, count and entry control are TMR).
  In order, WqDepth entries; an entry without a write leaves without a port
  access.

Front end
=========

iv_frontend #(CHANNELS, NREG, SLICE, FIFO_DEPTH, SCRUB_INTERVAL)
  Wishbone: ``wb_cyc_i``, ``wb_stb_i``, ``wb_we_i``, ``wb_adr_i[15:0]``,
  ``wb_dat_i[63:0]``, ``wb_sel_i[7:0]``, ``wb_dat_o``, ``wb_ack_o``,
  ``wb_err_o``, ``wb_stall_o``.
  FIFOs: ``output [CHANNELS-1:0] fe_fifo_push_o``, ``output cmd_t
  fe_fifo_cmd_o``, ``input [CHANNELS-1:0] fifo_fe_full_i``, ``input [3:0]
  fifo_fe_level_i [CHANNELS]``, ``input [CHANNELS-1:0]
  fifo_fe_corrected_i`` (counted in FIFO_CORR, up to CHANNELS a cycle).
  Scheduler: ``fe_sched_resume_o``, ``fe_sched_flush_o``,
  ``fe_sched_clear_flags_o`` (``[CHANNELS-1:0]`` pulses), ``sched_fe_status_i
  [CHANNELS]``, ``sched_fe_done_i``, ``sched_fe_error_i``, ``sched_fe_flag_i``.
  Checker: window and lock ports, query port (mirrors of the checker's).
  Pool window: ``output fe_arb_valid_o``, ``output pool_req_t fe_arb_req_o``
  (write data encoded into a codeword in the front end's flops), ``input
  arb_fe_grant_i``, ``input pool_rsp_t pool_fe_rsp_i``.
  Global page sources: ``output fe_scrub_enable_o``, the scrubber's status
  outputs, ``input fix_fe_writeback_i``, ``input fix_fe_drop_i``,
  ``input tmr_fe_mismatch_i`` (OR of every unit's mismatch), ``input
  init_done_i``; ECC counters come from ``pool_fe_rsp_i``;
  ``input gs_fe_parity_err_i`` (GS_PARITY), ``input dp_fe_acc_corr_i``,
  ``input dp_fe_acc_uncorr_i`` (DATA_ECC), counted only: the aborts they go
  with report through the channel's ERROR IRQ, not the fault IRQ.
  ``output [CHANNELS-1:0] irq_o``, ``output irq_fault_o``.

Top
===

iron_vector #(CHANNELS = 8, NREG = 512, VLEN = 64, SLICE = 16, FIFO_DEPTH = 4, SCRUB_INTERVAL = 64)
  ``clk_i``, ``rst_ni``, the Wishbone ports above, ``irq_o[CHANNELS-1:0]``,
  ``irq_fault_o``. Instantiates ``iv_reset_sync`` and every unit.

Error reporting added with the protected data stores
====================================================

============================  =====================================================
port                          meaning
============================  =====================================================
``gs_sched_abort_code_o``     iv_gs_unit: ``err_e`` with ``gs_sched_abort_valid_o``
``gs_fe_parity_err_o``        iv_gs_unit: one pulse per queue entry found with a
                              parity error (to GS_PARITY)
``dp_sched_abort_code_o``     iv_lane_dp: ``err_e`` with ``dp_sched_abort_valid_o``
``dp_fe_acc_corr_o``          iv_lane_dp: one pulse per corrected accumulator word
``dp_fe_acc_uncorr_o``        iv_lane_dp: one pulse per uncorrectable accumulator word
``gs_fe_parity_err_i``,       iv_frontend: counted in GS_PARITY and DATA_ECC
``dp_fe_acc_corr_i``,
``dp_fe_acc_uncorr_i``
============================  =====================================================
