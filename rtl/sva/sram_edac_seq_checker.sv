// Bound checker of sram_edac_seq, on the pins: oe_n and we_n never low
// together, at most one chip select low, address and chip select set up
// before a strobe and stable while it is low, drive enables never with oe_n
// low and only under a chip select, write data stable under we_n, every
// output known after reset; and the sequencer's own invariants.
module sram_edac_seq_checker
  import sram_edac_pkg::*;
#(
    parameter int unsigned ADDR_W = 19,
    parameter int unsigned BANKS  = 2
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic       [ADDR_W-1:0] sram_addr_o,
    input logic       [ BANKS-1:0] sram_ce_n_o,
    input logic                    sram_oe_n_o,
    input logic                    sram_we_n_o,
    input logic       [ DataW-1:0] sram_dq_o,
    input logic                    sram_dq_oe_o,
    input logic       [CheckW-1:0] sram_cb_o,
    input logic                    sram_cb_oe_o,
    input seq_phase_e              phase,
    input logic                    wb_mode,
    input logic                    parked,
    input logic                    seq_mem_pop_o,
    input logic                    seq_scrub_grant_o,
    input logic                    seq_mem_done_o,
    input logic                    decide
);

  logic armed_unused;
  logic checks_off;

  // Checks run once a clock edge has seen the reset.
  iv_sva_arm u_arm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .armed_o     (armed_unused),
      .checks_off_o(checks_off)
  );

  logic strobe;
  logic any_ce;

  assign strobe = !sram_oe_n_o || !sram_we_n_o;
  assign any_ce = !(&sram_ce_n_o);

  a_no_oe_we_overlap :
  assert property (@(posedge clk_i) disable iff (checks_off) sram_oe_n_o || sram_we_n_o);

  a_one_chip_select :
  assert property (@(posedge clk_i) disable iff (checks_off) $onehot0(~sram_ce_n_o));

  a_strobe_under_chip_select :
  assert property (@(posedge clk_i) disable iff (checks_off) strobe |-> any_ce);

  // A strobe's first cycle keeps the address and chip select of the cycle
  // before (setup of at least one cycle), and they hold while it is low.
  a_address_setup_and_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 strobe |-> ($stable(
      sram_addr_o
  ) && $stable(
      sram_ce_n_o
  )));

  // A write strobe rises before the address or chip select move (hold).
  a_address_held_after_strobe :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 $past(
      strobe
  ) |-> ($stable(
      sram_addr_o
  ) && $stable(
      sram_ce_n_o
  )) || !strobe);

  a_no_drive_with_oe :
  assert property (@(posedge clk_i) disable iff (checks_off)
      !((sram_dq_oe_o || sram_cb_oe_o) && !sram_oe_n_o));

  a_drive_enables_together :
  assert property (@(posedge clk_i) disable iff (checks_off) sram_dq_oe_o == sram_cb_oe_o);

  a_drive_under_chip_select :
  assert property (@(posedge clk_i) disable iff (checks_off) sram_dq_oe_o |-> any_ce);

  // Write data is driven from setup, so it is stable through the strobe and
  // while it rises.
  a_write_data_stable :
  assert property (@(posedge clk_i) disable iff (checks_off) !sram_we_n_o |-> sram_dq_oe_o && $past(
      sram_dq_oe_o
  ) && $stable(
      sram_dq_o
  ) && $stable(
      sram_cb_o
  ));

  a_write_data_held :
  assert property (@(posedge clk_i) disable iff (checks_off) ##1 $past(
      !sram_we_n_o
  ) |-> sram_dq_oe_o || sram_we_n_o);

  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (checks_off) !$isunknown(
      {
        sram_addr_o,
        sram_ce_n_o,
        sram_oe_n_o,
        sram_we_n_o,
        sram_dq_o,
        sram_dq_oe_o,
        sram_cb_o,
        sram_cb_oe_o
      }
  ));

  a_phase_legal :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (phase == PH_IDLE) || (phase == PH_GAP) || (phase == PH_SETUP) || (phase == PH_STROBE) ||
      (phase == PH_HOLD) || (phase == PH_MERGE));

  // Only a write-back parks an operation.
  a_parked_in_write_back :
  assert property (@(posedge clk_i) disable iff (checks_off) parked |-> wb_mode);

  // Queue pops and scrub grants happen only at an operation boundary, one
  // at a time.
  a_take_at_boundary :
  assert property (@(posedge clk_i) disable iff (checks_off)
      (seq_mem_pop_o || seq_scrub_grant_o) |-> decide && !(seq_mem_pop_o && seq_scrub_grant_o));

  c_write_back_parks :
  cover property (@(posedge clk_i) disable iff (checks_off) parked);

  c_read_result :
  cover property (@(posedge clk_i) disable iff (checks_off) seq_mem_done_o);

  c_merge :
  cover property (@(posedge clk_i) disable iff (checks_off) phase == PH_MERGE);

endmodule

bind sram_edac_seq sram_edac_seq_checker #(
    .ADDR_W(ADDR_W),
    .BANKS (BANKS)
) u_sram_edac_seq_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .sram_addr_o      (sram_addr_o),
    .sram_ce_n_o      (sram_ce_n_o),
    .sram_oe_n_o      (sram_oe_n_o),
    .sram_we_n_o      (sram_we_n_o),
    .sram_dq_o        (sram_dq_o),
    .sram_dq_oe_o     (sram_dq_oe_o),
    .sram_cb_o        (sram_cb_o),
    .sram_cb_oe_o     (sram_cb_oe_o),
    .phase            (seq_state_q.phase),
    .wb_mode          (seq_state_q.wb_mode),
    .parked           (seq_state_q.parked),
    .seq_mem_pop_o    (seq_mem_pop_o),
    .seq_scrub_grant_o(seq_scrub_grant_o),
    .seq_mem_done_o   (seq_mem_done_o),
    .decide           (decide)
);
