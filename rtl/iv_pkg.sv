// iron-vector shared definitions: field widths, opcodes, error codes and the
// packed structs that pass between units. Parameter-independent: every width
// here is sized for the largest supported configuration.
package iv_pkg;

  // ---------------------------------------------------------------------------
  // Fixed widths
  // ---------------------------------------------------------------------------
  localparam int unsigned RegAddrW = 13;  // register index field of a command
  localparam int unsigned StepW = 13;  // register step counter (up to 1024 steps)
  localparam int unsigned ChanW = 3;  // up to eight channels
  localparam int unsigned MaxChannels = 8;
  localparam int unsigned DataW = 64;  // VLEN: one pool word
  localparam int unsigned CheckW = 8;  // Hsiao (72,64) check bits
  localparam int unsigned CodeW = DataW + CheckW;
  localparam int unsigned AccW = 48;  // dot-product accumulator
  localparam int unsigned CountW = 24;  // element count field
  localparam int unsigned ScalarW = 32;  // scalar operand field
  localparam int unsigned TagW = 8;  // software tag echoed in status
  localparam int unsigned LaneCntW = 4;  // 1..8 valid lanes in a register
  localparam int unsigned WbAdrW = 16;  // Wishbone byte address
  localparam int unsigned WbDataW = 64;
  localparam int unsigned WbSelW = 8;
  localparam int unsigned WqDepth = 8;  // write queue entries (sequencer credits)
  localparam int unsigned FixDepth = 4;  // correction write-back queue entries

  // Gather/scatter slices: a slice is a budget of port slots, at least
  // GsSliceFactor x SLICE, and at least the worst case of one register.
  localparam int unsigned GsSliceFactor = 3;
  localparam int unsigned GsWorstGather16 = 7;  // 1 index, 4 source, 1 tail, 1 write
  localparam int unsigned GsWorstGather8 = 12;  // 2 index, 8 source, 1 tail, 1 write
  localparam int unsigned GsWorstScatter16 = 10;  // 1 source, 1 index, 4 x (merge read, write)
  localparam int unsigned GsWorstScatter8 = 19;  // 1 source, 2 index, 8 x (merge read, write)
  // A scatter merge read is forwarded from the unit's own last GsFwdRuns
  // write units when one of them wrote the same word.
  localparam int unsigned GsFwdRuns = WqDepth - 1;

  // Identification returned by the global page.
  localparam logic [31:0] IdValue = 32'h4956_4543;  // "IVEC"
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // ---------------------------------------------------------------------------
  // Command format (128 bits, see the specification's command format section)
  // ---------------------------------------------------------------------------
  typedef enum logic [5:0] {
    OP_NONE    = 6'd0,  // an all-zero command is illegal on purpose
    OP_ADD     = 6'd1,
    OP_SUB     = 6'd2,
    OP_MUL     = 6'd3,
    OP_AXPY    = 6'd4,
    OP_DOT     = 6'd5,
    OP_GATHER  = 6'd6,
    OP_SCATTER = 6'd7
  } opcode_e;

  typedef struct packed {
    logic [ScalarW-1:0]  scalar;       // 127:96
    logic [7:0]          rsvd_hi;      // 95:88, must be zero
    logic [CountW-1:0]   count;        // 87:64
    logic [TagW-1:0]     tag;          // 63:56
    logic [8:0]          rsvd_lo;      // 55:47, must be zero
    logic [RegAddrW-1:0] vs2_head;     // 46:34
    logic [RegAddrW-1:0] vs1_head;     // 33:21
    logic [RegAddrW-1:0] vd_head;      // 20:8
    logic                scalar_form;  // 7: vs2 replaced by the scalar
    logic                ew16;         // 6: 0 int8, 1 int16
    logic [5:0]          opcode;       // 5:0
  } cmd_t;

  // Execution class of a decoded command.
  typedef enum logic [2:0] {
    EXE_ADD     = 3'd0,
    EXE_SUB     = 3'd1,
    EXE_MUL     = 3'd2,
    EXE_AXPY    = 3'd3,
    EXE_DOT     = 3'd4,
    EXE_GATHER  = 3'd5,
    EXE_SCATTER = 3'd6
  } exe_e;

  // Inclusive register range of one operand; valid clear when the operand is
  // not used by the command (vs2 of a scalar form, for example).
  typedef struct packed {
    logic                valid;
    logic [RegAddrW-1:0] head;
    logic [RegAddrW-1:0] tail;
  } range_t;

  typedef struct packed {
    range_t vd;
    range_t vs1;
    range_t vs2;
  } cmd_ranges_t;

  // Decoded command as the execution units need it. A step is one
  // destination register (element-wise) or one source register pair (dot).
  typedef struct packed {
    exe_e                exe;
    logic                ew16;
    logic                scalar_form;
    logic [TagW-1:0]     tag;
    logic [ScalarW-1:0]  scalar;
    logic [RegAddrW-1:0] vd_head;
    logic [RegAddrW-1:0] vs1_head;
    logic [RegAddrW-1:0] vs2_head;
    logic [StepW-1:0]    nsteps;       // number of steps, zero for a zero count
    logic [LaneCntW-1:0] last_lanes;   // valid lanes in the last step, 1..8
  } cmd_info_t;

  // ---------------------------------------------------------------------------
  // Error codes, channel states, sticky flags
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ERR_NONE          = 4'd0,
    ERR_ILLEGAL       = 4'd1,
    ERR_RANGE         = 4'd2,
    ERR_WINDOW        = 4'd3,
    ERR_OVERLAP       = 4'd4,
    ERR_UNCORRECTABLE = 4'd5,
    ERR_CMD_ECC       = 4'd6,
    ERR_GS_PARITY     = 4'd7,  // parity error in a gather/scatter queue entry
    ERR_ACC_ECC       = 4'd8   // uncorrectable partial dot-product accumulator
  } err_e;

  typedef enum logic [2:0] {
    CH_IDLE     = 3'd0,  // FIFO empty
    CH_WAITING  = 3'd1,  // head command not started (start check or hazard)
    CH_ACTIVE   = 3'd2,  // head command started, not retired
    CH_ABORTING = 3'd3,  // uncorrectable operand seen, draining
    CH_HALTED   = 3'd4   // rejected or aborted; waits for RESUME or FLUSH
  } chan_state_e;

  localparam int unsigned FlagW = 2;
  localparam int unsigned FlagGatherOor = 0;
  localparam int unsigned FlagScatterOor = 1;

  // Group checker verdict for the start candidate.
  typedef enum logic [1:0] {
    CHK_WAIT   = 2'd0,  // hazard against another channel's active command
    CHK_START  = 2'd1,
    CHK_REJECT = 2'd2
  } chk_verdict_e;

  // ---------------------------------------------------------------------------
  // Pool port: requesters, access tags, responses
  // ---------------------------------------------------------------------------
  // Requesters in fixed priority order, highest first.
  typedef enum logic [2:0] {
    SRC_INIT  = 3'd0,
    SRC_FIX   = 3'd1,
    SRC_SCRUB = 3'd2,
    SRC_WQ    = 3'd3,
    SRC_BUS   = 3'd4,
    SRC_CMD   = 3'd5,  // access sequencer: element-wise and dot reads
    SRC_GS    = 3'd6   // gather/scatter unit: index, source and merge reads
  } src_e;
  localparam int unsigned NumSrc = 7;

  // Gather/scatter reads use the same codes: VS1 a source (data) word, VS2 an
  // index word, VD an old destination word read for a merge.
  typedef enum logic [1:0] {
    OPND_VS1 = 2'd0,
    OPND_VS2 = 2'd1,
    OPND_VD  = 2'd2   // old destination word, for the partial last register
  } opnd_e;

  // Travels with a command read from the sequencer to the lane datapath.
  typedef struct packed {
    logic [ChanW-1:0]    chan;
    opnd_e               opnd;
    logic [RegAddrW-1:0] dest;      // destination register of this step
    logic                first;     // first step of the command
    logic                last;      // last step of the command
    logic                step_end;  // last read of this step
  } cmd_tag_t;

  // One request at the port. Write data is a finished codeword held in the
  // requester's flops; the tag is meaningful for SRC_CMD reads only.
  typedef struct packed {
    logic                we;
    logic [RegAddrW-1:0] addr;
    logic [CodeW-1:0]    wdata;
    cmd_tag_t            tag;
  } pool_req_t;

  // The access the arbiter granted this cycle (drives the macro).
  typedef struct packed {
    logic                valid;
    src_e                src;
    logic                we;
    logic [RegAddrW-1:0] addr;
    logic [CodeW-1:0]    wdata;
    cmd_tag_t            tag;
  } pool_grant_t;

  // A completed read, registered after the decode stage.
  typedef struct packed {
    logic                valid;
    src_e                src;
    logic [RegAddrW-1:0] addr;
    cmd_tag_t            tag;
    logic [DataW-1:0]    data;           // corrected data
    logic [CodeW-1:0]    codeword;       // corrected codeword, for write-back
    logic                corrected;      // single error corrected
    logic                uncorrectable;  // double (or worse) error detected
    logic [CheckW-1:0]   syndrome;
    logic                stale;          // a write to addr was granted after this read
  } pool_rsp_t;

  // ---------------------------------------------------------------------------
  // Scheduler, sequencer, datapath, write queue
  // ---------------------------------------------------------------------------
  // Slice context handed from the scheduler to the access sequencer.
  typedef struct packed {
    logic [ChanW-1:0] chan;
    cmd_info_t        info;
    logic [StepW-1:0] next_step;
  } slice_ctx_t;

  // Progress the sequencer returns when a channel leaves it.
  typedef struct packed {
    logic [ChanW-1:0] chan;
    logic [StepW-1:0] next_step;
    logic             all_issued;  // every step of the command issued
  } slice_rpt_t;

  // One write-queue entry; every step of a command produces exactly one, and
  // every gather/scatter write unit (destination register, scatter run) one.
  typedef struct packed {
    logic                write;     // 0: no port access (dot partial step, dropped)
    logic                last;      // retire the command when this entry pops
    logic                aborted;   // the command was aborted by an uncorrectable operand
    logic [FlagW-1:0]    flags;     // sticky flags raised by the elements of this entry
    logic [StepW-1:0]    wr_inc;    // added to WRITTEN when the write is granted
    logic [ChanW-1:0]    chan;
    logic [RegAddrW-1:0] addr;
    logic [CodeW-1:0]    codeword;
  } wq_entry_t;

  // Per-channel status the scheduler exports to the front end.
  typedef struct packed {
    chan_state_e      state;
    err_e             err_code;     // of the last failed command
    logic [TagW-1:0]  err_tag;
    logic [StepW-1:0] err_written;  // destination registers written by it
    logic [TagW-1:0]  tag;          // tag of the active or last command
    logic [StepW-1:0] next_step;    // progress of the active command
    logic [StepW-1:0] written;      // registers written by the active command
    logic [FlagW-1:0] flags;        // sticky flags
  } chan_status_t;

  // ECC event from the decode stage, for the global page counters.
  typedef struct packed {
    logic                valid;          // corrected or uncorrectable read
    logic                uncorrectable;
    src_e                src;
    logic [RegAddrW-1:0] addr;
    logic [CheckW-1:0]   syndrome;
  } ecc_event_t;

  // Hsiao (72,64) parity-check columns of the data bits: the odd-weight bytes
  // in the order all weight-3 values ascending, then weight-5 values ascending
  // (56 + 8 columns). Check bit j has the unit column 1 << j. Built once at
  // elaboration; the encoder and decoder index the constant table.
  typedef logic [DataW-1:0][CheckW-1:0] hsiao_table_t;

  function automatic hsiao_table_t hsiao_columns();
    hsiao_table_t table_value;
    int unsigned  seen;
    table_value = '0;
    seen = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < 256; value++) begin
        if ($countones(value[7:0]) == weight && seen < DataW) begin
          table_value[seen] = value[7:0];
          seen++;
        end
      end
    end
    return table_value;
  endfunction

  localparam hsiao_table_t HsiaoColumns = hsiao_columns();

endpackage
