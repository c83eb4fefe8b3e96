// Bound checker of iv_frontend: Wishbone B4 pipelined slave protocol (one
// response per accepted request, in order, only inside its bus cycle, none
// accepted in reset), the pool window handshake with its registered port
// request, the address map's ERR rules from its own decode, and FIFO_CORR.
module iv_frontend_checker
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8,
    parameter int unsigned NREG = 512
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     wb_cyc_i,
    input logic                     wb_stb_i,
    input logic                     wb_we_i,
    input logic      [  WbAdrW-1:0] wb_adr_i,
    input logic      [  WbSelW-1:0] wb_sel_i,
    input logic      [ WbDataW-1:0] wb_dat_o,
    input logic                     wb_ack_o,
    input logic                     wb_err_o,
    input logic                     wb_stall_o,
    input logic                     store_fe_busy_i,
    input logic      [CHANNELS-1:0] fe_fifo_push_o,
    input logic      [CHANNELS-1:0] fifo_fe_full_i,
    input logic      [CHANNELS-1:0] fe_sched_resume_o,
    input logic      [CHANNELS-1:0] fe_sched_flush_o,
    input logic      [CHANNELS-1:0] fe_sched_clear_flags_o,
    input logic                     fe_chk_win_we_o,
    input logic      [CHANNELS-1:0] fe_chk_lock_set_o,
    input logic      [CHANNELS-1:0] chk_fe_lock_i,
    input logic      [RegAddrW-1:0] fe_chk_query_addr_o,
    input logic                     chk_fe_query_hit_i,
    input logic                     fe_arb_valid_o,
    input pool_req_t                fe_arb_req_o,
    input logic                     arb_fe_grant_i,
    input pool_rsp_t                pool_fe_rsp_i,
    input logic                     init_done_i,
    input logic      [CHANNELS-1:0] fifo_fe_corrected_i,
    // The FIFO_CORR count inside the front end
    input logic      [        31:0] fifo_corr_count
);

  // Address map of the specification, decoded here independently of the
  // design: byte offsets of the last register of each page, read-only ones.
  localparam logic [15:0] GlobalPageBase = 16'h0800;
  localparam logic [15:0] PoolWindowBase = 16'h1000;
  localparam logic [7:0] ChanLastOffset = 8'h50;  // RETIRED
  localparam logic [10:0] GlobLastOffset = 11'h078;  // DATA_ECC
  localparam logic [7:0] ChanCmdHiOffset = 8'h08;
  localparam logic [7:0] ChanStatusOffset = 8'h10;
  localparam logic [7:0] ChanErrDetailOffset = 8'h18;
  localparam logic [7:0] ChanRdWindowOffset = 8'h38;
  localparam logic [7:0] ChanWrWindowOffset = 8'h40;
  localparam logic [10:0] GlobScrubCtrlOffset = 11'h010;
  localparam logic [10:0] GlobFaultStatusOffset = 11'h050;
  localparam logic [10:0] GlobFaultEnableOffset = 11'h058;
  localparam logic [10:0] GlobFifoCorrOffset = 11'h068;
  localparam logic [31:0] CounterMax = '1;

  // Naming rst_ni directly in a property beside the design's asynchronous
  // flops makes the Verilator lint report it as both a synchronous and an
  // asynchronous net.
  logic                   reset_done_q;
  logic                   win_port_grant;
  logic                   accept;
  logic                   response;
  logic [            2:0] ck_chan;
  logic [            7:0] ck_chan_offset;
  logic [           10:0] ck_glob_offset;
  logic [           15:0] ck_pool_reg;
  logic                   ck_in_chan;
  logic                   ck_in_glob;
  logic                   ck_in_pool;
  logic                   ck_chan_exists;
  logic                   ck_cause_sel;
  logic                   ck_cause_align;
  logic                   ck_cause_chan_missing;
  logic                   ck_cause_chan_offset;
  logic                   ck_cause_glob_offset;
  logic                   ck_cause_pool_range;
  logic                   ck_cause_chan_readonly;
  logic                   ck_cause_glob_readonly;
  logic                   ck_cause_locked;
  logic                   ck_cause_full;
  logic                   ck_cause_any;
  logic                   ck_window;
  logic                   side_effect;
  logic [MaxChannels-1:0] ck_lock_all;
  logic [MaxChannels-1:0] ck_full_all;


  logic                   checks_armed;
  logic                   checks_off;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (checks_armed),
      .checks_off_o(checks_off)
  );

  assign win_port_grant = fe_arb_valid_o && arb_fe_grant_i;
  assign accept = wb_cyc_i && wb_stb_i && !wb_stall_o;
  assign response = wb_ack_o || wb_err_o;

  assign ck_in_chan = (wb_adr_i < GlobalPageBase);
  assign ck_in_glob = (wb_adr_i >= GlobalPageBase) && (wb_adr_i < PoolWindowBase);
  assign ck_in_pool = (wb_adr_i >= PoolWindowBase);
  assign ck_chan = wb_adr_i[10:8];
  assign ck_chan_offset = wb_adr_i[7:0];
  assign ck_glob_offset = wb_adr_i[10:0];
  assign ck_pool_reg = (wb_adr_i - PoolWindowBase) >> 3;
  assign ck_lock_all = MaxChannels'(chk_fe_lock_i);
  assign ck_full_all = MaxChannels'(fifo_fe_full_i);
  assign ck_chan_exists = (32'(ck_chan) < CHANNELS);

  assign ck_cause_sel = (wb_sel_i != 8'hFF);
  assign ck_cause_align = (wb_adr_i[2:0] != 3'd0);
  assign ck_cause_chan_missing = ck_in_chan && !ck_chan_exists;
  assign ck_cause_chan_offset = ck_in_chan && (ck_chan_offset > ChanLastOffset);
  assign ck_cause_glob_offset = ck_in_glob && (ck_glob_offset > GlobLastOffset);
  assign ck_cause_pool_range = ck_in_pool && (32'(ck_pool_reg) >= NREG);
  assign ck_cause_chan_readonly = wb_we_i && ck_in_chan &&
      ((ck_chan_offset == ChanStatusOffset) || (ck_chan_offset == ChanErrDetailOffset) ||
       (ck_chan_offset == ChanLastOffset));
  assign ck_cause_glob_readonly = wb_we_i && ck_in_glob && (ck_glob_offset <= GlobLastOffset) &&
      (ck_glob_offset != GlobScrubCtrlOffset) && (ck_glob_offset != GlobFaultStatusOffset) &&
      (ck_glob_offset != GlobFaultEnableOffset);
  assign ck_cause_locked = wb_we_i && ck_in_chan && ck_chan_exists &&
      ((ck_chan_offset == ChanRdWindowOffset) || (ck_chan_offset == ChanWrWindowOffset)) &&
      ck_lock_all[ck_chan];
  assign ck_cause_full = wb_we_i && ck_in_chan && ck_chan_exists &&
      (ck_chan_offset == ChanCmdHiOffset) && ck_full_all[ck_chan];
  assign ck_cause_any = ck_cause_sel || ck_cause_align || ck_cause_chan_missing ||
      ck_cause_chan_offset || ck_cause_glob_offset || ck_cause_pool_range ||
      ck_cause_chan_readonly || ck_cause_glob_readonly || ck_cause_locked || ck_cause_full;
  // A well-formed pool window access: it waits for the port and stalls.
  assign ck_window = ck_in_pool && !ck_cause_any;

  assign side_effect = (|fe_fifo_push_o) || (|fe_sched_resume_o) || (|fe_sched_flush_o) ||
      (|fe_sched_clear_flags_o) || fe_chk_win_we_o || (|fe_chk_lock_set_o);

  // ---------------------------------------------------------------------------
  // Outstanding requests of the current bus cycle, and the window access
  // ---------------------------------------------------------------------------
  logic [1:0] outstanding_q;
  logic       win_busy_q;
  logic       win_granted_q;
  logic       win_write_granted_q;
  logic       win_dropped_q;
  logic       win_end;
  logic       win_rsp_bus;

  // Low in reset and in the first cycle after it, when the front end's
  // flops still hold their reset values.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_done_q <= 1'b0;
    end else begin
      reset_done_q <= 1'b1;
    end
  end

  assign win_rsp_bus = pool_fe_rsp_i.valid && (pool_fe_rsp_i.src == SRC_BUS);
  // The access ends with its response on the bus, with CYC dropped before
  // its grant, or (CYC dropped after the grant) once the pool has answered.
  // The port request is a flop, so it may be granted in the very cycle CYC
  // drops: a write then ends at once, silently; a read once the pool answers.
  assign win_end = win_busy_q && (response ||
      (!win_granted_q && !wb_cyc_i && !(win_port_grant && !fe_arb_req_o.we)) ||
      (win_granted_q && win_rsp_bus) || win_write_granted_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (!wb_cyc_i) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 2'(accept) - 2'(response);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_busy_q <= 1'b0;
      win_granted_q <= 1'b0;
      win_write_granted_q <= 1'b0;
      win_dropped_q <= 1'b0;
    end else begin
      win_write_granted_q <= win_port_grant && fe_arb_req_o.we;
      if (accept && ck_window) begin
        win_busy_q <= 1'b1;
        win_granted_q <= 1'b0;
        win_dropped_q <= 1'b0;
      end else if (win_end) begin
        win_busy_q <= 1'b0;
        win_granted_q <= 1'b0;
        win_dropped_q <= 1'b0;
      end else begin
        if (win_port_grant) begin
          win_granted_q <= 1'b1;
        end
        if (win_busy_q && !wb_cyc_i) begin
          win_dropped_q <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wishbone protocol
  // ---------------------------------------------------------------------------
  // STALL is high in reset and in the cycle after it, so no request is
  // accepted that the front end could not answer. Not disabled by reset,
  // only before the first one.
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) disable iff (!checks_armed) !reset_done_q |-> !accept);

  a_stall_after_reset :
  assert property (@(posedge clk_i) disable iff (checks_off) !reset_done_q |-> wb_stall_o);

  a_no_accept_after_reset :
  assert property (@(posedge clk_i) disable iff (checks_off) !reset_done_q |-> !accept);

  a_ack_err_exclusive :
  assert property (@(posedge clk_i) disable iff (checks_off) !(wb_ack_o && wb_err_o));

  a_response_in_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) response |-> wb_cyc_i);

  a_response_outstanding :
  assert property (@(posedge clk_i) disable iff (checks_off) response |-> (outstanding_q != '0));

  // Register accesses answer the next cycle and a window access stalls, so
  // at most one request is ever outstanding and order holds by construction.
  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (checks_off) outstanding_q <= 2'd1);

  a_register_answers_next_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && !ck_window |=> response || !wb_cyc_i);

  a_window_stalls :
  assert property (@(posedge clk_i) disable iff (checks_off) accept && ck_window |=> wb_stall_o);

  a_stall_only_while_pending :
  assert property (@(posedge clk_i) disable iff (checks_off)
      wb_stall_o && reset_done_q |-> win_busy_q || store_fe_busy_i);

  a_pending_stalls :
  assert property (@(posedge clk_i) disable iff (checks_off) win_busy_q |-> wb_stall_o);

  // A window access releases STALL after its response; only a command store
  // busy cycle may hold it one cycle longer.
  a_stall_released_after_response :
  assert property (@(posedge clk_i) disable iff (checks_off)
      response && wb_stall_o |=> !wb_stall_o || store_fe_busy_i);

  // ---------------------------------------------------------------------------
  // ERR rules: every refused request gets ERR and has no side effect
  // ---------------------------------------------------------------------------
  a_refused_gets_err :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_any |=> wb_err_o || !wb_cyc_i);

  a_register_ok_gets_ack :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && !ck_cause_any && !ck_in_pool |=> wb_ack_o || !wb_cyc_i);

  a_side_effect_on_accept :
  assert property (@(posedge clk_i) disable iff (checks_off)
      side_effect |-> accept && wb_we_i && !ck_cause_any && !ck_in_pool);

  a_push_not_full :
  assert property (@(posedge clk_i) disable iff (checks_off) (fe_fifo_push_o & fifo_fe_full_i) == '0);

  // The push is decoded apart from the general path; every accepted,
  // well-formed CMD_HI write pushes its own channel's FIFO, in its accept cycle.
  a_cmd_hi_write_pushes :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && wb_we_i && !ck_cause_any && ck_in_chan && (ck_chan_offset == ChanCmdHiOffset)
      |-> fe_fifo_push_o == CHANNELS'(1 << ck_chan));

  a_push_one_channel :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(fe_fifo_push_o));

  a_lock_set_one_channel :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(fe_chk_lock_set_o));

  // ---------------------------------------------------------------------------
  // Pool window handshake
  // ---------------------------------------------------------------------------
  a_port_only_for_pending :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fe_arb_valid_o |-> win_busy_q && !win_granted_q);

  // The request is a flop: CYC low in one cycle withdraws it in the next.
  a_port_only_in_cycle :
  assert property (@(posedge clk_i) disable iff (checks_off) !wb_cyc_i |=> !fe_arb_valid_o);

  // A write asks for the port only after one cycle of range check.
  a_port_write_checked_first :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_window && wb_we_i |=> !fe_arb_valid_o);

  // A range hit of a waiting write withdraws its request the next cycle.
  a_port_write_not_in_range :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && fe_arb_req_o.we && chk_fe_query_hit_i |=> !fe_arb_valid_o);

  a_query_is_pending_address :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q |-> fe_chk_query_addr_o == fe_arb_req_o.addr);

  a_port_request_stable :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fe_arb_valid_o && !arb_fe_grant_i |=> $stable(
      fe_arb_req_o
  ));

  // The request is withdrawn only by a refusal (answered ERR) or by CYC,
  // each seen one cycle before.
  a_port_request_held :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fe_arb_valid_o && !arb_fe_grant_i && wb_cyc_i && !(fe_arb_req_o.we && chk_fe_query_hit_i)
      |=> fe_arb_valid_o);

  // A grant is final: a hit in the grant cycle no longer refuses the write.
  a_refused_window_write_err :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && !win_granted_q && !win_port_grant && !response && wb_cyc_i &&
      fe_arb_req_o.we && chk_fe_query_hit_i |=> wb_err_o || !wb_cyc_i);

  a_window_write_ack_after_grant :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_port_grant && wb_cyc_i && fe_arb_req_o.we |=> wb_ack_o || !wb_cyc_i);

  // Granted as CYC drops: the write lands, no response in a later bus cycle.
  a_window_write_dropped_at_grant :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_port_grant && !wb_cyc_i && fe_arb_req_o.we |=> !response && !wb_stall_o);

  a_window_read_answer :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && win_granted_q && !win_dropped_q && wb_cyc_i && win_rsp_bus |->
      (pool_fe_rsp_i.uncorrectable ? wb_err_o :
       (wb_ack_o && (wb_dat_o == pool_fe_rsp_i.data))));

  a_window_dropped_silent :
  assert property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && win_dropped_q |-> !response);

  // ---------------------------------------------------------------------------
  // FIFO_CORR: every report of every FIFO counted in the cycle it arrives,
  // saturating, and read back as the count of the accept cycle
  // ---------------------------------------------------------------------------
  logic        [31:0] fifo_corr_expect_q;
  logic               fifo_corr_expect_valid_q;
  logic        [32:0] fifo_corr_sum;
  int unsigned        fifo_corr_reports;
  logic               fifo_corr_read;

  always_comb begin
    fifo_corr_reports = 0;
    for (int unsigned chan = 0; chan < CHANNELS; chan++) begin
      fifo_corr_reports = fifo_corr_reports + 32'(fifo_fe_corrected_i[chan]);
    end
  end

  assign fifo_corr_sum = {1'b0, fifo_corr_count} + 33'(fifo_corr_reports);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_corr_expect_q <= '0;
      fifo_corr_expect_valid_q <= 1'b0;
    end else begin
      fifo_corr_expect_q <= fifo_corr_sum[32] ? CounterMax : fifo_corr_sum[31:0];
      fifo_corr_expect_valid_q <= 1'b1;
    end
  end

  assign fifo_corr_read = accept && !wb_we_i && ck_in_glob &&
      (ck_glob_offset == GlobFifoCorrOffset) && !ck_cause_any;

  a_fifo_corr_zero_after_reset :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !fifo_corr_expect_valid_q |-> fifo_corr_count == '0);

  a_fifo_corr_counts_reports :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_corr_expect_valid_q |-> fifo_corr_count == fifo_corr_expect_q);

  a_fifo_corr_read_back :
  assert property (@(posedge clk_i) disable iff (checks_off)
      fifo_corr_read |=> !wb_cyc_i || (wb_ack_o && wb_dat_o == 64'($past(
      fifo_corr_count
  ))));

  c_fifo_corr_report :
  cover property (@(posedge clk_i) disable iff (checks_off) fifo_corr_reports != 0);

  c_fifo_corr_reports_together :
  cover property (@(posedge clk_i) disable iff (checks_off) fifo_corr_reports > 1);

  c_fifo_corr_read :
  cover property (@(posedge clk_i) disable iff (checks_off) fifo_corr_read);

  // ---------------------------------------------------------------------------
  // Covers: each ERR case of the address map, and the window's paths
  // ---------------------------------------------------------------------------
  c_wb_err_sel :
  cover property (@(posedge clk_i) disable iff (checks_off) accept && ck_cause_sel ##1 wb_err_o);

  c_wb_err_align :
  cover property (@(posedge clk_i) disable iff (checks_off) accept && ck_cause_align ##1 wb_err_o);

  c_wb_err_chan_missing :
  cover property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_chan_missing ##1 wb_err_o);

  c_wb_err_chan_offset :
  cover property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_chan_offset ##1 wb_err_o);

  c_wb_err_glob_offset :
  cover property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_glob_offset ##1 wb_err_o);

  c_wb_err_pool_range :
  cover property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_pool_range ##1 wb_err_o);

  c_wb_err_chan_readonly :
  cover property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_chan_readonly ##1 wb_err_o);

  c_wb_err_glob_readonly :
  cover property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_glob_readonly ##1 wb_err_o);

  c_wb_err_locked :
  cover property (@(posedge clk_i) disable iff (checks_off) accept && ck_cause_locked ##1 wb_err_o);

  c_wb_err_full :
  cover property (@(posedge clk_i) disable iff (checks_off) accept && ck_cause_full ##1 wb_err_o);

  c_wb_err_window_write_in_range :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && !win_granted_q && !response && wb_cyc_i && fe_arb_req_o.we && chk_fe_query_hit_i
      ##1 wb_err_o);

  c_wb_err_window_read_uncorrectable :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && win_rsp_bus && pool_fe_rsp_i.uncorrectable && wb_err_o);

  c_window_read_ack :
  cover property (@(posedge clk_i) disable iff (checks_off) win_busy_q && win_rsp_bus && wb_ack_o);

  c_window_write_ack :
  cover property (@(posedge clk_i) disable iff (checks_off) win_write_granted_q && wb_ack_o);

  c_window_abandoned_before_grant :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && !win_granted_q && !win_port_grant && !wb_cyc_i);

  c_window_read_granted_as_cyc_drops :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_port_grant && !fe_arb_req_o.we && !wb_cyc_i);

  c_window_write_granted_as_cyc_drops :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_port_grant && fe_arb_req_o.we && !wb_cyc_i);

  c_window_write_granted_in_hit_cycle :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_port_grant && fe_arb_req_o.we && chk_fe_query_hit_i);

  c_window_write_hit_while_requesting :
  cover property (@(posedge clk_i) disable iff (checks_off)
      fe_arb_valid_o && !arb_fe_grant_i && fe_arb_req_o.we && chk_fe_query_hit_i);

  c_request_held_off_in_reset :
  cover property (@(posedge clk_i) disable iff (!checks_armed) !rst_ni && wb_cyc_i && wb_stb_i);

  c_request_held_off_after_reset :
  cover property (@(posedge clk_i) disable iff (checks_off) !reset_done_q && wb_cyc_i && wb_stb_i);

  c_window_abandoned_after_grant :
  cover property (@(posedge clk_i) disable iff (checks_off)
      win_busy_q && win_dropped_q && win_rsp_bus);

  c_window_waits_for_port :
  cover property (@(posedge clk_i) disable iff (checks_off) fe_arb_valid_o && !arb_fe_grant_i);

  c_window_waits_for_init :
  cover property (@(posedge clk_i) disable iff (checks_off) fe_arb_valid_o && !init_done_i);

  c_push :
  cover property (@(posedge clk_i) disable iff (checks_off) |fe_fifo_push_o);

  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (checks_off) accept ##1 accept && response);

  // Response fields no property here looks at.
  logic unused_rsp_fields;
  assign unused_rsp_fields = ^{pool_fe_rsp_i.addr, pool_fe_rsp_i.tag, pool_fe_rsp_i.codeword,
                               pool_fe_rsp_i.corrected, pool_fe_rsp_i.syndrome,
                               pool_fe_rsp_i.stale};

  // ---------------------------------------------------------------------------
  // Twins of the formal properties (frontend)
  // ---------------------------------------------------------------------------
  // Existing twins: a_ack_err_exclusive p_ack_err_exclusive,
  // a_response_outstanding and a_one_outstanding p_response_only_for_request,
  // a_register_ok_gets_ack p_ack_register_ok, a_side_effect_on_accept
  // p_refused_no_side_effect, a_push_not_full p_push_not_full. A refused
  // request answers in the next cycle, as a register access does.
  localparam int unsigned TwinGrantBound = 16;
  localparam int unsigned TwinResponseBound = 22;

  logic       twin_unmapped;
  logic [4:0] twin_wait_q;
  logic [4:0] twin_grant_wait_q;
  logic       twin_grant_late_q;

  assign twin_unmapped = ck_cause_align || ck_cause_chan_missing || ck_cause_chan_offset ||
      ck_cause_glob_offset || ck_cause_pool_range;

  // Cycles the outstanding request has waited; cycles the port request has
  // waited, and whether it ever waited past the specification's bus bound
  // (the formal proof assumes it never does).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      twin_wait_q       <= '0;
      twin_grant_wait_q <= '0;
      twin_grant_late_q <= 1'b0;
    end else begin
      if (!wb_cyc_i || accept || response || (outstanding_q == '0)) begin
        twin_wait_q <= '0;
      end else if (twin_wait_q != '1) begin
        twin_wait_q <= twin_wait_q + 5'd1;
      end
      if (fe_arb_valid_o && !arb_fe_grant_i) begin
        if (twin_grant_wait_q != '1) begin
          twin_grant_wait_q <= twin_grant_wait_q + 5'd1;
        end
      end else begin
        twin_grant_wait_q <= '0;
      end
      if (twin_grant_wait_q >= 5'(TwinGrantBound)) begin
        twin_grant_late_q <= 1'b1;
      end
    end
  end

  // Twin of p_response_bounded.
  a_twin_response_bounded :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !twin_grant_late_q && (outstanding_q != '0) |-> (twin_wait_q < 5'(TwinResponseBound)));

  // Twin of p_err_partial_sel.
  a_twin_err_partial_sel :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_sel |=> !wb_cyc_i || wb_err_o);

  // Twin of p_err_unmapped (unmapped or misaligned).
  a_twin_err_unmapped :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && twin_unmapped |=> !wb_cyc_i || wb_err_o);

  // Twin of p_err_locked_window_write.
  a_twin_err_locked_window_write :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_locked |=> !wb_cyc_i || wb_err_o);

  // Twin of p_err_push_full.
  a_twin_err_push_full :
  assert property (@(posedge clk_i) disable iff (checks_off)
      accept && ck_cause_full |=> !wb_cyc_i || wb_err_o);
  // ---------------------------------------------------------------------------
  // End of the twins of the formal properties
  // ---------------------------------------------------------------------------

endmodule

bind iv_frontend iv_frontend_checker #(
    .CHANNELS(CHANNELS),
    .NREG    (NREG)
) u_iv_frontend_checker (.*);
