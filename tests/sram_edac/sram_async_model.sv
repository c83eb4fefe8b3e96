// Behavioural asynchronous SRAM for the sram_edac tests: BANKS chips of 39-bit
// words in one array indexed by bank, cycle-level protocol checks against the
// limits the bench drives, an event-driven check of the instant a strobe rises,
// and a backdoor array (mem_q, tag_q) for the tests. Banks wider than MODEL_W
// address bits fold onto 2**MODEL_W words, tagged per word against aliasing.
module sram_async_model #(
    parameter int unsigned ADDR_W  = 19,
    parameter int unsigned BANKS   = 2,
    parameter int unsigned MODEL_W = 12
) (
    input  logic              clk_i,
    // Clears the violation and pin-operation counters
    input  logic              clr_i,
    // Checks on; limits: the TIMING fields the controller is running with
    input  logic              chk_en_i,
    // Exact limits (no TIMING change in flight): the setup length is checked
    input  logic              chk_exact_i,
    input  logic [       2:0] chk_setup_i,
    input  logic [       3:0] chk_rdwait_i,
    input  logic [       3:0] chk_wrwidth_i,
    input  logic [       2:0] chk_hold_i,
    input  logic [       2:0] chk_ta_rw_i,
    input  logic [       2:0] chk_ta_bank_i,
    // Pins from the controller
    input  logic [ADDR_W-1:0] pin_addr_i,
    input  logic [ BANKS-1:0] pin_ce_n_i,
    input  logic              pin_oe_n_i,
    input  logic              pin_we_n_i,
    input  logic [      31:0] pin_dq_i,
    input  logic              pin_dq_oe_i,
    input  logic [       6:0] pin_cb_i,
    input  logic              pin_cb_oe_i,
    // Read data to the pads, and whether the SRAM drives it
    output logic [      31:0] sram_dq_o,
    output logic [       6:0] sram_cb_o,
    output logic              sram_drive_o,
    // Protocol violations: count and kinds seen (one bit per check)
    output logic [      31:0] violations_o,
    output logic [      15:0] violation_kinds_o,
    // Completed pin writes and read strobes
    output logic [      31:0] pin_writes_o,
    output logic [      31:0] pin_reads_o
);

  localparam int unsigned PhysW = (ADDR_W < MODEL_W) ? ADDR_W : MODEL_W;
  localparam int unsigned TagW = (ADDR_W > PhysW) ? ADDR_W - PhysW : 1;
  localparam int unsigned BankW = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned Words = BANKS << PhysW;
  localparam int unsigned IndexW = $clog2(Words);
  localparam bit Folded = ADDR_W > PhysW;

  // Violation kinds (bit numbers of violation_kinds_o)
  localparam int unsigned VOeWe = 0;
  localparam int unsigned VMultiCe = 1;
  localparam int unsigned VStrobeNoCe = 2;
  localparam int unsigned VAddrInStrobe = 3;
  localparam int unsigned VAddrSetup = 4;
  localparam int unsigned VAddrHold = 5;
  localparam int unsigned VDataSetup = 6;
  localparam int unsigned VDataHold = 7;
  localparam int unsigned VWeWidth = 8;
  localparam int unsigned VContention = 9;
  localparam int unsigned VTurnaround = 10;
  localparam int unsigned VTaBank = 11;
  localparam int unsigned VAlias = 12;
  localparam int unsigned VDriveNoCe = 13;
  localparam int unsigned VDriveWindow = 14;
  localparam int unsigned VStrobeRace = 15;

  // Backdoor: the tests read and write these arrays directly
  logic [      38:0] mem_q             [Words];
  logic [  TagW-1:0] tag_q             [Words];

  logic [ADDR_W-1:0] prev_addr_q;
  logic [ BANKS-1:0] prev_ce_n_q;
  logic              prev_oe_n_q;
  logic              prev_we_n_q;
  logic [      38:0] prev_wdata_q;
  logic              prev_strobe_q;
  logic [       4:0] setup_cnt_q;
  logic [       4:0] since_strobe_q;
  logic [       5:0] wdata_cnt_q;
  logic [       4:0] we_cnt_q;
  logic [       4:0] oe_run_q;
  logic [       5:0] since_oe_q;
  logic [       2:0] oe_hold_q;
  logic [      31:0] oe_falls_q;
  logic [       4:0] idle_cnt_q;
  logic [ BankW-1:0] last_bank_q;
  logic              last_bank_valid_q;
  logic [       2:0] hold_left_q;
  logic [      38:0] hold_data_q;
  logic [       4:0] unclaimed_q;
  logic [       2:0] claim_q;
  logic              prev_wdrive_q;
  logic [      31:0] violations_q;
  logic [      15:0] kinds_q;
  logic [      31:0] writes_q;
  logic [      31:0] reads_q;
  logic              chk_seen_q;

  function automatic logic [BankW-1:0] bank_of(input logic [BANKS-1:0] ce_n);
    logic [BankW-1:0] bank;
    bank = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      if (!ce_n[b]) bank = BankW'(b);
    end
    return bank;
  endfunction

  function automatic logic [IndexW-1:0] index_of(input logic [PhysW-1:0] addr_low,
                                                 input logic [BANKS-1:0] ce_n);
    return IndexW'((int'(bank_of(ce_n)) << PhysW) | int'(addr_low));
  endfunction

  function automatic logic [TagW-1:0] tag_of(input logic [ADDR_W-1:0] addr);
    if (Folded) return TagW'(addr >> PhysW);
    return '0;
  endfunction

  // Folded banks: the word must have been stored under this address.
  function automatic logic tag_ok(input logic [IndexW-1:0] index, input logic [ADDR_W-1:0] addr);
    return !Folded || tag_q[index] == tag_of(addr);
  endfunction

  // Read path: valid data once oe_n has been low for RDWAIT cycles (the
  // capture point), a floating-bus pattern otherwise.
  logic [IndexW-1:0] rd_index;
  logic              rd_ce_any;
  logic              rd_valid;
  assign rd_index = index_of(pin_addr_i[PhysW-1:0], pin_ce_n_i);
  assign rd_ce_any = ~&pin_ce_n_i;
  assign rd_valid = rd_ce_any && !pin_oe_n_i && (oe_run_q >= 5'(chk_rdwait_i)) && tag_ok(
      rd_index, pin_addr_i
  );
  assign sram_drive_o = rd_ce_any && !pin_oe_n_i;
  assign sram_dq_o = rd_valid ? mem_q[rd_index][31:0] : 32'hDEAD_BEEF ^ 32'(pin_addr_i);
  assign sram_cb_o = rd_valid ? mem_q[rd_index][38:32] : 7'h2A;
  assign pin_writes_o = writes_q;
  assign pin_reads_o = reads_q;

  // The instant a strobe rises: the SRAM ends the access (and latches a write)
  // at that edge, so the address, the chip selects and the data and check bits
  // (while driven) must not change in the same instant, at a clock edge or at an
  // asynchronous reset between edges. Event-driven: each instant is judged when
  // the next begins, on the pins before it and after it, so glitches inside it
  // do not count. At HOLD = 0 the address, chip select and data change at the
  // clock edge at which the strobe rises; a rise between edges is a reset, and
  // never excused. Armed once the checks have been enabled (after power-up).
  typedef struct packed {
    logic              clk;
    logic              oe_n;
    logic              we_n;
    logic              dq_oe;
    logic              cb_oe;
    logic [ADDR_W-1:0] addr;
    logic [BANKS-1:0]  ce_n;
    logic [31:0]       dq;
    logic [6:0]        cb;
  } pin_snap_t;

  function automatic logic strobe_race(input pin_snap_t prior, input pin_snap_t later,
                                       input logic [2:0] hold);
    logic rise;
    logic moved;
    logic clock_edge;
    rise = (!prior.we_n && later.we_n) || (!prior.oe_n && later.oe_n);
    moved = (prior.addr != later.addr) || (prior.ce_n != later.ce_n) ||
        ((prior.dq_oe || later.dq_oe) && prior.dq != later.dq) ||
        ((prior.cb_oe || later.cb_oe) && prior.cb != later.cb);
    clock_edge = !prior.clk && later.clk;
    return rise && moved && !(clock_edge && hold == 0);
  endfunction

  pin_snap_t         snap_now;
  pin_snap_t         snap_before;  // the pins before the instant being watched
  pin_snap_t         snap_last;  // the pins as last seen in it
  logic        [2:0] snap_hold;
  realtime           snap_time;
  logic              race_armed;
  int unsigned       races;
  int unsigned       races_base_q;

  assign snap_now = {
    clk_i,
    pin_oe_n_i,
    pin_we_n_i,
    pin_dq_oe_i,
    pin_cb_oe_i,
    pin_addr_i,
    pin_ce_n_i,
    pin_dq_i,
    pin_cb_i
  };

  initial begin
    race_armed = 1'b0;
    races = 0;
    snap_time = 0.0;
  end

  always @(snap_now) begin
    if ($realtime != snap_time) begin
      if (race_armed && strobe_race(snap_before, snap_last, snap_hold)) begin
        races = races + 1;
        if (races <= 20) begin
          $display("sram_async_model: address, chip select or data changed as a strobe rose at %0t",
                   snap_time);
        end
      end
      snap_time   = $realtime;
      snap_before = snap_last;
    end
    snap_last = snap_now;
    snap_hold = chk_hold_i;
    if (chk_en_i) race_armed = 1'b1;
  end

  assign violations_o = violations_q + (races - races_base_q);
  assign violation_kinds_o = kinds_q | (16'(races != races_base_q) << VStrobeRace);

  // The checks have been on since power-up: from then on the turnaround and
  // bank trackers are never re-initialised.
  initial chk_seen_q = 1'b0;
  always @(posedge clk_i) begin
    if (chk_en_i) chk_seen_q <= 1'b1;
  end

  // Falls of oe_n as they happen: a read strobe cut by reset in its first
  // cycle rises again before the next clock edge samples it.
  int unsigned oe_falls;
  initial oe_falls = 0;
  always @(negedge pin_oe_n_i) oe_falls <= oe_falls + 1;

  logic [15:0] found;
  logic        ce_any;
  logic        strobe;
  logic        same_sel;
  logic [38:0] wdata;
  logic        wdrive;
  logic        claim_now;
  logic [ 4:0] unclaimed_next;
  logic        oe_dip;
  always_comb begin
    ce_any = ~&pin_ce_n_i;
    strobe = !pin_oe_n_i || !pin_we_n_i;
    same_sel = (pin_addr_i == prev_addr_q) && (pin_ce_n_i == prev_ce_n_q);
    wdata = {pin_cb_i, pin_dq_i};
    wdrive = pin_dq_oe_i && pin_cb_oe_i;
    // oe_n fell in the cycle now ending (at its opening edge) and is high
    // again at its closing edge: a strobe cut between the edges.
    oe_dip = (oe_falls != oe_falls_q) && pin_oe_n_i;
    // Cycles of a write's hold: from the rise of we_n, HOLD of them
    claim_now = (pin_we_n_i && !prev_we_n_q) ? (chk_hold_i != 0) : (claim_q != 0);
    if (!same_sel || wdata != prev_wdata_q || !prev_wdrive_q) unclaimed_next = 5'd1;
    else unclaimed_next = (unclaimed_q == 5'h1F) ? unclaimed_q : unclaimed_q + 1;
    found = '0;
    if (!pin_oe_n_i && !pin_we_n_i) found[VOeWe] = 1'b1;
    if ($countones(~pin_ce_n_i) > 1) found[VMultiCe] = 1'b1;
    if (strobe && !ce_any) found[VStrobeNoCe] = 1'b1;
    // The address and chip select change only while both strobes are high.
    if (strobe && !same_sel) found[VAddrInStrobe] = 1'b1;
    if (strobe && !prev_strobe_q && setup_cnt_q < 5'(chk_setup_i)) found[VAddrSetup] = 1'b1;
    if (!strobe && !same_sel && since_strobe_q < 5'(chk_hold_i)) found[VAddrHold] = 1'b1;
    // Write data: stable SETUP + WRWIDTH cycles before we_n rises, HOLD after.
    if (pin_we_n_i && !prev_we_n_q) begin
      if (wdata_cnt_q < 6'(chk_setup_i) + 6'(chk_wrwidth_i)) found[VDataSetup] = 1'b1;
      if (we_cnt_q < 5'(chk_wrwidth_i)) found[VWeWidth] = 1'b1;
    end
    if (hold_left_q != 0 && (!wdrive || wdata != hold_data_q)) found[VDataHold] = 1'b1;
    if (pin_we_n_i && !prev_we_n_q && chk_hold_i != 0 && (!wdrive || wdata != prev_wdata_q)) begin
      found[VDataHold] = 1'b1;
    end
    // The controller never drives while the SRAM may: oe_n low, or within
    // the read's HOLD (as it ended) + TA_RW cycles after it rises.
    if ((pin_dq_oe_i || pin_cb_oe_i) && !pin_oe_n_i) found[VContention] = 1'b1;
    if ((pin_dq_oe_i || pin_cb_oe_i) && pin_oe_n_i
        && since_oe_q <= 6'(oe_hold_q) + 6'(chk_ta_rw_i)) begin
      found[VTurnaround] = 1'b1;
    end
    if (ce_any && last_bank_valid_q && bank_of(
            pin_ce_n_i
        ) != last_bank_q && idle_cnt_q < 5'(chk_ta_bank_i)) begin
      found[VTaBank] = 1'b1;
    end
    if (!pin_oe_n_i && ce_any && !tag_ok(rd_index, pin_addr_i)) found[VAlias] = 1'b1;
    if ((pin_dq_oe_i || pin_cb_oe_i) && (!ce_any || pin_dq_oe_i != pin_cb_oe_i)) begin
      found[VDriveNoCe] = 1'b1;
    end
    // Data is driven only from a write's setup to the end of its hold. Drive
    // cycles outside a strobe and its hold are a setup: exactly SETUP of them
    // (counted from the last change of address or data, since a started
    // setup may be abandoned for a write-back) before each we_n pulse, and
    // none left when the drive ends.
    if (!pin_we_n_i && prev_we_n_q && chk_exact_i && unclaimed_q != 5'(chk_setup_i)) begin
      found[VDriveWindow] = 1'b1;
    end
    if (chk_exact_i && wdrive && pin_we_n_i && !claim_now && unclaimed_next > 5'(chk_setup_i)) begin
      found[VDriveWindow] = 1'b1;
    end
    if (chk_exact_i && !wdrive && prev_wdrive_q && unclaimed_q != 0) found[VDriveWindow] = 1'b1;
  end

  always_ff @(posedge clk_i) begin
    // A write completes at the rising edge of we_n (or of the chip select).
    if (!prev_we_n_q && (pin_we_n_i || pin_ce_n_i != prev_ce_n_q) && ~&prev_ce_n_q) begin
      mem_q[index_of(prev_addr_q[PhysW-1:0], prev_ce_n_q)] <= prev_wdata_q;
      tag_q[index_of(prev_addr_q[PhysW-1:0], prev_ce_n_q)] <= tag_of(prev_addr_q);
      writes_q <= writes_q + 1;
    end
    if (!pin_oe_n_i && prev_oe_n_q) reads_q <= reads_q + 1;
    prev_addr_q   <= pin_addr_i;
    prev_ce_n_q   <= pin_ce_n_i;
    prev_oe_n_q   <= pin_oe_n_i;
    prev_we_n_q   <= pin_we_n_i;
    prev_wdata_q  <= wdata;
    prev_strobe_q <= strobe;
    prev_wdrive_q <= wdrive;
    unclaimed_q   <= (wdrive && pin_we_n_i && !claim_now) ? unclaimed_next : '0;
    if (pin_we_n_i && !prev_we_n_q) claim_q <= (chk_hold_i != 0) ? chk_hold_i - 1 : '0;
    else if (claim_q != 0) claim_q <= claim_q - 1;
    if (strobe || !ce_any) setup_cnt_q <= '0;
    else if (same_sel) setup_cnt_q <= (setup_cnt_q == 5'h1F) ? setup_cnt_q : setup_cnt_q + 1;
    else setup_cnt_q <= 5'd1;
    if (strobe) since_strobe_q <= '0;
    else if (since_strobe_q != 5'h1F) since_strobe_q <= since_strobe_q + 1;
    if (!wdrive) wdata_cnt_q <= '0;
    else if (wdata == prev_wdata_q && wdata_cnt_q != 0)
      wdata_cnt_q <= (wdata_cnt_q == 6'h3F) ? wdata_cnt_q : wdata_cnt_q + 1;
    else wdata_cnt_q <= 6'd1;
    if (pin_we_n_i) we_cnt_q <= '0;
    else if (we_cnt_q != 5'h1F) we_cnt_q <= we_cnt_q + 1;
    if (pin_oe_n_i) oe_run_q <= '0;
    else if (oe_run_q != 5'h1F) oe_run_q <= oe_run_q + 1;
    // A read strobe owes the HOLD in force in its last cycle. One that ends
    // while the checks are off, or within the cycle it began in, was cut by
    // reset between two edges: the cycle it was cut in was a strobe cycle,
    // and it owes no HOLD.
    oe_falls_q <= oe_falls;
    if (!pin_oe_n_i) begin
      since_oe_q <= 6'd1;
      oe_hold_q  <= chk_hold_i;
    end else if (!prev_oe_n_q || oe_dip) begin
      since_oe_q <= (chk_en_i && !oe_dip) ? 6'd2 : 6'd1;
      if (!chk_en_i || oe_dip) oe_hold_q <= '0;
    end else if (since_oe_q != 6'h3F) begin
      since_oe_q <= since_oe_q + 1;
    end
    if (ce_any) begin
      idle_cnt_q <= '0;
      last_bank_q <= bank_of(pin_ce_n_i);
      last_bank_valid_q <= 1'b1;
    end else if (idle_cnt_q != 5'h1F) begin
      idle_cnt_q <= idle_cnt_q + 1;
    end
    // Hold window after the rising edge of we_n: the cycle of the rise is
    // checked above against the last strobe cycle, the rest here.
    if (pin_we_n_i && !prev_we_n_q && chk_hold_i > 1) begin
      hold_left_q <= chk_hold_i - 1;
      hold_data_q <= prev_wdata_q;
    end else if (hold_left_q != 0) begin
      hold_left_q <= hold_left_q - 1;
    end
    // The turnaround and bank trackers run through the checks-off window of
    // a reset, so the first operations after it are checked against the
    // strobes before it; they start from idle until the checks are first on.
    if (!chk_en_i && !chk_seen_q) begin
      since_oe_q <= 6'h3F;
      oe_hold_q <= '0;
      idle_cnt_q <= 5'h1F;
      last_bank_valid_q <= 1'b0;
    end
    if (!chk_en_i) begin
      hold_left_q <= '0;
      setup_cnt_q <= 5'h1F;
      since_strobe_q <= 5'h1F;
      wdata_cnt_q <= 6'h3F;
      we_cnt_q <= 5'h1F;
      prev_wdrive_q <= 1'b0;
      unclaimed_q <= '0;
      claim_q <= '0;
    end else if (found != 0 && !clr_i) begin
      violations_q <= violations_q + 1;
      kinds_q <= kinds_q | found;
      if (violations_q < 20) begin
        $display("sram_async_model: protocol violation kinds 0x%04h at %0t", found, $time);
      end
    end
    if (clr_i) begin
      races_base_q <= races;
      violations_q <= '0;
      kinds_q <= '0;
      writes_q <= '0;
      reads_q <= '0;
    end
  end

endmodule
