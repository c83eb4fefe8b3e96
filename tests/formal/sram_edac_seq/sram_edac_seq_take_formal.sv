// Formal wrapper of sram_edac_seq, at its operation boundaries: queue pops
// and scrub grants only at a boundary and one at a time, no scrub read
// directly after a scrub read while the queue head waits, a waiting head
// taken within a bounded number of boundaries, and one result per popped
// read or read-modify-write, in pop order. Every input is free but the
// queue's and the registers' rules; both resets come from one source
// through their synchronizers, as in the top.
module sram_edac_seq_take_formal
  import sram_edac_pkg::*;
#(
    parameter  int unsigned ADDR_W   = 19,
    parameter  int unsigned BANKS    = 2,
    localparam int unsigned MemAddrW = ADDR_W + 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input timing_t                  regs_seq_timing_i,
    input ctrl_t                    regs_seq_ctrl_i,
    input diag_cfg_t                regs_seq_diag_i,
    input logic                     mem_seq_head_valid_i,
    input req_kind_e                mem_seq_head_kind_i,
    input logic      [MemAddrW-1:0] mem_seq_head_addr_i,
    input logic      [   CodeW-1:0] mem_seq_head_cw_i,
    input logic      [         3:0] mem_seq_head_sel_i,
    input logic      [   SlotW-1:0] mem_seq_head_slot_i,
    input logic                     scrub_seq_req_i,
    input logic      [MemAddrW-1:0] scrub_seq_addr_i,
    input logic      [   DataW-1:0] sram_dq_i,
    input logic      [  CheckW-1:0] sram_cb_i
);

  // Boundaries a waiting head can be passed over at: the write-back of the
  // read before it, the read it parked resumed, a scrub read, that read's
  // write-back parking the scrub read, and the scrub read resumed.
  localparam int unsigned WaitBound = 6;
  localparam int unsigned WaitW = 3;
  // Results outstanding at most: a read's decode follows the pop of the
  // next request.
  localparam int unsigned PendingMax = 2;
  localparam int unsigned PendingW = 2;

  logic                     rst_sync_n;
  logic                     pin_rst_sync_n;
  logic                     xor_used_unused;
  logic                     ovr_used_unused;
  logic                     pop;
  logic                     done;
  logic      [   SlotW-1:0] done_slot;
  logic                     done_err_unused;
  logic      [   DataW-1:0] done_data_unused;
  logic                     grant;
  logic                     err_valid_unused;
  err_info_t                err_info_unused;
  logic      [MemAddrW-1:0] err_addr_unused;
  logic                     cb_valid_unused;
  logic      [  CheckW-1:0] cb_raw_unused;
  logic      [  CheckW-1:0] cb_syndrome_unused;
  logic      [  ADDR_W-1:0] sram_addr_unused;
  logic      [   BANKS-1:0] sram_ce_n_unused;
  logic                     sram_oe_n_unused;
  logic                     sram_we_n_unused;
  logic      [   DataW-1:0] sram_dq_unused;
  logic                     sram_dq_oe_unused;
  logic      [  CheckW-1:0] sram_cb_unused;
  logic                     sram_cb_oe_unused;
  logic                     tmr_mismatch_unused;

  iv_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  iv_reset_sync u_pin_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(pin_rst_sync_n)
  );

  sram_edac_seq #(
      .ADDR_W(ADDR_W),
      .BANKS (BANKS)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .pin_rst_ni            (pin_rst_sync_n),
      .regs_seq_timing_i     (regs_seq_timing_i),
      .regs_seq_ctrl_i       (regs_seq_ctrl_i),
      .regs_seq_diag_i       (regs_seq_diag_i),
      .seq_regs_xor_used_o   (xor_used_unused),
      .seq_regs_ovr_used_o   (ovr_used_unused),
      .mem_seq_head_valid_i  (mem_seq_head_valid_i),
      .mem_seq_head_kind_i   (mem_seq_head_kind_i),
      .mem_seq_head_addr_i   (mem_seq_head_addr_i),
      .mem_seq_head_cw_i     (mem_seq_head_cw_i),
      .mem_seq_head_sel_i    (mem_seq_head_sel_i),
      .mem_seq_head_slot_i   (mem_seq_head_slot_i),
      .seq_mem_pop_o         (pop),
      .seq_mem_done_o        (done),
      .seq_mem_done_slot_o   (done_slot),
      .seq_mem_done_err_o    (done_err_unused),
      .seq_mem_done_data_o   (done_data_unused),
      .scrub_seq_req_i       (scrub_seq_req_i),
      .scrub_seq_addr_i      (scrub_seq_addr_i),
      .seq_scrub_grant_o     (grant),
      .seq_regs_err_valid_o  (err_valid_unused),
      .seq_regs_err_info_o   (err_info_unused),
      .seq_regs_err_addr_o   (err_addr_unused),
      .seq_regs_cb_valid_o   (cb_valid_unused),
      .seq_regs_cb_raw_o     (cb_raw_unused),
      .seq_regs_cb_syndrome_o(cb_syndrome_unused),
      .sram_addr_o           (sram_addr_unused),
      .sram_ce_n_o           (sram_ce_n_unused),
      .sram_oe_n_o           (sram_oe_n_unused),
      .sram_we_n_o           (sram_we_n_unused),
      .sram_dq_o             (sram_dq_unused),
      .sram_dq_oe_o          (sram_dq_oe_unused),
      .sram_dq_i             (sram_dq_i),
      .sram_cb_o             (sram_cb_unused),
      .sram_cb_oe_o          (sram_cb_oe_unused),
      .sram_cb_i             (sram_cb_i),
      .tmr_mismatch_o        (tmr_mismatch_unused)
  );

  // The last operation taken was a scrub read, with no queue pop and no idle
  // cycle since; and the boundaries the present head has waited through.
  logic             idle;
  logic             scrub_last_q;
  logic [WaitW-1:0] head_wait_q;
  logic             head_waiting_q;

  assign idle = (dut.seq_state_q.phase == PH_IDLE);

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scrub_last_q   <= 1'b0;
      head_wait_q    <= '0;
      head_waiting_q <= 1'b0;
    end else begin
      if (grant) begin
        scrub_last_q <= 1'b1;
      end else if (pop || idle) begin
        scrub_last_q <= 1'b0;
      end
      if (!mem_seq_head_valid_i || pop) begin
        head_wait_q <= '0;
      end else if (dut.decide && (head_wait_q != '1)) begin
        head_wait_q <= head_wait_q + WaitW'(1);
      end
      head_waiting_q <= mem_seq_head_valid_i && !pop;
    end
  end

  // Popped reads and read-modify-writes without a result, oldest first (a
  // posted write has none; the queue offers no request needing no pins).
  logic [   SlotW-1:0] pending_slot_q[PendingMax+1];
  logic [PendingW-1:0] pending_q;
  logic                pending_push;

  assign pending_push = pop && (mem_seq_head_kind_i != REQ_WRITE);

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      pending_q <= '0;
      for (int entry = 0; entry <= PendingMax; entry++) begin
        pending_slot_q[entry] <= '0;
      end
    end else begin
      if (pending_q != '1) begin
        pending_q <= pending_q + PendingW'(pending_push) - PendingW'(done && (pending_q != '0));
      end
      for (int entry = 0; entry <= PendingMax; entry++) begin
        if (done) begin
          if (entry < PendingMax) begin
            pending_slot_q[entry] <= pending_slot_q[entry+1];
          end
          if (pending_push && (PendingW'(entry + 1) == pending_q)) begin
            pending_slot_q[entry] <= mem_seq_head_slot_i;
          end
        end else if (pending_push && (PendingW'(entry) == pending_q)) begin
          pending_slot_q[entry] <= mem_seq_head_slot_i;
        end
      end
    end
  end

  // The proof starts in reset.
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  // Environment: the registers refuse SETUP = 0 and WRWIDTH = 0; the request
  // queue offers neither an unmapped word nor a request needing no pins, and
  // keeps its head until popped; the scrub range holds mapped words only
  // (sram_edac_mem_port, sram_edac_regs).
  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume ((regs_seq_timing_i.setup != '0) && (regs_seq_timing_i.wrwidth != '0));
    assume (!mem_seq_head_valid_i || (32'(mem_seq_head_addr_i[MemAddrW-1:ADDR_W]) < BANKS));
    assume (!mem_seq_head_valid_i || (mem_seq_head_kind_i != REQ_NULL));
    assume (32'(scrub_seq_addr_i[MemAddrW-1:ADDR_W]) < BANKS);
    if (rst_sync_n && !start_q) begin
      assume (!head_waiting_q || mem_seq_head_valid_i);
    end
  end

  always_comb begin
    if (rst_sync_n && !start_q) begin
      p_take_at_boundary : assert (!(pop || grant) || (dut.decide && !(pop && grant)));
      p_pop_only_valid_head : assert (!pop || mem_seq_head_valid_i);
      p_grant_only_requested : assert (!grant || scrub_seq_req_i);
      p_scrub_yields_to_head : assert (!(grant && scrub_last_q && mem_seq_head_valid_i && !idle));
      p_head_wait_bounded : assert (head_wait_q < WaitW'(WaitBound));
      p_result_in_pop_order :
      assert (!done || ((pending_q != '0) && (done_slot == pending_slot_q[0])));
      p_results_pending_bounded : assert (pending_q <= PendingW'(PendingMax));
    end
  end

endmodule
