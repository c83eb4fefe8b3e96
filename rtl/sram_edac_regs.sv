// Register file of sram_edac: Wishbone B4 pipelined slave answering in the
// cycle after acceptance; timing and enable configuration in TMR; error log,
// write-protection log, diagnostics, interrupt status and enables.
module sram_edac_regs
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W     = 19,
    parameter  int unsigned BANKS      = 2,
    parameter  int unsigned WBUF_DEPTH = 2,
    localparam int unsigned MemAddrW   = ADDR_W + 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Wishbone B4 pipelined slave, byte address
    input  logic                     reg_cyc_i,
    input  logic                     reg_stb_i,
    input  logic                     reg_we_i,
    input  logic      [         7:0] reg_adr_i,
    input  logic      [        31:0] reg_dat_i,
    input  logic      [         3:0] reg_sel_i,
    output logic      [        31:0] reg_dat_o,
    output logic                     reg_ack_o,
    output logic                     reg_err_o,
    output logic                     reg_stall_o,
    // Configuration
    output timing_t                  regs_seq_timing_o,
    output ctrl_t                    regs_seq_ctrl_o,
    output diag_cfg_t                regs_seq_diag_o,
    output logic      [        15:0] regs_scrub_interval_o,
    output logic      [MemAddrW-1:0] regs_scrub_start_o,
    output logic      [MemAddrW-1:0] regs_scrub_end_o,
    output logic      [         1:0] regs_mem_wp_en_o,
    output logic      [MemAddrW-1:0] regs_mem_wp0_start_o,
    output logic      [MemAddrW-1:0] regs_mem_wp0_end_o,
    output logic      [MemAddrW-1:0] regs_mem_wp1_start_o,
    output logic      [MemAddrW-1:0] regs_mem_wp1_end_o,
    // Events
    input  logic                     seq_regs_xor_used_i,
    input  logic                     seq_regs_ovr_used_i,
    input  logic                     seq_regs_err_valid_i,
    input  err_info_t                seq_regs_err_info_i,
    input  logic      [MemAddrW-1:0] seq_regs_err_addr_i,
    input  logic                     seq_regs_cb_valid_i,
    input  logic      [  CheckW-1:0] seq_regs_cb_raw_i,
    input  logic      [  CheckW-1:0] seq_regs_cb_syndrome_i,
    input  logic                     mem_regs_wp_valid_i,
    input  logic      [MemAddrW-1:0] mem_regs_wp_addr_i,
    input  logic      [MemAddrW-1:0] scrub_regs_next_addr_i,
    input  logic      [        31:0] scrub_regs_passes_i,
    // Voter disagreement in any other unit this cycle
    input  logic                     units_regs_tmr_mismatch_i,
    output logic                     irq_corr_o,
    output logic                     irq_uncorr_o
);

  localparam logic [15:0] CountMax = '1;
  localparam logic [31:0] MismatchMax = '1;
  localparam logic [MemAddrW-1:0] ScrubEndReset = MemAddrW'(BANKS * (2 ** ADDR_W) - 1);

  // ---------------------------------------------------------------------------
  // Configuration, held in TMR
  // ---------------------------------------------------------------------------
  typedef struct packed {
    ctrl_t               ctrl;
    timing_t             timing;
    logic [15:0]         scrub_interval;
    logic [MemAddrW-1:0] scrub_start;
    logic [MemAddrW-1:0] scrub_end;
    logic [1:0]          wp_en;
    logic [MemAddrW-1:0] wp0_start;
    logic [MemAddrW-1:0] wp0_end;
    logic [MemAddrW-1:0] wp1_start;
    logic [MemAddrW-1:0] wp1_end;
  } cfg_t;

  localparam cfg_t CfgReset = '{
      ctrl: CtrlReset,
      timing: TimingReset,
      scrub_interval: ScrubIntervalReset,
      scrub_start: '0,
      scrub_end: ScrubEndReset,
      wp_en: 2'b00,
      wp0_start: '0,
      wp0_end: '0,
      wp1_start: '0,
      wp1_end: '0
  };

  cfg_t cfg_q;
  cfg_t cfg_d;
  logic cfg_en;
  logic cfg_mismatch;

  iv_tmr_reg #(
      .WIDTH      ($bits(cfg_t)),
      .RESET_VALUE(CfgReset)
  ) u_cfg_tmr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (cfg_en),
      .d_i       (cfg_d),
      .q_o       (cfg_q),
      .mismatch_o(cfg_mismatch)
  );

  // ---------------------------------------------------------------------------
  // Bus decode
  // ---------------------------------------------------------------------------
  logic           bus_accept;
  logic           bus_mapped;
  logic           bus_writable;
  logic           bus_value_ok;
  logic           bus_ok;
  logic           bus_write;
  timing_t        bus_timing;
  logic    [31:0] read_value;

  assign bus_accept = reg_cyc_i && reg_stb_i;
  assign bus_timing = '{
          ta_bank: reg_dat_i[22:20],
          ta_rw: reg_dat_i[18:16],
          hold: reg_dat_i[14:12],
          wrwidth: reg_dat_i[11:8],
          rdwait: reg_dat_i[7:4],
          setup: reg_dat_i[2:0]
      };

  always_comb begin
    bus_mapped   = 1'b1;
    bus_writable = 1'b1;
    bus_value_ok = 1'b1;
    unique case (reg_adr_i)
      RegId, RegParams, RegScrubStatus, RegScrubPasses, RegErrCount, RegFirstErrAddr,
          RegFirstErrInfo, RegLastErrAddr, RegLastErrInfo, RegLogStatus, RegDiagLastCb,
          RegWpLog, RegWpLast, RegTmrMismatch: begin
        bus_writable = 1'b0;
      end
      RegTiming: begin
        bus_value_ok = (bus_timing.setup != '0) && (bus_timing.wrwidth != '0);
      end
      RegScrubInterval: begin
        bus_value_ok = (reg_dat_i[15:0] >= ScrubIntervalMin);
      end
      RegScrubStart, RegScrubEnd: begin
        // The scrubber walks mapped words only.
        bus_value_ok = (32'(reg_dat_i[MemAddrW-1:ADDR_W]) < BANKS);
      end
      RegCtrl, RegLogClear, RegIrqStatus, RegIrqEnable, RegDiagCtrl, RegDiagXorData,
          RegDiagXorCb, RegDiagCbOvr, RegWpCtrl, RegWp0Start, RegWp0End, RegWp1Start,
          RegWp1End: begin
      end
      default: begin
        bus_mapped = 1'b0;
      end
    endcase
  end

  assign bus_ok = bus_mapped && (reg_sel_i == 4'hF) && (!reg_we_i || (bus_writable && bus_value_ok));
  assign bus_write = bus_accept && reg_we_i && bus_ok;

  logic wr_ctrl;
  logic wr_timing;
  logic wr_interval;
  logic wr_scrub_start;
  logic wr_scrub_end;
  logic wr_wp_ctrl;
  logic wr_wp0_start;
  logic wr_wp0_end;
  logic wr_wp1_start;
  logic wr_wp1_end;
  logic wr_log_clear;
  logic wr_irq_status;
  logic wr_irq_enable;
  logic wr_diag_ctrl;
  logic wr_diag_xor_data;
  logic wr_diag_xor_cb;
  logic wr_diag_cb_ovr;

  assign wr_ctrl = bus_write && (reg_adr_i == RegCtrl);
  assign wr_timing = bus_write && (reg_adr_i == RegTiming);
  assign wr_interval = bus_write && (reg_adr_i == RegScrubInterval);
  assign wr_scrub_start = bus_write && (reg_adr_i == RegScrubStart);
  assign wr_scrub_end = bus_write && (reg_adr_i == RegScrubEnd);
  assign wr_wp_ctrl = bus_write && (reg_adr_i == RegWpCtrl);
  assign wr_wp0_start = bus_write && (reg_adr_i == RegWp0Start);
  assign wr_wp0_end = bus_write && (reg_adr_i == RegWp0End);
  assign wr_wp1_start = bus_write && (reg_adr_i == RegWp1Start);
  assign wr_wp1_end = bus_write && (reg_adr_i == RegWp1End);
  assign wr_log_clear = bus_write && (reg_adr_i == RegLogClear) && reg_dat_i[0];
  assign wr_irq_status = bus_write && (reg_adr_i == RegIrqStatus);
  assign wr_irq_enable = bus_write && (reg_adr_i == RegIrqEnable);
  assign wr_diag_ctrl = bus_write && (reg_adr_i == RegDiagCtrl);
  assign wr_diag_xor_data = bus_write && (reg_adr_i == RegDiagXorData);
  assign wr_diag_xor_cb = bus_write && (reg_adr_i == RegDiagXorCb);
  assign wr_diag_cb_ovr = bus_write && (reg_adr_i == RegDiagCbOvr);

  assign cfg_en = wr_ctrl || wr_timing || wr_interval || wr_scrub_start || wr_scrub_end ||
      wr_wp_ctrl || wr_wp0_start || wr_wp0_end || wr_wp1_start || wr_wp1_end;

  always_comb begin
    cfg_d = cfg_q;
    if (wr_ctrl) begin
      cfg_d.ctrl = '{scrub_en: reg_dat_i[2], uncorr_err: reg_dat_i[1], wb_en: reg_dat_i[0]};
    end
    if (wr_timing) begin
      cfg_d.timing = bus_timing;
    end
    if (wr_interval) begin
      cfg_d.scrub_interval = reg_dat_i[15:0];
    end
    if (wr_scrub_start) begin
      cfg_d.scrub_start = reg_dat_i[MemAddrW-1:0];
    end
    if (wr_scrub_end) begin
      cfg_d.scrub_end = reg_dat_i[MemAddrW-1:0];
    end
    if (wr_wp_ctrl) begin
      cfg_d.wp_en = reg_dat_i[1:0];
    end
    if (wr_wp0_start) begin
      cfg_d.wp0_start = reg_dat_i[MemAddrW-1:0];
    end
    if (wr_wp0_end) begin
      cfg_d.wp0_end = reg_dat_i[MemAddrW-1:0];
    end
    if (wr_wp1_start) begin
      cfg_d.wp1_start = reg_dat_i[MemAddrW-1:0];
    end
    if (wr_wp1_end) begin
      cfg_d.wp1_end = reg_dat_i[MemAddrW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Diagnostics
  // ---------------------------------------------------------------------------
  logic              xor_arm_q;
  logic              ovr_arm_q;
  logic [ DataW-1:0] xor_data_q;
  logic [CheckW-1:0] xor_cb_q;
  logic [CheckW-1:0] cb_ovr_q;
  logic [CheckW-1:0] last_cb_raw_q;
  logic [CheckW-1:0] last_cb_syndrome_q;

  // A register write arms or disarms; otherwise use by a bus write disarms.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_arm_q <= 1'b0;
      ovr_arm_q <= 1'b0;
    end else if (wr_diag_ctrl) begin
      xor_arm_q <= reg_dat_i[0];
      ovr_arm_q <= reg_dat_i[1];
    end else begin
      xor_arm_q <= xor_arm_q && !seq_regs_xor_used_i;
      ovr_arm_q <= ovr_arm_q && !seq_regs_ovr_used_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_data_q <= '0;
    end else if (wr_diag_xor_data) begin
      xor_data_q <= reg_dat_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xor_cb_q <= '0;
    end else if (wr_diag_xor_cb) begin
      xor_cb_q <= reg_dat_i[CheckW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cb_ovr_q <= '0;
    end else if (wr_diag_cb_ovr) begin
      cb_ovr_q <= reg_dat_i[CheckW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_cb_raw_q <= '0;
      last_cb_syndrome_q <= '0;
    end else if (seq_regs_cb_valid_i) begin
      last_cb_raw_q <= seq_regs_cb_raw_i;
      last_cb_syndrome_q <= seq_regs_cb_syndrome_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log. LOG_CLEAR applies first, so an event in its cycle is kept.
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    err_info_t           info;
    logic [MemAddrW-1:0] addr;
  } err_log_t;

  logic                    ev_corr;
  logic                    ev_uncorr;
  logic                    ev_wprot;
  logic     [        15:0] corr_cnt_q;
  logic     [        15:0] corr_cnt_d;
  logic     [        15:0] uncorr_cnt_q;
  logic     [        15:0] uncorr_cnt_d;
  logic     [        15:0] wp_cnt_q;
  logic     [        15:0] wp_cnt_d;
  logic     [        15:0] corr_base;
  logic     [        15:0] uncorr_base;
  logic     [        15:0] wp_base;
  err_log_t                first_q;
  err_log_t                first_d;
  err_log_t                last_q;
  err_log_t                last_d;
  err_log_t                event_log;
  logic     [MemAddrW-1:0] wp_last_q;
  logic     [MemAddrW-1:0] wp_last_d;
  logic     [         3:0] log_status_q;
  logic     [         3:0] log_status_d;
  logic                    saturated_now;
  logic                    log_en;

  assign ev_corr = seq_regs_err_valid_i && !seq_regs_err_info_i.uncorr;
  assign ev_uncorr = seq_regs_err_valid_i && seq_regs_err_info_i.uncorr;
  assign ev_wprot = mem_regs_wp_valid_i;
  assign event_log = '{valid: 1'b1, info: seq_regs_err_info_i, addr: seq_regs_err_addr_i};

  assign corr_base = wr_log_clear ? '0 : corr_cnt_q;
  assign uncorr_base = wr_log_clear ? '0 : uncorr_cnt_q;
  assign wp_base = wr_log_clear ? '0 : wp_cnt_q;
  assign corr_cnt_d = (ev_corr && (corr_base != CountMax)) ? corr_base + 16'd1 : corr_base;
  assign uncorr_cnt_d = (ev_uncorr && (uncorr_base != CountMax)) ? uncorr_base + 16'd1 :
      uncorr_base;
  assign wp_cnt_d = (ev_wprot && (wp_base != CountMax)) ? wp_base + 16'd1 : wp_base;
  // A counter saturates when an increment takes it to its maximum.
  assign saturated_now = (ev_corr && (corr_base == CountMax - 16'd1)) ||
      (ev_uncorr && (uncorr_base == CountMax - 16'd1)) ||
      (ev_wprot && (wp_base == CountMax - 16'd1));

  always_comb begin
    first_d = wr_log_clear ? '0 : first_q;
    last_d = wr_log_clear ? '0 : last_q;
    wp_last_d = wr_log_clear ? '0 : wp_last_q;
    log_status_d = wr_log_clear ? '0 : log_status_q;
    if (seq_regs_err_valid_i) begin
      if (!first_d.valid) begin
        first_d = event_log;
      end
      last_d = event_log;
    end
    if (ev_wprot) begin
      wp_last_d = mem_regs_wp_addr_i;
    end
    log_status_d = log_status_d | {saturated_now, ev_wprot, ev_uncorr, ev_corr};
  end

  assign log_en = wr_log_clear || seq_regs_err_valid_i || ev_wprot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_cnt_q <= '0;
      uncorr_cnt_q <= '0;
      wp_cnt_q <= '0;
      first_q <= '0;
      last_q <= '0;
      wp_last_q <= '0;
      log_status_q <= '0;
    end else if (log_en) begin
      corr_cnt_q <= corr_cnt_d;
      uncorr_cnt_q <= uncorr_cnt_d;
      wp_cnt_q <= wp_cnt_d;
      first_q <= first_d;
      last_q <= last_d;
      wp_last_q <= wp_last_d;
      log_status_q <= log_status_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts: W1C status, enables, flopped outputs. An event in the cycle of
  // a clear wins.
  // ---------------------------------------------------------------------------
  logic [2:0] irq_status_q;
  logic [2:0] irq_status_d;
  logic [2:0] irq_enable_q;
  logic [2:0] irq_events;
  logic       irq_corr_q;
  logic       irq_uncorr_q;

  assign irq_events = {ev_wprot, ev_uncorr, ev_corr};
  assign irq_status_d = (wr_irq_status ? (irq_status_q & ~reg_dat_i[2:0]) : irq_status_q) |
      irq_events;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= IrqEnableReset;
    end else if (wr_irq_enable) begin
      irq_enable_q <= reg_dat_i[2:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_corr_q   <= 1'b0;
      irq_uncorr_q <= 1'b0;
    end else begin
      irq_corr_q <= irq_status_q[IrqCorr] && irq_enable_q[IrqCorr];
      irq_uncorr_q <= (irq_status_q[IrqUncorr] && irq_enable_q[IrqUncorr]) ||
          (irq_status_q[IrqWprot] && irq_enable_q[IrqWprot]);
    end
  end

  // ---------------------------------------------------------------------------
  // TMR mismatch counter: cycles with any voter disagreement
  // ---------------------------------------------------------------------------
  logic [31:0] mismatch_cnt_q;
  logic        mismatch_any;

  assign mismatch_any = cfg_mismatch || units_regs_tmr_mismatch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mismatch_cnt_q <= '0;
    end else if (mismatch_any && (mismatch_cnt_q != MismatchMax)) begin
      mismatch_cnt_q <= mismatch_cnt_q + 32'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and responses
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] addr_word(logic [MemAddrW-1:0] addr);
    return 32'(addr);
  endfunction

  function automatic logic [31:0] info_word(logic valid, err_info_t info);
    return {valid, 18'd0, info.uncorr, 2'd0, info.src, 1'b0, info.syndrome};
  endfunction

  always_comb begin
    read_value = '0;
    unique case (reg_adr_i)
      RegId: read_value = IdValue;
      RegParams:
      read_value = {VersionValue, 1'b0, 3'(WBUF_DEPTH), 1'b0, 3'(BANKS), 3'd0, 5'(ADDR_W)};
      RegCtrl: read_value = 32'(cfg_q.ctrl);
      RegTiming:
      read_value = {
        9'd0,
        cfg_q.timing.ta_bank,
        1'b0,
        cfg_q.timing.ta_rw,
        1'b0,
        cfg_q.timing.hold,
        cfg_q.timing.wrwidth,
        cfg_q.timing.rdwait,
        1'b0,
        cfg_q.timing.setup
      };
      RegScrubInterval: read_value = 32'(cfg_q.scrub_interval);
      RegScrubStart: read_value = addr_word(cfg_q.scrub_start);
      RegScrubEnd: read_value = addr_word(cfg_q.scrub_end);
      RegScrubStatus: read_value = addr_word(scrub_regs_next_addr_i);
      RegScrubPasses: read_value = scrub_regs_passes_i;
      RegErrCount: read_value = {uncorr_cnt_q, corr_cnt_q};
      RegFirstErrAddr: read_value = addr_word(first_q.addr);
      RegFirstErrInfo: read_value = info_word(first_q.valid, first_q.info);
      RegLastErrAddr: read_value = addr_word(last_q.addr);
      RegLastErrInfo: read_value = info_word(last_q.valid, last_q.info);
      RegLogStatus: read_value = 32'(log_status_q);
      RegIrqStatus: read_value = 32'(irq_status_q);
      RegIrqEnable: read_value = 32'(irq_enable_q);
      RegDiagCtrl: read_value = {30'd0, ovr_arm_q, xor_arm_q};
      RegDiagXorData: read_value = xor_data_q;
      RegDiagXorCb: read_value = 32'(xor_cb_q);
      RegDiagCbOvr: read_value = 32'(cb_ovr_q);
      RegDiagLastCb: read_value = {17'd0, last_cb_syndrome_q, 1'b0, last_cb_raw_q};
      RegWpCtrl: read_value = 32'(cfg_q.wp_en);
      RegWp0Start: read_value = addr_word(cfg_q.wp0_start);
      RegWp0End: read_value = addr_word(cfg_q.wp0_end);
      RegWp1Start: read_value = addr_word(cfg_q.wp1_start);
      RegWp1End: read_value = addr_word(cfg_q.wp1_end);
      RegWpLog: read_value = 32'(wp_cnt_q);
      RegWpLast: read_value = addr_word(wp_last_q);
      RegTmrMismatch: read_value = mismatch_cnt_q;
      default: read_value = '0;
    endcase
  end

  logic        ack_q;
  logic        err_q;
  logic [31:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      err_q <= 1'b0;
    end else begin
      ack_q <= bus_accept && bus_ok;
      err_q <= bus_accept && !bus_ok;
    end
  end

  // Read data is loaded by every read acceptance and cleared by any other
  // response, so a write's ACK carries zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (bus_accept) begin
      rdata_q <= (!reg_we_i && bus_ok) ? read_value : '0;
    end
  end

  assign reg_dat_o = rdata_q;
  assign reg_ack_o = ack_q;
  assign reg_err_o = err_q;
  // The register port answers every request in the next cycle: it never stalls.
  assign reg_stall_o = 1'b0;
  assign irq_corr_o = irq_corr_q;
  assign irq_uncorr_o = irq_uncorr_q;

  assign regs_seq_timing_o = cfg_q.timing;
  assign regs_seq_ctrl_o = cfg_q.ctrl;
  assign regs_seq_diag_o = '{
          xor_arm: xor_arm_q,
          ovr_arm: ovr_arm_q,
          xor_data: xor_data_q,
          xor_cb: xor_cb_q,
          ovr_cb: cb_ovr_q
      };
  assign regs_scrub_interval_o = cfg_q.scrub_interval;
  assign regs_scrub_start_o = cfg_q.scrub_start;
  assign regs_scrub_end_o = cfg_q.scrub_end;
  assign regs_mem_wp_en_o = cfg_q.wp_en;
  assign regs_mem_wp0_start_o = cfg_q.wp0_start;
  assign regs_mem_wp0_end_o = cfg_q.wp0_end;
  assign regs_mem_wp1_start_o = cfg_q.wp1_start;
  assign regs_mem_wp1_end_o = cfg_q.wp1_end;

endmodule
