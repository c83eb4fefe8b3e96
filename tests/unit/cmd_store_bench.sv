// Command FIFO bench: CHANNELS command FIFOs and the shared command store
// wired as in the top level, with the per-channel ports flattened into
// vectors for the testbench.
module cmd_store_bench
  import iv_pkg::*;
#(
    parameter  int unsigned CHANNELS   = 8,
    parameter  int unsigned FIFO_DEPTH = 4,
    localparam int unsigned SlotW      = $clog2(FIFO_DEPTH)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [    CHANNELS-1:0] fe_fifo_push_i,
    input  cmd_t                    fe_fifo_cmd_i,
    input  logic [    CHANNELS-1:0] sched_fifo_pop_i,
    input  logic [    CHANNELS-1:0] sched_fifo_flush_i,
    output logic [    CHANNELS-1:0] fifo_fe_full_o,
    output logic [  4*CHANNELS-1:0] fifo_fe_level_o,
    output logic [    CHANNELS-1:0] fifo_fe_corrected_o,
    output logic [    CHANNELS-1:0] fifo_sched_head_valid_o,
    output logic [128*CHANNELS-1:0] fifo_sched_head_o,
    output logic [    CHANNELS-1:0] fifo_sched_head_dirty_o,
    output logic [    CHANNELS-1:0] fifo_sched_head_ecc_err_o,
    output logic [128*CHANNELS-1:0] fifo_sched_head_fixed_o,
    output logic                    store_fe_busy_o,
    output logic                    tmr_mismatch_o
);

  logic [   CodeW-1:0] store_fifo_push_lo;
  logic [   CodeW-1:0] store_fifo_push_hi;
  logic                store_fe_busy;
  logic [CHANNELS-1:0] fifo_store_push;
  logic [   SlotW-1:0] fifo_store_wr_slot           [CHANNELS];
  logic [CHANNELS-1:0] fifo_store_rd_req;
  logic [CHANNELS-1:0] fifo_store_rd_hi;
  logic [   SlotW-1:0] fifo_store_rd_slot           [CHANNELS];
  logic [CHANNELS-1:0] store_fifo_rd_grant;
  logic [CHANNELS-1:0] store_fifo_rsp_valid;
  logic                store_fifo_rsp_hi;
  logic [   CodeW-1:0] store_fifo_rsp_codeword;
  logic                store_fifo_rsp_corrected;
  logic                store_fifo_rsp_uncorrectable;
  logic                store_tmr_mismatch;
  logic [CHANNELS-1:0] fifo_tmr_mismatch;

  iv_cmd_store #(
      .CHANNELS  (CHANNELS),
      .FIFO_DEPTH(FIFO_DEPTH)
  ) u_store (
      .clk_i                         (clk_i),
      .rst_ni                        (rst_ni),
      .fe_fifo_push_i                (fe_fifo_push_i),
      .fe_fifo_cmd_i                 (fe_fifo_cmd_i),
      .store_fifo_push_lo_o          (store_fifo_push_lo),
      .store_fifo_push_hi_o          (store_fifo_push_hi),
      .store_fe_busy_o               (store_fe_busy),
      .fifo_store_push_i             (fifo_store_push),
      .fifo_store_wr_slot_i          (fifo_store_wr_slot),
      .fifo_store_rd_req_i           (fifo_store_rd_req),
      .fifo_store_rd_hi_i            (fifo_store_rd_hi),
      .fifo_store_rd_slot_i          (fifo_store_rd_slot),
      .store_fifo_rd_grant_o         (store_fifo_rd_grant),
      .store_fifo_rsp_valid_o        (store_fifo_rsp_valid),
      .store_fifo_rsp_hi_o           (store_fifo_rsp_hi),
      .store_fifo_rsp_codeword_o     (store_fifo_rsp_codeword),
      .store_fifo_rsp_corrected_o    (store_fifo_rsp_corrected),
      .store_fifo_rsp_uncorrectable_o(store_fifo_rsp_uncorrectable),
      .tmr_mismatch_o                (store_tmr_mismatch)
  );

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_chan
    logic [3:0] level;
    cmd_t       head;
    cmd_t       head_fixed;

    iv_cmd_fifo #(
        .FIFO_DEPTH(FIFO_DEPTH)
    ) u_fifo (
        .clk_i                         (clk_i),
        .rst_ni                        (rst_ni),
        .fe_fifo_push_i                (fe_fifo_push_i[chan]),
        .fifo_fe_full_o                (fifo_fe_full_o[chan]),
        .fifo_fe_level_o               (level),
        .fifo_fe_corrected_o           (fifo_fe_corrected_o[chan]),
        .fifo_sched_head_valid_o       (fifo_sched_head_valid_o[chan]),
        .fifo_sched_head_o             (head),
        .fifo_sched_head_dirty_o       (fifo_sched_head_dirty_o[chan]),
        .fifo_sched_head_ecc_err_o     (fifo_sched_head_ecc_err_o[chan]),
        .fifo_sched_head_fixed_o       (head_fixed),
        .sched_fifo_pop_i              (sched_fifo_pop_i[chan]),
        .sched_fifo_flush_i            (sched_fifo_flush_i[chan]),
        .store_fifo_push_lo_i          (store_fifo_push_lo),
        .store_fifo_push_hi_i          (store_fifo_push_hi),
        .store_fe_busy_i               (store_fe_busy),
        .fifo_store_push_o             (fifo_store_push[chan]),
        .fifo_store_wr_slot_o          (fifo_store_wr_slot[chan]),
        .fifo_store_rd_req_o           (fifo_store_rd_req[chan]),
        .fifo_store_rd_hi_o            (fifo_store_rd_hi[chan]),
        .fifo_store_rd_slot_o          (fifo_store_rd_slot[chan]),
        .store_fifo_rd_grant_i         (store_fifo_rd_grant[chan]),
        .store_fifo_rsp_valid_i        (store_fifo_rsp_valid[chan]),
        .store_fifo_rsp_hi_i           (store_fifo_rsp_hi),
        .store_fifo_rsp_codeword_i     (store_fifo_rsp_codeword),
        .store_fifo_rsp_corrected_i    (store_fifo_rsp_corrected),
        .store_fifo_rsp_uncorrectable_i(store_fifo_rsp_uncorrectable),
        .tmr_mismatch_o                (fifo_tmr_mismatch[chan])
    );

    assign fifo_fe_level_o[4*chan+:4] = level;
    assign fifo_sched_head_o[128*chan+:128] = head;
    assign fifo_sched_head_fixed_o[128*chan+:128] = head_fixed;
  end

  assign store_fe_busy_o = store_fe_busy;
  assign tmr_mismatch_o  = store_tmr_mismatch || (|fifo_tmr_mismatch);

endmodule
