// Shared definitions of sram_edac: the (39,32) Hsiao code, the register
// offsets, the configuration and event structs, and the named states of the
// pin sequencer.
package sram_edac_pkg;

  // ---------------------------------------------------------------------------
  // Code: 32 data bits, 7 check bits
  // ---------------------------------------------------------------------------
  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;
  localparam int unsigned CodeW = DataW + CheckW;

  typedef logic [DataW-1:0][CheckW-1:0] se_hsiao_table_t;

  // Data bit i has the i-th weight-3 value of seven bits in ascending order
  // (7, 11, 13, 14, 19, ...); the check bits have the weight-1 columns. Odd
  // weights everywhere make every double error an even, non-zero syndrome.
  function automatic se_hsiao_table_t se_hsiao_columns();
    se_hsiao_table_t table_value;
    int unsigned     seen;
    table_value = '0;
    seen = 0;
    for (int value = 0; value < 128; value++) begin
      if ($countones(value[6:0]) == 3 && seen < DataW) begin
        table_value[seen] = value[6:0];
        seen++;
      end
    end
    return table_value;
  endfunction

  localparam se_hsiao_table_t SeHsiaoColumns = se_hsiao_columns();

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------
  // Slot index of the request queue (WBUF_DEPTH up to 4).
  localparam int unsigned SlotW = 2;
  // Occupancy counters of the request queue (0 to WBUF_DEPTH).
  localparam int unsigned LevelW = 3;

  typedef enum logic [1:0] {
    REQ_READ  = 2'd0,
    REQ_WRITE = 2'd1,  // posted full-word write
    REQ_RMW   = 2'd2,  // partial write: read-modify-write
    REQ_NULL  = 2'd3   // answered without a pin operation
  } req_kind_e;

  // ---------------------------------------------------------------------------
  // Pin sequencer
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    OP_READ  = 2'd0,
    OP_WRITE = 2'd1,
    OP_RMW   = 2'd2,
    OP_SCRUB = 2'd3
  } op_kind_e;

  typedef enum logic [2:0] {
    PH_IDLE   = 3'd0,
    PH_GAP    = 3'd1,  // turnaround: nothing driven, every chip select high
    PH_SETUP  = 3'd2,
    PH_STROBE = 3'd3,
    PH_HOLD   = 3'd4,
    PH_MERGE  = 3'd5   // decode (and merge) cycle of a read-modify-write or scrub
  } seq_phase_e;

  // Error sources as FIRST_ERR_INFO and LAST_ERR_INFO report them.
  typedef enum logic [1:0] {
    SRC_BUS_READ = 2'd0,
    SRC_RMW      = 2'd1,
    SRC_SCRUB    = 2'd2
  } err_src_e;

  typedef struct packed {
    logic              uncorr;
    err_src_e          src;
    logic [CheckW-1:0] syndrome;
  } err_info_t;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0] ta_bank;
    logic [2:0] ta_rw;
    logic [2:0] hold;
    logic [3:0] wrwidth;
    logic [3:0] rdwait;
    logic [2:0] setup;
  } timing_t;

  // The slowest supported values.
  localparam timing_t TimingReset = '{
      ta_bank: 3'd7,
      ta_rw: 3'd7,
      hold: 3'd7,
      wrwidth: 4'd15,
      rdwait: 4'd15,
      setup: 3'd7
  };

  typedef struct packed {
    logic scrub_en;
    logic uncorr_err;
    logic wb_en;
  } ctrl_t;

  localparam ctrl_t CtrlReset = '{scrub_en: 1'b0, uncorr_err: 1'b1, wb_en: 1'b1};

  typedef struct packed {
    logic              xor_arm;
    logic              ovr_arm;
    logic [DataW-1:0]  xor_data;
    logic [CheckW-1:0] xor_cb;
    logic [CheckW-1:0] ovr_cb;
  } diag_cfg_t;

  localparam logic [15:0] ScrubIntervalReset = 16'd4096;
  localparam logic [15:0] ScrubIntervalMin = 16'd16;

  // ---------------------------------------------------------------------------
  // Register map (byte offsets)
  // ---------------------------------------------------------------------------
  localparam logic [7:0] RegId = 8'h00;
  localparam logic [7:0] RegParams = 8'h04;
  localparam logic [7:0] RegCtrl = 8'h08;
  localparam logic [7:0] RegTiming = 8'h0C;
  localparam logic [7:0] RegScrubInterval = 8'h10;
  localparam logic [7:0] RegScrubStart = 8'h14;
  localparam logic [7:0] RegScrubEnd = 8'h18;
  localparam logic [7:0] RegScrubStatus = 8'h1C;
  localparam logic [7:0] RegScrubPasses = 8'h20;
  localparam logic [7:0] RegErrCount = 8'h24;
  localparam logic [7:0] RegFirstErrAddr = 8'h28;
  localparam logic [7:0] RegFirstErrInfo = 8'h2C;
  localparam logic [7:0] RegLastErrAddr = 8'h30;
  localparam logic [7:0] RegLastErrInfo = 8'h34;
  localparam logic [7:0] RegLogStatus = 8'h38;
  localparam logic [7:0] RegLogClear = 8'h3C;
  localparam logic [7:0] RegIrqStatus = 8'h40;
  localparam logic [7:0] RegIrqEnable = 8'h44;
  localparam logic [7:0] RegDiagCtrl = 8'h48;
  localparam logic [7:0] RegDiagXorData = 8'h4C;
  localparam logic [7:0] RegDiagXorCb = 8'h50;
  localparam logic [7:0] RegDiagCbOvr = 8'h54;
  localparam logic [7:0] RegDiagLastCb = 8'h58;
  localparam logic [7:0] RegWpCtrl = 8'h5C;
  localparam logic [7:0] RegWp0Start = 8'h60;
  localparam logic [7:0] RegWp0End = 8'h64;
  localparam logic [7:0] RegWp1Start = 8'h68;
  localparam logic [7:0] RegWp1End = 8'h6C;
  localparam logic [7:0] RegWpLog = 8'h70;
  localparam logic [7:0] RegWpLast = 8'h74;
  localparam logic [7:0] RegTmrMismatch = 8'h78;

  localparam logic [31:0] IdValue = 32'h5345_4443;  // "SEDC"
  localparam logic [15:0] VersionValue = 16'h0100;

  // IRQ_STATUS and IRQ_ENABLE bits.
  localparam int unsigned IrqCorr = 0;
  localparam int unsigned IrqUncorr = 1;
  localparam int unsigned IrqWprot = 2;
  localparam logic [2:0] IrqEnableReset = 3'b110;

endpackage
