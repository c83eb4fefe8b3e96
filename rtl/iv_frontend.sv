// Wishbone B4 pipelined slave of iron-vector: address decode, channel pages,
// global page, pool window and the ERR_O rules. Register accesses answer the
// cycle after accept; a pool window access stalls the bus until its response.
module iv_frontend
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512,
    parameter int unsigned SLICE = 16,
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned SCRUB_INTERVAL = 64,
    // FIFO_FE level width: counts 0 to 8 entries
    localparam int unsigned LevelW = 4
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Wishbone B4 pipelined slave
    input  logic                        wb_cyc_i,
    input  logic                        wb_stb_i,
    input  logic                        wb_we_i,
    input  logic         [  WbAdrW-1:0] wb_adr_i,
    input  logic         [ WbDataW-1:0] wb_dat_i,
    input  logic         [  WbSelW-1:0] wb_sel_i,
    output logic         [ WbDataW-1:0] wb_dat_o,
    output logic                        wb_ack_o,
    output logic                        wb_err_o,
    output logic                        wb_stall_o,
    // Command FIFOs
    output logic         [CHANNELS-1:0] fe_fifo_push_o,
    output cmd_t                        fe_fifo_cmd_o,
    input  logic         [CHANNELS-1:0] fifo_fe_full_i,
    input  logic         [  LevelW-1:0] fifo_fe_level_i         [CHANNELS],
    input  logic         [CHANNELS-1:0] fifo_fe_corrected_i,
    // Scheduler
    output logic         [CHANNELS-1:0] fe_sched_resume_o,
    output logic         [CHANNELS-1:0] fe_sched_flush_o,
    output logic         [CHANNELS-1:0] fe_sched_clear_flags_o,
    input  chan_status_t                sched_fe_status_i       [CHANNELS],
    input  logic         [CHANNELS-1:0] sched_fe_done_i,
    input  logic         [CHANNELS-1:0] sched_fe_error_i,
    input  logic         [CHANNELS-1:0] sched_fe_flag_i,
    // Group checker: channel windows, lock bits, pool window lock query
    output logic                        fe_chk_win_we_o,
    output logic         [   ChanW-1:0] fe_chk_win_chan_o,
    output logic                        fe_chk_win_sel_o,
    output logic         [RegAddrW-1:0] fe_chk_win_base_o,
    output logic         [RegAddrW-1:0] fe_chk_win_limit_o,
    output logic         [CHANNELS-1:0] fe_chk_lock_set_o,
    input  logic         [CHANNELS-1:0] chk_fe_lock_i,
    input  logic         [RegAddrW-1:0] chk_fe_rd_base_i        [CHANNELS],
    input  logic         [RegAddrW-1:0] chk_fe_rd_limit_i       [CHANNELS],
    input  logic         [RegAddrW-1:0] chk_fe_wr_base_i        [CHANNELS],
    input  logic         [RegAddrW-1:0] chk_fe_wr_limit_i       [CHANNELS],
    output logic         [RegAddrW-1:0] fe_chk_query_addr_o,
    input  logic                        chk_fe_query_hit_i,
    // Pool window: one requester of the pool port
    output logic                        fe_arb_valid_o,
    output pool_req_t                   fe_arb_req_o,
    input  logic                        arb_fe_grant_i,
    input  pool_rsp_t                   pool_fe_rsp_i,
    // Global page sources
    output logic                        fe_scrub_enable_o,
    input  logic         [RegAddrW-1:0] scrub_fe_addr_i,
    input  logic         [        31:0] scrub_fe_sweeps_i,
    input  logic         [        31:0] scrub_fe_uncorr_count_i,
    input  logic         [RegAddrW-1:0] scrub_fe_last_addr_i,
    input  logic         [  CheckW-1:0] scrub_fe_last_syndrome_i,
    input  logic                        fix_fe_writeback_i,
    input  logic                        fix_fe_drop_i,
    input  logic                        tmr_fe_mismatch_i,
    input  logic                        init_done_i,
    // Protected data stores: a gather/scatter queue entry with a parity
    // error, a partial accumulator corrected or found uncorrectable on use
    input  logic                        gs_fe_parity_err_i,
    input  logic                        dp_fe_acc_corr_i,
    input  logic                        dp_fe_acc_uncorr_i,
    // Command store: its single port is writing a buffered push this cycle,
    // so no new push can be taken (the bus stalls for this cycle)
    input  logic                        store_fe_busy_i,
    // Interrupts
    output logic         [CHANNELS-1:0] irq_o,
    output logic                        irq_fault_o
);

  // ---------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------
  // Field widths of the PARAMS register: 8-bit SLICE and FIFO_DEPTH, 16-bit
  // SCRUB_INTERVAL, 4-bit CHANNELS, 12-bit NREG, 8-bit VLEN.
  localparam int unsigned ParamsChannelsW = 4;
  localparam int unsigned ParamsNregW = 12;
  localparam int unsigned ParamsVlenW = 8;
  localparam int unsigned ParamsSliceW = 8;
  localparam int unsigned ParamsFifoDepthW = 8;
  localparam int unsigned ParamsScrubW = 16;
  localparam int unsigned MinChannels = 1;
  localparam int unsigned MinSlice = 1;
  localparam int unsigned MaxSlice = 64;
  localparam int unsigned MinScrubInterval = 16;
  localparam int unsigned MaxScrubInterval = (1 << ParamsScrubW) - 1;
  localparam int unsigned NregSmall = 256;
  localparam int unsigned NregMid = 512;
  localparam int unsigned NregLarge = 1024;
  localparam int unsigned FifoDepthSmall = 2;
  localparam int unsigned FifoDepthMid = 4;
  localparam int unsigned FifoDepthLarge = 8;

  localparam bit FifoDepthOk = (FIFO_DEPTH == FifoDepthSmall) ||
      (FIFO_DEPTH == FifoDepthMid) || (FIFO_DEPTH == FifoDepthLarge);
  localparam bit ScrubIntervalOk = (SCRUB_INTERVAL >= MinScrubInterval) &&
      (SCRUB_INTERVAL <= MaxScrubInterval);

  if (CHANNELS < MinChannels || CHANNELS > MaxChannels) begin : gen_bad_channels
    $error("iv_frontend: CHANNELS must be 1 to 8");
  end
  if (NREG != NregSmall && NREG != NregMid && NREG != NregLarge) begin : gen_bad_nreg
    $error("iv_frontend: NREG must be 256, 512 or 1024");
  end
  if (SLICE < MinSlice || SLICE > MaxSlice) begin : gen_bad_slice
    $error("iv_frontend: SLICE must be 1 to 64");
  end
  if (!FifoDepthOk) begin : gen_bad_fifo_depth
    $error("iv_frontend: FIFO_DEPTH must be 2, 4 or 8");
  end
  if (!ScrubIntervalOk) begin : gen_bad_scrub_interval
    $error("iv_frontend: SCRUB_INTERVAL must be 16 to 65535");
  end

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned WordOffsetW = 3;  // byte offset inside a 64-bit register
  localparam int unsigned WordAdrW = WbAdrW - WordOffsetW;
  localparam int unsigned ChanPageW = 8;  // 0x100 bytes per channel page
  localparam int unsigned ChanRegW = ChanPageW - WordOffsetW;
  localparam int unsigned GlobRegW = 8;  // register index inside 0x0800..0x0FFF
  localparam logic [WbAdrW-1:0] GlobalPageBase = 16'h0800;
  localparam logic [WbAdrW-1:0] PoolWindowBase = 16'h1000;
  localparam logic [WordAdrW-1:0] PoolWindowWord = PoolWindowBase[WbAdrW-1:WordOffsetW];
  localparam int unsigned CounterW = 32;
  // A channel's done and error pulses of one cycle add up to a step of 0 to 2.
  localparam int unsigned RetireStepW = 2;
  // Every FIFO may report a corrected entry in the same cycle.
  localparam int unsigned FifoCorrStepW = $clog2(CHANNELS + 1);

  // Channel page registers, by 64-bit word offset.
  typedef enum logic [ChanRegW-1:0] {
    CREG_CMD_LO     = 5'd0,
    CREG_CMD_HI     = 5'd1,
    CREG_STATUS     = 5'd2,
    CREG_ERR_DETAIL = 5'd3,
    CREG_IRQ_STATUS = 5'd4,
    CREG_IRQ_ENABLE = 5'd5,
    CREG_CONTROL    = 5'd6,
    CREG_RD_WINDOW  = 5'd7,
    CREG_WR_WINDOW  = 5'd8,
    CREG_LOCK       = 5'd9,
    CREG_RETIRED    = 5'd10
  } chan_reg_e;

  // Global page registers, by 64-bit word offset.
  typedef enum logic [GlobRegW-1:0] {
    GREG_ID               = 8'd0,
    GREG_PARAMS           = 8'd1,
    GREG_SCRUB_CTRL       = 8'd2,
    GREG_SCRUB_STATUS     = 8'd3,
    GREG_SCRUB_ERR        = 8'd4,
    GREG_ECC_CORR         = 8'd5,
    GREG_ECC_UNCORR       = 8'd6,
    GREG_ECC_LAST         = 8'd7,
    GREG_FIX_STATUS       = 8'd8,
    GREG_TMR_MISMATCH     = 8'd9,
    GREG_FAULT_IRQ_STATUS = 8'd10,
    GREG_FAULT_IRQ_ENABLE = 8'd11,
    GREG_INIT_STATUS      = 8'd12,
    GREG_FIFO_CORR        = 8'd13,
    GREG_GS_PARITY        = 8'd14,
    GREG_DATA_ECC         = 8'd15
  } glob_reg_e;

  // Channel IRQ bits, CONTROL bits and fault IRQ bits.
  localparam int unsigned IrqW = 3;
  localparam int unsigned IrqDoneBit = 0;
  localparam int unsigned IrqErrorBit = 1;
  localparam int unsigned IrqFlagBit = 2;
  localparam logic [IrqW-1:0] IrqEnableReset = 3'b010;  // ERROR enabled
  localparam int unsigned CtrlResumeBit = 0;
  localparam int unsigned CtrlFlushBit = 1;
  localparam int unsigned CtrlClearFlagsBit = 2;
  localparam int unsigned LockBit = 0;
  localparam int unsigned WinBaseLsb = 0;  // RD_WINDOW, WR_WINDOW fields
  localparam int unsigned WinLimitLsb = 32;
  localparam int unsigned ScrubEnableBit = 0;
  localparam int unsigned FaultW = 3;
  localparam int unsigned FaultUncorrBit = 0;
  localparam int unsigned FaultTmrBit = 1;
  localparam int unsigned FaultFixDropBit = 2;
  localparam logic [FaultW-1:0] FaultEnableReset = 3'b001;  // UNCORR enabled

  // Register layouts of the specification's address map.
  typedef struct packed {
    logic [2:0]        rsvd_63_61;
    logic [StepW-1:0]  written;     // 60:48
    logic [2:0]        rsvd_47_45;
    logic [StepW-1:0]  progress;    // 44:32
    logic [TagW-1:0]   tag;         // 31:24
    logic [6:0]        rsvd_23_17;
    logic              fifo_full;   // 16
    logic [LevelW-1:0] fifo_level;  // 15:12
    logic [1:0]        rsvd_11_10;
    logic [FlagW-1:0]  flags;       // 9:8
    err_e              err_code;    // 7:4
    logic              rsvd_3;
    chan_state_e       state;       // 2:0
  } status_reg_t;

  typedef struct packed {
    logic [34:0]      rsvd_63_29;
    logic [StepW-1:0] written;     // 28:16
    logic [TagW-1:0]  tag;         // 15:8
    logic [3:0]       rsvd_7_4;
    err_e             code;        // 3:0
  } err_detail_reg_t;

  typedef struct packed {
    logic [18:0]         rsvd_63_45;
    logic [RegAddrW-1:0] limit;       // 44:32
    logic [18:0]         rsvd_31_13;
    logic [RegAddrW-1:0] base;        // 12:0
  } window_reg_t;

  typedef struct packed {
    logic [ParamsScrubW-1:0]     scrub_interval;  // 63:48
    logic [ParamsFifoDepthW-1:0] fifo_depth;      // 47:40
    logic [ParamsSliceW-1:0]     slice;           // 39:32
    logic [ParamsVlenW-1:0]      vlen;            // 31:24
    logic [3:0]                  rsvd_23_20;
    logic [ParamsNregW-1:0]      nreg;            // 19:8
    logic [3:0]                  rsvd_7_4;
    logic [ParamsChannelsW-1:0]  channels;        // 3:0
  } params_reg_t;

  typedef struct packed {
    logic [31:0]         sweeps;      // 63:32
    logic [18:0]         rsvd_31_13;
    logic [RegAddrW-1:0] addr;        // 12:0
  } scrub_status_reg_t;

  typedef struct packed {
    logic [7:0]          rsvd_63_56;
    logic [CheckW-1:0]   syndrome;    // 55:48
    logic [2:0]          rsvd_47_45;
    logic [RegAddrW-1:0] addr;        // 44:32
    logic [31:0]         count;       // 31:0
  } scrub_err_reg_t;

  typedef struct packed {
    logic [31:0]         rsvd_63_32;
    logic                valid;          // 31
    logic [1:0]          rsvd_30_29;
    logic                uncorrectable;  // 28
    logic                rsvd_27;
    src_e                src;            // 26:24
    logic [CheckW-1:0]   syndrome;       // 23:16
    logic [2:0]          rsvd_15_13;
    logic [RegAddrW-1:0] addr;           // 12:0
  } ecc_last_reg_t;

  // Pool window access: waiting for the port, read in flight, read in flight
  // after the master dropped CYC, registered response on the bus.
  typedef enum logic [2:0] {
    WIN_IDLE = 3'd0,
    WIN_PEND = 3'd1,
    WIN_READ = 3'd2,
    WIN_DROP = 3'd3,
    WIN_RESP = 3'd4
  } win_state_e;

  // ---------------------------------------------------------------------------
  // Decode of the presented request (combinational, from the bus)
  // ---------------------------------------------------------------------------
  logic                wb_accept;
  logic [WordAdrW-1:0] dec_word;
  logic                dec_is_chan;
  logic                dec_is_global;
  logic                dec_is_pool;
  logic [   ChanW-1:0] dec_chan;
  logic [ChanRegW-1:0] dec_chan_reg;
  logic [GlobRegW-1:0] dec_glob_reg;
  logic [RegAddrW-1:0] dec_pool_reg;
  logic [CHANNELS-1:0] dec_chan_hit;
  logic                dec_chan_mapped;
  logic                dec_glob_mapped;
  logic                dec_pool_mapped;
  logic                dec_chan_readonly;
  logic                dec_glob_readonly;
  logic                dec_err_sel;
  logic                dec_err_align;
  logic                dec_err_unmapped;
  logic                dec_err_readonly;
  logic                dec_err_locked;
  logic                dec_err_full;
  logic                dec_err;
  logic                acc_reg_ok;
  logic                acc_reg_err;
  logic                acc_reg_write;
  logic                acc_win;
  logic [CHANNELS-1:0] chan_wr;

  assign wb_accept = wb_cyc_i && wb_stb_i && !wb_stall_o;

  assign dec_word = wb_adr_i[WbAdrW-1:WordOffsetW];
  assign dec_is_pool = (wb_adr_i >= PoolWindowBase);
  assign dec_is_global = (wb_adr_i >= GlobalPageBase) && !dec_is_pool;
  assign dec_is_chan = (wb_adr_i < GlobalPageBase);
  assign dec_chan = wb_adr_i[ChanPageW+:ChanW];
  assign dec_chan_reg = wb_adr_i[WordOffsetW+:ChanRegW];
  assign dec_glob_reg = wb_adr_i[WordOffsetW+:GlobRegW];
  assign dec_pool_reg = RegAddrW'(dec_word - PoolWindowWord);

  always_comb begin
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      dec_chan_hit[chan] = dec_is_chan && (dec_chan == ChanW'(chan));
    end
  end

  assign dec_chan_mapped = (|dec_chan_hit) && (dec_chan_reg <= CREG_RETIRED);
  assign dec_glob_mapped = dec_is_global && (dec_glob_reg <= GREG_DATA_ECC);
  assign dec_pool_mapped = dec_is_pool && (32'(dec_pool_reg) < NREG);

  assign dec_chan_readonly = (dec_chan_reg == CREG_STATUS) ||
      (dec_chan_reg == CREG_ERR_DETAIL) || (dec_chan_reg == CREG_RETIRED);
  assign dec_glob_readonly = (dec_glob_reg != GREG_SCRUB_CTRL) &&
      (dec_glob_reg != GREG_FAULT_IRQ_STATUS) && (dec_glob_reg != GREG_FAULT_IRQ_ENABLE);

  // Every refusal reason; any one of them answers ERR with no side effect.
  assign dec_err_sel = (wb_sel_i != '1);
  assign dec_err_align = (wb_adr_i[WordOffsetW-1:0] != '0);
  assign dec_err_unmapped = !(dec_chan_mapped || dec_glob_mapped || dec_pool_mapped);
  assign dec_err_readonly = wb_we_i &&
      ((dec_chan_mapped && dec_chan_readonly) || (dec_glob_mapped && dec_glob_readonly));
  assign dec_err_locked = wb_we_i && dec_chan_mapped &&
      ((dec_chan_reg == CREG_RD_WINDOW) || (dec_chan_reg == CREG_WR_WINDOW)) &&
      (|(dec_chan_hit & chk_fe_lock_i));
  assign dec_err_full = wb_we_i && dec_chan_mapped && (dec_chan_reg == CREG_CMD_HI) &&
      (|(dec_chan_hit & fifo_fe_full_i));
  assign dec_err = dec_err_sel || dec_err_align || dec_err_unmapped || dec_err_readonly ||
      dec_err_locked || dec_err_full;

  assign acc_reg_ok = wb_accept && !dec_err && !dec_pool_mapped;
  assign acc_reg_err = wb_accept && dec_err;
  assign acc_reg_write = acc_reg_ok && wb_we_i;
  assign acc_win = wb_accept && !dec_err && dec_pool_mapped;
  assign chan_wr = acc_reg_write ? dec_chan_hit : '0;

  // ---------------------------------------------------------------------------
  // Side effects of register writes, all in the accept cycle so that the
  // next request (a read back, a push after a flush) sees them
  // ---------------------------------------------------------------------------
  logic [DataW-1:0] cmd_lo_q   [CHANNELS];
  logic [DataW-1:0] cmd_hi_q   [CHANNELS];
  logic [DataW-1:0] cmd_lo_sel;

  // Selected by the channel field alone: the pushed data does not wait for
  // the page decode, and it only matters in a push cycle.
  always_comb begin
    cmd_lo_sel = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (dec_chan == ChanW'(chan)) begin
        cmd_lo_sel = cmd_lo_q[chan];
      end
    end
  end

  assign fe_fifo_cmd_o = cmd_t'({wb_dat_i, cmd_lo_sel});

  // The push and the other per-channel pulses (CONTROL, LOCK) are decoded
  // apart from the general path: a register hit from the address bits alone,
  // in parallel with the bus strobes and SEL, so each pulse is a shallow AND
  // that does not wait for the OR of every refusal reason. For these
  // addresses the only reasons left are SEL and, for a push, the channel's
  // own full flag, so the result is the same. The scheduler's flush of a FIFO
  // and the FIFO's write enables follow these pulses in the same cycle.
  localparam logic [ChanPageW-1:0] CmdHiOffset = {CREG_CMD_HI, WordOffsetW'(0)};
  localparam logic [ChanPageW-1:0] ControlOffset = {CREG_CONTROL, WordOffsetW'(0)};
  localparam logic [ChanPageW-1:0] LockOffset = {CREG_LOCK, WordOffsetW'(0)};

  logic                reg_write_strobe;
  logic                page_hit;
  logic                cmd_hi_hit;
  logic                control_hit;
  logic                lock_hit;
  logic [CHANNELS-1:0] chan_index_hit;

  assign reg_write_strobe = wb_cyc_i && wb_stb_i && !wb_stall_o && wb_we_i && (&wb_sel_i);
  assign page_hit = (wb_adr_i[WbAdrW-1:ChanPageW+ChanW] == '0);
  assign cmd_hi_hit = page_hit && (wb_adr_i[ChanPageW-1:0] == CmdHiOffset);
  assign control_hit = page_hit && (wb_adr_i[ChanPageW-1:0] == ControlOffset);
  assign lock_hit = page_hit && (wb_adr_i[ChanPageW-1:0] == LockOffset);

  always_comb begin
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      chan_index_hit[chan] = reg_write_strobe && (dec_chan == ChanW'(chan));
      fe_fifo_push_o[chan] = chan_index_hit[chan] && cmd_hi_hit && !fifo_fe_full_i[chan];
      fe_sched_resume_o[chan] = chan_index_hit[chan] && control_hit && wb_dat_i[CtrlResumeBit];
      fe_sched_flush_o[chan] = chan_index_hit[chan] && control_hit && wb_dat_i[CtrlFlushBit];
      fe_sched_clear_flags_o[chan] = chan_index_hit[chan] && control_hit &&
          wb_dat_i[CtrlClearFlagsBit];
      fe_chk_lock_set_o[chan] = chan_index_hit[chan] && lock_hit && wb_dat_i[LockBit];
    end
  end

  assign fe_chk_win_we_o = acc_reg_write && dec_is_chan &&
      ((dec_chan_reg == CREG_RD_WINDOW) || (dec_chan_reg == CREG_WR_WINDOW));
  assign fe_chk_win_chan_o = dec_chan;
  assign fe_chk_win_sel_o = (dec_chan_reg == CREG_WR_WINDOW);
  assign fe_chk_win_base_o = wb_dat_i[WinBaseLsb+:RegAddrW];
  assign fe_chk_win_limit_o = wb_dat_i[WinLimitLsb+:RegAddrW];

  // ---------------------------------------------------------------------------
  // Channel pages
  // ---------------------------------------------------------------------------
  logic [IrqW-1:0] irq_status_q[CHANNELS];
  logic [IrqW-1:0] irq_enable_q[CHANNELS];
  logic [CounterW-1:0] retired_count[CHANNELS];
  logic [DataW-1:0] chan_rdata[CHANNELS];

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_chan_page
    logic                              cmd_lo_en;
    logic                              cmd_hi_en;
    logic                              irq_enable_en;
    logic            [       IrqW-1:0] irq_event;
    logic            [       IrqW-1:0] irq_clear;
    logic                              irq_status_en;
    logic            [RetireStepW-1:0] retire_step;
    status_reg_t                       status_reg;
    err_detail_reg_t                   err_detail_reg;
    window_reg_t                       rd_window_reg;
    window_reg_t                       wr_window_reg;

    assign cmd_lo_en = chan_wr[chan] && (dec_chan_reg == CREG_CMD_LO);
    assign cmd_hi_en = chan_wr[chan] && (dec_chan_reg == CREG_CMD_HI);
    assign irq_enable_en = chan_wr[chan] && (dec_chan_reg == CREG_IRQ_ENABLE);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_lo_q[chan] <= '0;
      end else if (cmd_lo_en) begin
        cmd_lo_q[chan] <= wb_dat_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_hi_q[chan] <= '0;
      end else if (cmd_hi_en) begin
        cmd_hi_q[chan] <= wb_dat_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        irq_enable_q[chan] <= IrqEnableReset;
      end else if (irq_enable_en) begin
        irq_enable_q[chan] <= wb_dat_i[IrqW-1:0];
      end
    end

    // A write-one-to-clear and a new event in the same cycle keep the event.
    always_comb begin
      irq_event = '0;
      irq_event[IrqDoneBit] = sched_fe_done_i[chan];
      irq_event[IrqErrorBit] = sched_fe_error_i[chan];
      irq_event[IrqFlagBit] = sched_fe_flag_i[chan];
    end
    assign irq_clear = (chan_wr[chan] && (dec_chan_reg == CREG_IRQ_STATUS)) ?
        wb_dat_i[IrqW-1:0] : '0;
    assign irq_status_en = (irq_event != '0) || (irq_clear != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        irq_status_q[chan] <= '0;
      end else if (irq_status_en) begin
        irq_status_q[chan] <= (irq_status_q[chan] & ~irq_clear) | irq_event;
      end
    end

    assign irq_o[chan] = |(irq_status_q[chan] & irq_enable_q[chan]);

    assign retire_step = RetireStepW'(sched_fe_done_i[chan]) + RetireStepW'(sched_fe_error_i[chan]);

    iv_fe_sat_counter #(
        .WIDTH (CounterW),
        .STEP_W(RetireStepW)
    ) u_retired_count (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .step_i (retire_step),
        .count_o(retired_count[chan])
    );

    always_comb begin
      status_reg            = '0;
      status_reg.state      = sched_fe_status_i[chan].state;
      status_reg.err_code   = sched_fe_status_i[chan].err_code;
      status_reg.flags      = sched_fe_status_i[chan].flags;
      status_reg.fifo_level = fifo_fe_level_i[chan];
      status_reg.fifo_full  = fifo_fe_full_i[chan];
      status_reg.tag        = sched_fe_status_i[chan].tag;
      status_reg.progress   = sched_fe_status_i[chan].next_step;
      status_reg.written    = sched_fe_status_i[chan].written;
    end

    always_comb begin
      err_detail_reg         = '0;
      err_detail_reg.code    = sched_fe_status_i[chan].err_code;
      err_detail_reg.tag     = sched_fe_status_i[chan].err_tag;
      err_detail_reg.written = sched_fe_status_i[chan].err_written;
    end

    always_comb begin
      rd_window_reg       = '0;
      rd_window_reg.base  = chk_fe_rd_base_i[chan];
      rd_window_reg.limit = chk_fe_rd_limit_i[chan];
      wr_window_reg       = '0;
      wr_window_reg.base  = chk_fe_wr_base_i[chan];
      wr_window_reg.limit = chk_fe_wr_limit_i[chan];
    end

    always_comb begin
      chan_rdata[chan] = '0;
      case (dec_chan_reg)
        CREG_CMD_LO:     chan_rdata[chan] = cmd_lo_q[chan];
        CREG_CMD_HI:     chan_rdata[chan] = cmd_hi_q[chan];
        CREG_STATUS:     chan_rdata[chan] = status_reg;
        CREG_ERR_DETAIL: chan_rdata[chan] = err_detail_reg;
        CREG_IRQ_STATUS: chan_rdata[chan] = DataW'(irq_status_q[chan]);
        CREG_IRQ_ENABLE: chan_rdata[chan] = DataW'(irq_enable_q[chan]);
        CREG_RD_WINDOW:  chan_rdata[chan] = rd_window_reg;
        CREG_WR_WINDOW:  chan_rdata[chan] = wr_window_reg;
        CREG_LOCK:       chan_rdata[chan] = DataW'(chk_fe_lock_i[chan]);
        CREG_RETIRED:    chan_rdata[chan] = DataW'(retired_count[chan]);
        default:         chan_rdata[chan] = '0;  // CONTROL reads 0
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Global page
  // ---------------------------------------------------------------------------
  logic                                  scrub_enable_q;
  logic                                  scrub_enable_en;
  logic                                  rsp_ecc_event;
  logic                                  rsp_corrected;
  logic                                  rsp_uncorrectable;
  logic              [     CounterW-1:0] ecc_corr_count;
  logic              [     CounterW-1:0] ecc_uncorr_count;
  logic              [     CounterW-1:0] fix_writeback_count;
  logic              [     CounterW-1:0] fix_drop_count;
  logic              [     CounterW-1:0] tmr_mismatch_count;
  logic              [     CounterW-1:0] fifo_corr_count;
  logic              [FifoCorrStepW-1:0] fifo_corr_step;
  logic              [     CounterW-1:0] gs_parity_count;
  logic              [     CounterW-1:0] acc_corr_count;
  logic              [     CounterW-1:0] acc_uncorr_count;
  ecc_last_reg_t                         ecc_last_q;
  logic              [       FaultW-1:0] fault_status_q;
  logic              [       FaultW-1:0] fault_enable_q;
  logic              [       FaultW-1:0] fault_event;
  logic              [       FaultW-1:0] fault_clear;
  logic                                  fault_status_en;
  logic                                  fault_enable_en;
  logic              [        DataW-1:0] glob_rdata;
  params_reg_t                           params_reg;
  scrub_status_reg_t                     scrub_status_reg;
  scrub_err_reg_t                        scrub_err_reg;
  logic                                  win_ctrl_mismatch;
  logic                                  tmr_event;

  assign scrub_enable_en = acc_reg_write && dec_is_global && (dec_glob_reg == GREG_SCRUB_CTRL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_enable_q <= 1'b1;
    end else if (scrub_enable_en) begin
      scrub_enable_q <= wb_dat_i[ScrubEnableBit];
    end
  end

  assign fe_scrub_enable_o = scrub_enable_q;

  // ECC events from every pool read, whatever its source.
  assign rsp_corrected = pool_fe_rsp_i.valid && pool_fe_rsp_i.corrected;
  assign rsp_uncorrectable = pool_fe_rsp_i.valid && pool_fe_rsp_i.uncorrectable;
  assign rsp_ecc_event = rsp_corrected || rsp_uncorrectable;

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_ecc_corr_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (rsp_corrected),
      .count_o(ecc_corr_count)
  );

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_ecc_uncorr_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (rsp_uncorrectable),
      .count_o(ecc_uncorr_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_last_q <= '0;
    end else if (rsp_ecc_event) begin
      ecc_last_q.valid         <= 1'b1;
      ecc_last_q.uncorrectable <= pool_fe_rsp_i.uncorrectable;
      ecc_last_q.src           <= pool_fe_rsp_i.src;
      ecc_last_q.syndrome      <= pool_fe_rsp_i.syndrome;
      ecc_last_q.addr          <= pool_fe_rsp_i.addr;
    end
  end

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_fix_writeback_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (fix_fe_writeback_i),
      .count_o(fix_writeback_count)
  );

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_fix_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (fix_fe_drop_i),
      .count_o(fix_drop_count)
  );

  // The other units' voters come in on one line; the front end's own, the
  // pool window control, joins it here.
  assign tmr_event = tmr_fe_mismatch_i || win_ctrl_mismatch;

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_tmr_mismatch_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (tmr_event),
      .count_o(tmr_mismatch_count)
  );

  // The FIFOs' reports come from flops; their sum only selects a
  // precomputed count.
  always_comb begin
    fifo_corr_step = '0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      fifo_corr_step = fifo_corr_step + FifoCorrStepW'(fifo_fe_corrected_i[chan]);
    end
  end

  iv_fe_sat_counter #(
      .WIDTH   (CounterW),
      .STEP_W  (FifoCorrStepW),
      .STEP_MAX(CHANNELS)
  ) u_fifo_corr_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (fifo_corr_step),
      .count_o(fifo_corr_count)
  );

  // Protected data stores. An uncorrectable accumulator or a parity error
  // aborts its command and is reported through the channel's ERROR IRQ, so
  // these only count (no fault IRQ bit).
  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_gs_parity_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (gs_fe_parity_err_i),
      .count_o(gs_parity_count)
  );

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_acc_corr_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (dp_fe_acc_corr_i),
      .count_o(acc_corr_count)
  );

  iv_fe_sat_counter #(
      .WIDTH (CounterW),
      .STEP_W(1)
  ) u_acc_uncorr_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (dp_fe_acc_uncorr_i),
      .count_o(acc_uncorr_count)
  );

  always_comb begin
    fault_event = '0;
    fault_event[FaultUncorrBit] = rsp_uncorrectable;
    fault_event[FaultTmrBit] = tmr_event;
    fault_event[FaultFixDropBit] = fix_fe_drop_i;
  end
  assign fault_clear = (acc_reg_write && dec_is_global &&
      (dec_glob_reg == GREG_FAULT_IRQ_STATUS)) ? wb_dat_i[FaultW-1:0] : '0;
  assign fault_status_en = (fault_event != '0) || (fault_clear != '0);
  assign fault_enable_en = acc_reg_write && dec_is_global &&
      (dec_glob_reg == GREG_FAULT_IRQ_ENABLE);

  // As on the channel pages, a new event wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_status_q <= '0;
    end else if (fault_status_en) begin
      fault_status_q <= (fault_status_q & ~fault_clear) | fault_event;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_enable_q <= FaultEnableReset;
    end else if (fault_enable_en) begin
      fault_enable_q <= wb_dat_i[FaultW-1:0];
    end
  end

  assign irq_fault_o = |(fault_status_q & fault_enable_q);

  always_comb begin
    params_reg                = '0;
    params_reg.channels       = ParamsChannelsW'(CHANNELS);
    params_reg.nreg           = ParamsNregW'(NREG);
    params_reg.vlen           = ParamsVlenW'(DataW);
    params_reg.slice          = ParamsSliceW'(SLICE);
    params_reg.fifo_depth     = ParamsFifoDepthW'(FIFO_DEPTH);
    params_reg.scrub_interval = ParamsScrubW'(SCRUB_INTERVAL);
  end

  always_comb begin
    scrub_status_reg        = '0;
    scrub_status_reg.addr   = scrub_fe_addr_i;
    scrub_status_reg.sweeps = scrub_fe_sweeps_i;
    scrub_err_reg           = '0;
    scrub_err_reg.count     = scrub_fe_uncorr_count_i;
    scrub_err_reg.addr      = scrub_fe_last_addr_i;
    scrub_err_reg.syndrome  = scrub_fe_last_syndrome_i;
  end

  always_comb begin
    glob_rdata = '0;
    case (dec_glob_reg)
      GREG_ID:               glob_rdata = {VersionValue, IdValue};
      GREG_PARAMS:           glob_rdata = params_reg;
      GREG_SCRUB_CTRL:       glob_rdata = DataW'(scrub_enable_q);
      GREG_SCRUB_STATUS:     glob_rdata = scrub_status_reg;
      GREG_SCRUB_ERR:        glob_rdata = scrub_err_reg;
      GREG_ECC_CORR:         glob_rdata = DataW'(ecc_corr_count);
      GREG_ECC_UNCORR:       glob_rdata = DataW'(ecc_uncorr_count);
      GREG_ECC_LAST:         glob_rdata = ecc_last_q;
      GREG_FIX_STATUS:       glob_rdata = {fix_drop_count, fix_writeback_count};
      GREG_TMR_MISMATCH:     glob_rdata = DataW'(tmr_mismatch_count);
      GREG_FAULT_IRQ_STATUS: glob_rdata = DataW'(fault_status_q);
      GREG_FAULT_IRQ_ENABLE: glob_rdata = DataW'(fault_enable_q);
      GREG_INIT_STATUS:      glob_rdata = DataW'(init_done_i);
      GREG_FIFO_CORR:        glob_rdata = DataW'(fifo_corr_count);
      GREG_GS_PARITY:        glob_rdata = DataW'(gs_parity_count);
      GREG_DATA_ECC:         glob_rdata = {acc_uncorr_count, acc_corr_count};
      default:               glob_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Pool window
  // ---------------------------------------------------------------------------
  // The window's control state sits in one TMR register: a single upset in
  // it could otherwise leave STALL high for good or issue a stray port
  // request. The port request and STALL are fields of it, so both leave the
  // front end straight from flops (through the voter).
  typedef struct packed {
    win_state_e state;
    logic       req_valid;  // fe_arb_valid_o: decided by the previous cycle's checks
    logic       stall;      // wb_stall_o
  } win_ctrl_t;

  // STALL resets high: nothing is accepted while the block is in reset or
  // in the cycle it leaves reset, when no response could follow.
  localparam win_ctrl_t WinCtrlReset = '{state: WIN_IDLE, req_valid: 1'b0, stall: 1'b1};

  win_ctrl_t             win_ctrl_q;
  win_ctrl_t             win_ctrl_d;
  logic                  win_ctrl_en;
  pool_req_t             win_req_q;
  logic      [CodeW-1:0] wb_win_codeword;
  logic                  win_pending;
  logic                  win_write_hit;
  logic                  win_granted;
  logic                  win_rsp_bus;
  logic                  win_rsp_now;

  // Fresh check bits for a window write, computed once at accept so that
  // only the port multiplexer sits between the request flops and the macro.
  iv_secded_enc u_win_enc (
      .data_i    (wb_dat_i),
      .codeword_o(wb_win_codeword)
  );

  // Loaded only at a window accept, which needs STALL low and so an idle
  // window: the request is stable for as long as it is presented.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_req_q <= '0;
    end else if (acc_win) begin
      win_req_q.we    <= wb_we_i;
      win_req_q.addr  <= dec_pool_reg;
      win_req_q.wdata <= wb_win_codeword;
      win_req_q.tag   <= '0;
    end
  end

  assign win_pending = (win_ctrl_q.state == WIN_PEND);
  // The query is combinational in the group checker (range comparators on
  // the waiting address); its hit only reaches flops here, never the port.
  assign win_write_hit = win_req_q.we && chk_fe_query_hit_i;
  assign fe_arb_valid_o = win_ctrl_q.req_valid;
  assign fe_arb_req_o = win_req_q;
  assign fe_chk_query_addr_o = win_req_q.addr;
  assign win_granted = win_ctrl_q.req_valid && arb_fe_grant_i;
  assign win_rsp_bus = pool_fe_rsp_i.valid && (pool_fe_rsp_i.src == SRC_BUS);
  // A window read answers straight from the pool's registered response.
  assign win_rsp_now = (win_ctrl_q.state == WIN_READ) && win_rsp_bus;

  // The checks of one cycle (CYC, the range hit of a waiting write) decide
  // the port request of the next. A read asks for the port from the cycle
  // after its accept; a write only after one cycle of range check, so a
  // command that starts meanwhile still protects its registers. A grant is
  // final: a grant in the cycle CYC drops completes the access silently.
  always_comb begin
    win_ctrl_d = win_ctrl_q;
    win_ctrl_d.req_valid = 1'b0;
    case (win_ctrl_q.state)
      WIN_IDLE: begin
        if (acc_win) begin
          win_ctrl_d.state = WIN_PEND;
          win_ctrl_d.req_valid = !wb_we_i;
        end
      end
      WIN_PEND: begin
        if (win_granted) begin
          if (!wb_cyc_i) begin
            win_ctrl_d.state = win_req_q.we ? WIN_IDLE : WIN_DROP;
          end else begin
            win_ctrl_d.state = win_req_q.we ? WIN_RESP : WIN_READ;
          end
        end else if (!wb_cyc_i) begin
          win_ctrl_d.state = WIN_IDLE;
        end else if (win_write_hit) begin
          win_ctrl_d.state = WIN_RESP;
        end else begin
          win_ctrl_d.req_valid = 1'b1;
        end
      end
      WIN_READ: begin
        if (win_rsp_bus) begin
          win_ctrl_d.state = WIN_IDLE;
        end else if (!wb_cyc_i) begin
          win_ctrl_d.state = WIN_DROP;
        end
      end
      WIN_DROP: begin
        if (win_rsp_bus) begin
          win_ctrl_d.state = WIN_IDLE;
        end
      end
      WIN_RESP: begin
        win_ctrl_d.state = WIN_IDLE;
      end
      default: begin
        win_ctrl_d.state = WIN_IDLE;
      end
    endcase
    // STALL from the cycle after a window accept through its response cycle,
    // and through an abandoned read still in flight, so at most one window
    // access and its pool response are ever outstanding.
    win_ctrl_d.stall = (win_ctrl_d.state != WIN_IDLE);
  end

  assign win_ctrl_en = (win_ctrl_d != win_ctrl_q);

  iv_tmr_reg #(
      .WIDTH      ($bits(win_ctrl_t)),
      .RESET_VALUE(WinCtrlReset)
  ) u_win_ctrl (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (win_ctrl_en),
      .d_i       (win_ctrl_d),
      .q_o       (win_ctrl_q),
      .mismatch_o(win_ctrl_mismatch)
  );

  // The store's busy flag is the vote of its push-buffer state flops: one
  // stall cycle after a push that went into the store (a push cannot wait in
  // the front end, so the bus holds the next request instead).
  assign wb_stall_o = win_ctrl_q.stall || store_fe_busy_i;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic             rsp_ack_q;
  logic             rsp_err_q;
  logic [DataW-1:0] rsp_dat_q;
  logic             rsp_ack_d;
  logic             rsp_err_d;
  logic             rsp_flag_en;
  logic             rsp_dat_en;
  logic [DataW-1:0] rd_data;

  always_comb begin
    rd_data = '0;
    if (dec_is_global) begin
      rd_data = glob_rdata;
    end
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      if (dec_chan_hit[chan]) begin
        rd_data = chan_rdata[chan];
      end
    end
  end

  // A window write granted with CYC low gets no ACK: the next cycle may
  // already belong to a new bus cycle.
  assign rsp_ack_d   = acc_reg_ok || (win_granted && wb_cyc_i && win_req_q.we);
  assign rsp_err_d   = acc_reg_err || (win_pending && !win_granted && wb_cyc_i && win_write_hit);
  // The flags load a response and clear the cycle after it; the data only
  // loads on a register read (Wishbone reads DAT_O only with ACK).
  assign rsp_flag_en = rsp_ack_d || rsp_err_d || rsp_ack_q || rsp_err_q;
  assign rsp_dat_en  = acc_reg_ok && !wb_we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_ack_q <= 1'b0;
      rsp_err_q <= 1'b0;
    end else if (rsp_flag_en) begin
      rsp_ack_q <= rsp_ack_d;
      rsp_err_q <= rsp_err_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_dat_q <= '0;
    end else if (rsp_dat_en) begin
      rsp_dat_q <= rd_data;
    end
  end

  // A response is only driven inside the bus cycle that asked for it: with
  // CYC low the master has abandoned its requests.
  assign wb_ack_o = wb_cyc_i && (rsp_ack_q || (win_rsp_now && !pool_fe_rsp_i.uncorrectable));
  assign wb_err_o = wb_cyc_i && (rsp_err_q || (win_rsp_now && pool_fe_rsp_i.uncorrectable));
  assign wb_dat_o = win_rsp_now ? pool_fe_rsp_i.data : rsp_dat_q;

  // Response fields the front end has no use for: the tag (command reads
  // only), the corrected codeword (fix queue) and the stale mark.
  logic unused_rsp_fields;
  assign unused_rsp_fields = ^{pool_fe_rsp_i.tag, pool_fe_rsp_i.codeword, pool_fe_rsp_i.stale};

endmodule
