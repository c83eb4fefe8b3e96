// Lane datapath: registers the command fields of each read's channel from the
// pool's decode-stage tag (DEC), collects a step's operands from the responses,
// then EX1 (SIMD multiply, add/sub, the channel's accumulator read and
// corrected), EX2 (axpy add, dot sum) and ENC (tail merge, Hsiao encode, the
// accumulator written back with its check bits) into the write queue.
// A signal suffixed _ex1_q, _ex2_q or _enc_q is held in the flops feeding that stage.
module iv_lane_dp
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  pool_rsp_t             pool_dp_rsp_i,
    input  cmd_info_t             sched_dp_info_i       [CHANNELS],
    // The read in the pool's decode stage: its response is pool_dp_rsp_i in
    // the next cycle.
    input  logic                  pool_dp_valid_dec_i,
    input  src_e                  pool_dp_src_dec_i,
    input  cmd_tag_t              pool_dp_tag_dec_i,
    output logic                  dp_wq_valid_o,
    output wq_entry_t             dp_wq_entry_o,
    output logic                  dp_sched_abort_valid_o,
    output logic      [ChanW-1:0] dp_sched_abort_chan_o,
    output err_e                  dp_sched_abort_code_o,
    // One pulse per accumulator word found corrected or uncorrectable on use.
    output logic                  dp_fe_acc_corr_o,
    output logic                  dp_fe_acc_uncorr_o,
    output logic                  tmr_mismatch_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned HalfW = 16;
  localparam int unsigned Bytes = DataW / ByteW;  // int8 lanes
  localparam int unsigned Halves = DataW / HalfW;  // int16 lanes
  localparam int unsigned Lanes8 = Bytes;
  localparam int unsigned Lanes16 = Halves;
  localparam int unsigned ProdW = 2 * DataW;  // SIMD multiplier output

  // ---------------------------------------------------------------------------
  // Accumulator code: Hsiao (55,48), 7 check bits
  // ---------------------------------------------------------------------------
  // The partial sums are data held across steps and slices, so each carries
  // its own SECDED code instead of three copies. Data columns are the
  // weight-3 values of 7 bits ascending (35), then the first 13 weight-5
  // values; check bit j has the unit column 1 << j. Every column is odd, so
  // an even non-zero syndrome is a double error.
  localparam int unsigned AccCheckW = 7;
  localparam int unsigned AccCodeW = AccW + AccCheckW;
  localparam int unsigned AccCheckCodes = 1 << AccCheckW;

  typedef logic [AccW-1:0][AccCheckW-1:0] acc_table_t;

  function automatic acc_table_t acc_hsiao_columns();
    acc_table_t  table_value;
    int unsigned seen;
    table_value = '0;
    seen = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int value = 0; value < AccCheckCodes; value++) begin
        if ($countones(value[AccCheckW-1:0]) == weight && seen < AccW) begin
          table_value[seen] = value[AccCheckW-1:0];
          seen++;
        end
      end
    end
    return table_value;
  endfunction

  localparam acc_table_t AccColumns = acc_hsiao_columns();

  function automatic logic [AccCheckW-1:0] acc_check(input logic [AccW-1:0] data);
    logic [AccCheckW-1:0] check;
    check = '0;
    for (int unsigned bit_index = 0; bit_index < AccW; bit_index++) begin
      if (data[bit_index]) begin
        check = check ^ AccColumns[bit_index];
      end
    end
    return check;
  endfunction

  typedef struct packed {
    logic [AccCheckW-1:0] check;
    logic [AccW-1:0]      data;
  } acc_code_t;

  // ---------------------------------------------------------------------------
  // Lane-wise arithmetic, modulo 2^EW per lane
  // ---------------------------------------------------------------------------
  function automatic logic [DataW-1:0] simd_add(input logic [DataW-1:0] lhs,
                                                input logic [DataW-1:0] rhs, input logic ew16);
    logic [DataW-1:0] sum8;
    logic [DataW-1:0] sum16;
    for (int unsigned lane = 0; lane < Lanes8; lane++) begin
      sum8[lane*ByteW+:ByteW] = lhs[lane*ByteW+:ByteW] + rhs[lane*ByteW+:ByteW];
    end
    for (int unsigned lane = 0; lane < Lanes16; lane++) begin
      sum16[lane*HalfW+:HalfW] = lhs[lane*HalfW+:HalfW] + rhs[lane*HalfW+:HalfW];
    end
    return ew16 ? sum16 : sum8;
  endfunction

  function automatic logic [DataW-1:0] simd_sub(input logic [DataW-1:0] lhs,
                                                input logic [DataW-1:0] rhs, input logic ew16);
    logic [DataW-1:0] diff8;
    logic [DataW-1:0] diff16;
    for (int unsigned lane = 0; lane < Lanes8; lane++) begin
      diff8[lane*ByteW+:ByteW] = lhs[lane*ByteW+:ByteW] - rhs[lane*ByteW+:ByteW];
    end
    for (int unsigned lane = 0; lane < Lanes16; lane++) begin
      diff16[lane*HalfW+:HalfW] = lhs[lane*HalfW+:HalfW] - rhs[lane*HalfW+:HalfW];
    end
    return ew16 ? diff16 : diff8;
  endfunction

  function automatic logic is_elementwise(input exe_e exe);
    return (exe == EXE_ADD) || (exe == EXE_SUB) || (exe == EXE_MUL) || (exe == EXE_AXPY);
  endfunction

  // One-hot source of an operand word in EX1: the scalar in every lane, the
  // response itself, or a word the collector holds.
  typedef struct packed {
    logic scalar;
    logic rsp;
    logic col_vs1;
    logic col_vs2;
  } opnd_sel_t;

  // The second operand is the scalar, or vs1 again when both sources are the
  // same group (it was read once), or the vs2 word; each word is the response
  // when the response is that operand's read, else the collector's copy.
  function automatic opnd_sel_t opnd_select(input logic use_scalar, input logic same_source,
                                            input opnd_e opnd);
    opnd_sel_t sel;
    sel = '0;
    if (use_scalar) begin
      sel.scalar = 1'b1;
    end else if (same_source) begin
      sel.rsp     = (opnd == OPND_VS1);
      sel.col_vs1 = (opnd != OPND_VS1);
    end else begin
      sel.rsp     = (opnd == OPND_VS2);
      sel.col_vs2 = (opnd != OPND_VS2);
    end
    return sel;
  endfunction

  function automatic logic [DataW-1:0] opnd_word(
      input opnd_sel_t sel, input logic [DataW-1:0] scalar_word, input logic [DataW-1:0] rsp_word,
      input logic [DataW-1:0] col_vs1_word, input logic [DataW-1:0] col_vs2_word);
    return ({DataW{sel.scalar}} & scalar_word) | ({DataW{sel.rsp}} & rsp_word) |
        ({DataW{sel.col_vs1}} & col_vs1_word) | ({DataW{sel.col_vs2}} & col_vs2_word);
  endfunction

  // ---------------------------------------------------------------------------
  // DEC: the command fields of the read in the pool's decode stage
  // ---------------------------------------------------------------------------
  // The pool shows a read's tag one cycle before its response, so the
  // channel's fields and the pre-decoded operand selects are registered here
  // and EX1 starts from flops, with no channel multiplexer in front of the
  // multiplier.
  logic                     cmd_dec;
  cmd_info_t                info_dec;
  logic                     same_source_dec;
  logic                     bcast_rhs_dec;
  logic      [CHANNELS-1:0] chan_same_source;
  logic      [CHANNELS-1:0] chan_bcast_rhs;
  logic      [   Bytes-1:0] lane_mask_dec;

  assign cmd_dec = pool_dp_valid_dec_i && (pool_dp_src_dec_i == SRC_CMD);

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_chan_decode
    assign chan_same_source[chan] = !sched_dp_info_i[chan].scalar_form &&
        (sched_dp_info_i[chan].vs1_head == sched_dp_info_i[chan].vs2_head);
    assign chan_bcast_rhs[chan] = sched_dp_info_i[chan].scalar_form ||
        (sched_dp_info_i[chan].exe == EXE_AXPY);
  end

  always_comb begin
    info_dec = sched_dp_info_i[0];
    same_source_dec = chan_same_source[0];
    bcast_rhs_dec = chan_bcast_rhs[0];
    for (int unsigned chan_index = 1; chan_index < CHANNELS; chan_index++) begin
      if (pool_dp_tag_dec_i.chan == ChanW'(chan_index)) begin
        info_dec = sched_dp_info_i[chan_index];
        same_source_dec = chan_same_source[chan_index];
        bcast_rhs_dec = chan_bcast_rhs[chan_index];
      end
    end
  end

  // Valid lanes of the step, one bit per byte: all in every step but the
  // last, the first last_lanes elements in the last.
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      if (info_dec.ew16) begin
        lane_mask_dec[byte_index] = !pool_dp_tag_dec_i.last ||
            (LaneCntW'(byte_index / (HalfW / ByteW)) < info_dec.last_lanes);
      end else begin
        lane_mask_dec[byte_index] = !pool_dp_tag_dec_i.last ||
            (LaneCntW'(byte_index) < info_dec.last_lanes);
      end
    end
  end

  // DEC -> EX1 register. Datapath flops: they steer operands only and are
  // used only with the command response that follows, so no reset.
  logic                     ew16_ex1_q;
  exe_e                     exe_ex1_q;
  logic                     elementwise_ex1_q;
  logic                     sub_ex1_q;
  logic      [   DataW-1:0] scalar_word_ex1_q;
  logic      [   Bytes-1:0] lane_mask_ex1_q;
  logic                     vs1_rsp_ex1_q;
  opnd_sel_t                opb_sel_ex1_q;
  opnd_sel_t                mul_sel_ex1_q;
  // One-hot accumulator read select for EX1: the channel of a dot step that
  // continues a sum, zero otherwise (a first step starts from zero).
  logic      [CHANNELS-1:0] acc_rd_sel_dec;
  logic      [CHANNELS-1:0] acc_rd_sel_ex1_q;

  always_comb begin
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      acc_rd_sel_dec[chan_index] = (info_dec.exe == EXE_DOT) && !pool_dp_tag_dec_i.first &&
          (pool_dp_tag_dec_i.chan == ChanW'(chan_index));
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_dec) begin
      acc_rd_sel_ex1_q <= acc_rd_sel_dec;
      ew16_ex1_q <= info_dec.ew16;
      exe_ex1_q <= info_dec.exe;
      elementwise_ex1_q <= is_elementwise(info_dec.exe);
      sub_ex1_q <= (info_dec.exe == EXE_SUB);
      scalar_word_ex1_q <= info_dec.ew16 ? {Halves{info_dec.scalar[HalfW-1:0]}} :
          {Bytes{info_dec.scalar[ByteW-1:0]}};
      lane_mask_ex1_q <= lane_mask_dec;
      vs1_rsp_ex1_q <= (pool_dp_tag_dec_i.opnd == OPND_VS1);
      opb_sel_ex1_q <= opnd_select(info_dec.scalar_form, same_source_dec, pool_dp_tag_dec_i.opnd);
      mul_sel_ex1_q <= opnd_select(bcast_rhs_dec, same_source_dec, pool_dp_tag_dec_i.opnd);
    end
  end

  // ---------------------------------------------------------------------------
  // EX1: operand collection (the response cycle), SIMD multiply, add/sub
  // ---------------------------------------------------------------------------
  cmd_tag_t             rsp_tag_ex1;
  logic                 rsp_cmd_ex1;
  logic                 step_valid_ex1;
  logic     [DataW-1:0] vs1_word_ex1;
  logic     [DataW-1:0] opb_ex1;
  logic     [DataW-1:0] mul_rhs_ex1;
  logic     [ProdW-1:0] prod_ex1;
  logic     [DataW-1:0] alu_ex1;
  logic                 poison_ex1;

  // Collector: words of the step's earlier reads wait here for the step_end
  // response. A VS1 response always opens a new step, so a step abandoned by
  // an abort leaves nothing behind.
  logic     [DataW-1:0] col_vs1_q;
  logic     [DataW-1:0] col_vs2_q;
  logic                 col_poison_q;
  logic                 col_vs1_en;
  logic                 col_vs2_en;
  logic                 col_poison_en;

  assign rsp_tag_ex1    = pool_dp_rsp_i.tag;
  assign rsp_cmd_ex1    = pool_dp_rsp_i.valid && (pool_dp_rsp_i.src == SRC_CMD);
  assign step_valid_ex1 = rsp_cmd_ex1 && rsp_tag_ex1.step_end;

  assign col_vs1_en = rsp_cmd_ex1 && !rsp_tag_ex1.step_end && (rsp_tag_ex1.opnd == OPND_VS1);
  assign col_vs2_en = rsp_cmd_ex1 && !rsp_tag_ex1.step_end && (rsp_tag_ex1.opnd == OPND_VS2);
  assign col_poison_en = col_vs1_en || col_vs2_en;

  always_ff @(posedge clk_i) begin
    if (col_vs1_en) begin
      col_vs1_q <= pool_dp_rsp_i.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (col_vs2_en) begin
      col_vs2_q <= pool_dp_rsp_i.data;
    end
  end

  // The poison bits are control state in TMR registers: a lost poison would
  // let a corrupt operand be written, a spurious one would abort a command.
  logic col_poison_d;
  logic col_poison_mismatch;

  assign col_poison_d = pool_dp_rsp_i.uncorrectable || (col_vs2_en && col_poison_q);

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_col_poison (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (col_poison_en),
      .d_i       (col_poison_d),
      .q_o       (col_poison_q),
      .mismatch_o(col_poison_mismatch)
  );

  assign poison_ex1 = pool_dp_rsp_i.uncorrectable ||
      ((rsp_tag_ex1.opnd != OPND_VS1) && col_poison_q);

  // Operands: one AND-OR level from the response data, all selects from flops.
  // AXPY multiplies the scalar a by vs1 and adds vs2 in EX2.
  assign vs1_word_ex1 = vs1_rsp_ex1_q ? pool_dp_rsp_i.data : col_vs1_q;
  assign opb_ex1 = opnd_word(
      opb_sel_ex1_q, scalar_word_ex1_q, pool_dp_rsp_i.data, col_vs1_q, col_vs2_q
  );
  assign mul_rhs_ex1 = opnd_word(
      mul_sel_ex1_q, scalar_word_ex1_q, pool_dp_rsp_i.data, col_vs1_q, col_vs2_q
  );

  iv_simd_mul u_simd_mul (
      .ew16_i(ew16_ex1_q),
      .lhs_i (vs1_word_ex1),
      .rhs_i (mul_rhs_ex1),
      .prod_o(prod_ex1)
  );

  assign alu_ex1 = sub_ex1_q ? simd_sub(
      vs1_word_ex1, opb_ex1, ew16_ex1_q
  ) : simd_add(
      vs1_word_ex1, opb_ex1, ew16_ex1_q
  );

  // Dot product terms in offset binary: a signed w-bit product equals the
  // same bits with the sign bit inverted, read unsigned, minus 2^(w-1). The
  // terms then need no sign extension (which would load every product's sign
  // bit with all the upper bits of the sum), and the offsets of the step's
  // valid terms are summed here into one bias word. Term j is element j's
  // product (int8) or, for even j, lane j/2's product (int16).
  logic [ Bytes-1:0] dot_term8_en_ex1;
  logic [Halves-1:0] dot_term16_en_ex1;
  logic [  AccW-1:0] dot_offset_ex1;

  always_comb begin
    for (int unsigned elem = 0; elem < Bytes; elem++) begin
      dot_term8_en_ex1[elem] = !ew16_ex1_q && lane_mask_ex1_q[elem];
    end
    for (int unsigned lane = 0; lane < Halves; lane++) begin
      dot_term16_en_ex1[lane] = ew16_ex1_q && lane_mask_ex1_q[lane*(HalfW/ByteW)];
    end
  end

  always_comb begin
    dot_offset_ex1 = '0;
    for (int unsigned elem = 0; elem < Bytes; elem++) begin
      if (dot_term8_en_ex1[elem]) begin
        dot_offset_ex1 = dot_offset_ex1 + (AccW'(1) << (2 * ByteW - 1));
      end
    end
    for (int unsigned lane = 0; lane < Halves; lane++) begin
      if (dot_term16_en_ex1[lane]) begin
        dot_offset_ex1 = dot_offset_ex1 + (AccW'(1) << (2 * HalfW - 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EX1 -> EX2 register
  // ---------------------------------------------------------------------------
  logic                step_valid_ex2_q;
  exe_e                exe_ex2_q;
  logic                ew16_ex2_q;
  logic                elementwise_ex2_q;
  logic [   ChanW-1:0] chan_ex2_q;
  logic [RegAddrW-1:0] dest_ex2_q;
  logic                first_ex2_q;
  logic                last_ex2_q;
  logic                poison_ex2_q;
  logic [   ProdW-1:0] prod_ex2_q;
  logic [   DataW-1:0] alu_ex2_q;
  logic [   DataW-1:0] addend_ex2_q;
  logic [   DataW-1:0] vd_word_ex2_q;
  logic [   Bytes-1:0] lane_mask_ex2_q;
  // The running sum the step adds to, already corrected (zero for a
  // command's first step), and what its check found; loaded with the other
  // EX2 flops in the accumulator store section below.
  logic [    AccW-1:0] acc_prev_ex2_q;
  logic                acc_corr_ex2_q;
  logic                acc_uncorr_ex2_q;
  logic [   Bytes-1:0] dot_term8_en_ex2_q;
  logic [  Halves-1:0] dot_term16_en_ex2_q;
  logic [    AccW-1:0] dot_bias_ex2_q;

  // Stage valid bits are TMR registers: an upset one would push a phantom
  // entry (no credit behind it) or lose a step's entry (and its retirement).
  logic                step_valid_ex2_en;
  logic                step_valid_ex2_mismatch;

  assign step_valid_ex2_en = step_valid_ex1 || step_valid_ex2_q;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_step_valid_ex2 (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (step_valid_ex2_en),
      .d_i       (step_valid_ex1),
      .q_o       (step_valid_ex2_q),
      .mismatch_o(step_valid_ex2_mismatch)
  );

  // Datapath flops: qualified by step_valid_ex2_q, no reset needed.
  always_ff @(posedge clk_i) begin
    if (step_valid_ex1) begin
      exe_ex2_q           <= exe_ex1_q;
      ew16_ex2_q          <= ew16_ex1_q;
      elementwise_ex2_q   <= elementwise_ex1_q;
      chan_ex2_q          <= rsp_tag_ex1.chan;
      dest_ex2_q          <= rsp_tag_ex1.dest;
      first_ex2_q         <= rsp_tag_ex1.first;
      last_ex2_q          <= rsp_tag_ex1.last;
      poison_ex2_q        <= poison_ex1;
      prod_ex2_q          <= prod_ex1;
      alu_ex2_q           <= alu_ex1;
      addend_ex2_q        <= opb_ex1;
      vd_word_ex2_q       <= pool_dp_rsp_i.data;
      lane_mask_ex2_q     <= lane_mask_ex1_q;
      dot_term8_en_ex2_q  <= dot_term8_en_ex1;
      dot_term16_en_ex2_q <= dot_term16_en_ex1;
      dot_bias_ex2_q      <= '0 - dot_offset_ex1;
    end
  end

  // ---------------------------------------------------------------------------
  // EX2: poison bookkeeping, results, dot tree and accumulators
  // ---------------------------------------------------------------------------
  // A channel stays poisoned from its aborted step until the first step of
  // its next command; its steps in between push entries without a write.
  logic [CHANNELS-1:0] chan_poisoned_q;
  logic                chan_poisoned_ex2;
  logic                inherited_ex2;
  logic                marker_ex2;
  logic                live_ex2;

  always_comb begin
    chan_poisoned_ex2 = 1'b0;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      if (chan_ex2_q == ChanW'(chan_index)) begin
        chan_poisoned_ex2 = chan_poisoned_q[chan_index];
      end
    end
  end

  // A step is bad when an operand was poisoned or the running sum it adds
  // to is uncorrectable; either aborts the command before its write.
  logic step_bad_ex2;

  assign step_bad_ex2  = poison_ex2_q || acc_uncorr_ex2_q;
  assign inherited_ex2 = !first_ex2_q && chan_poisoned_ex2;
  assign marker_ex2    = step_bad_ex2 && !inherited_ex2;
  assign live_ex2      = !step_bad_ex2 && !inherited_ex2;

  // Every step rewrites its channel's bit; the other channels keep theirs.
  logic [CHANNELS-1:0] chan_poisoned_d;
  logic                chan_poisoned_mismatch;

  always_comb begin
    chan_poisoned_d = chan_poisoned_q;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      if (chan_ex2_q == ChanW'(chan_index)) begin
        chan_poisoned_d[chan_index] = step_bad_ex2 || inherited_ex2;
      end
    end
  end

  iv_tmr_reg #(
      .WIDTH(CHANNELS)
  ) u_chan_poisoned (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (step_valid_ex2_q),
      .d_i       (chan_poisoned_d),
      .q_o       (chan_poisoned_q),
      .mismatch_o(chan_poisoned_mismatch)
  );

  // One abort event per command: at its first bad step. A poisoned operand
  // names the abort even when the sum was bad too: that read is the first
  // cause and is counted by the pool's ECC counters already.
  assign dp_sched_abort_valid_o = step_valid_ex2_q && marker_ex2;
  assign dp_sched_abort_chan_o = chan_ex2_q;
  assign dp_sched_abort_code_o = poison_ex2_q ? ERR_UNCORRECTABLE : ERR_ACC_ECC;

  // Every check of a stored sum is counted once, except in the later steps
  // of a command already aborted, which would count the same word again.
  assign dp_fe_acc_corr_o = step_valid_ex2_q && !inherited_ex2 && acc_corr_ex2_q;
  assign dp_fe_acc_uncorr_o = step_valid_ex2_q && !inherited_ex2 && acc_uncorr_ex2_q;

  // Element-wise results.
  logic [DataW-1:0] mul_low_ex2;
  logic [DataW-1:0] axpy_ex2;
  logic [DataW-1:0] elem_result_ex2;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes8; lane++) begin
      mul_low_ex2[lane*ByteW+:ByteW] = prod_ex2_q[lane*HalfW+:ByteW];
    end
    if (ew16_ex2_q) begin
      for (int unsigned lane = 0; lane < Lanes16; lane++) begin
        mul_low_ex2[lane*HalfW+:HalfW] = prod_ex2_q[lane*2*HalfW+:HalfW];
      end
    end
  end

  assign axpy_ex2 = simd_add(mul_low_ex2, addend_ex2_q, ew16_ex2_q);

  always_comb begin
    unique case (exe_ex2_q)
      EXE_MUL:  elem_result_ex2 = mul_low_ex2;
      EXE_AXPY: elem_result_ex2 = axpy_ex2;
      default:  elem_result_ex2 = alu_ex2_q;
    endcase
  end

  // Dot product: the valid terms, their bias and the channel's running sum
  // (corrected in EX1, zero at the command's first step) in one sum, which
  // synthesis builds as a carry-save tree with a single carry-propagate add
  // at its end. No corrector is in series with it.
  logic [2*HalfW-1:0] dot_lane16_ex2[Halves];
  logic [2*HalfW-1:0] dot_term_ex2  [ Bytes];
  logic [   AccW-1:0] dot_sum_ex2;
  logic               acc_wr_ex2;

  // The sign bit flips by an XOR with the constant 2^(w-1).
  localparam logic [HalfW-1:0] SignFlip8 = HalfW'(1) << (HalfW - 1);
  localparam logic [2*HalfW-1:0] SignFlip16 = (2 * HalfW)'(1) << (2 * HalfW - 1);

  always_comb begin
    for (int unsigned lane = 0; lane < Halves; lane++) begin
      dot_lane16_ex2[lane] = {(2 * HalfW) {dot_term16_en_ex2_q[lane]}} &
          (prod_ex2_q[lane*2*HalfW+:2*HalfW] ^ SignFlip16);
    end
    for (int unsigned elem = 0; elem < Bytes; elem++) begin
      dot_term_ex2[elem] = {
        {HalfW{1'b0}},
        {HalfW{dot_term8_en_ex2_q[elem]}} & (prod_ex2_q[elem*HalfW+:HalfW] ^ SignFlip8)
      };
    end
    for (int unsigned lane = 0; lane < Halves; lane++) begin
      dot_term_ex2[2*lane] = dot_term_ex2[2*lane] | dot_lane16_ex2[lane];
    end
  end

  always_comb begin
    dot_sum_ex2 = acc_prev_ex2_q + dot_bias_ex2_q;
    for (int unsigned elem = 0; elem < Bytes; elem++) begin
      dot_sum_ex2 = dot_sum_ex2 + AccW'(dot_term_ex2[elem]);
    end
  end

  // A live dot step's sum goes back to its channel's accumulator, written
  // with its check bits from the ENC flops a cycle later.
  assign acc_wr_ex2 = step_valid_ex2_q && (exe_ex2_q == EXE_DOT) && live_ex2;

  // Entry kind and result word.
  logic             write_ex2;
  logic             last_ex2;
  logic             aborted_ex2;
  logic [DataW-1:0] result_ex2;

  always_comb begin
    if (marker_ex2) begin
      write_ex2   = 1'b0;
      last_ex2    = 1'b1;
      aborted_ex2 = 1'b1;
    end else if (inherited_ex2) begin
      write_ex2   = 1'b0;
      last_ex2    = 1'b0;
      aborted_ex2 = 1'b0;
    end else begin
      write_ex2   = elementwise_ex2_q || last_ex2_q;
      last_ex2    = last_ex2_q;
      aborted_ex2 = 1'b0;
    end
  end

  assign result_ex2 = (exe_ex2_q == EXE_DOT) ? DataW'(signed'(dot_sum_ex2)) : elem_result_ex2;

  // ---------------------------------------------------------------------------
  // EX2 -> ENC register
  // ---------------------------------------------------------------------------
  logic                enc_valid_q;
  logic                write_enc_q;
  logic                last_enc_q;
  logic                aborted_enc_q;
  logic [   ChanW-1:0] chan_enc_q;
  logic [RegAddrW-1:0] dest_enc_q;
  logic [   DataW-1:0] result_enc_q;
  logic [   DataW-1:0] vd_word_enc_q;
  logic [   Bytes-1:0] keep_new_enc_q;
  logic                acc_wr_enc_q;

  logic                enc_valid_en;
  logic                enc_valid_mismatch;

  assign enc_valid_en = step_valid_ex2_q || enc_valid_q;

  iv_tmr_reg #(
      .WIDTH(1)
  ) u_enc_valid (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .en_i      (enc_valid_en),
      .d_i       (step_valid_ex2_q),
      .q_o       (enc_valid_q),
      .mismatch_o(enc_valid_mismatch)
  );

  always_ff @(posedge clk_i) begin
    if (step_valid_ex2_q) begin
      write_enc_q    <= write_ex2;
      last_enc_q     <= last_ex2;
      aborted_enc_q  <= aborted_ex2;
      chan_enc_q     <= chan_ex2_q;
      dest_enc_q     <= dest_ex2_q;
      result_enc_q   <= result_ex2;
      vd_word_enc_q  <= vd_word_ex2_q;
      // A dot product writes its whole register; element-wise lanes past the
      // count keep the old vd word (read as the step's VD operand).
      keep_new_enc_q <= elementwise_ex2_q ? lane_mask_ex2_q : '1;
      acc_wr_enc_q   <= acc_wr_ex2;
    end
  end

  // Every TMR register of the unit: poison bits, stage valids.
  assign tmr_mismatch_o = col_poison_mismatch || step_valid_ex2_mismatch ||
      chan_poisoned_mismatch || enc_valid_mismatch;

  // ---------------------------------------------------------------------------
  // Accumulator store: read and corrected in EX1, written back in ENC
  // ---------------------------------------------------------------------------
  // Each channel's partial sum sits in plain flops with its Hsiao check bits.
  // EX1 selects the step's channel with the one-hot registered in DEC,
  // corrects a single error and registers the result into EX2, so the
  // corrector never stands in series with the dot sum. A live dot step's sum
  // is stored from the ENC flops (result_enc_q holds it sign-extended) with
  // freshly computed check bits; so the two steps ahead of EX1 may not have
  // reached the store yet, and their sums are forwarded: the EX2 sum (the
  // newest), else the ENC copy, else the corrected stored word.
  acc_code_t                 acc_code_q         [CHANNELS];
  acc_code_t                 acc_word_ex1;
  logic      [AccCheckW-1:0] acc_syndrome_ex1;
  logic      [     AccW-1:0] acc_flip_ex1;
  logic                      acc_check_flip_ex1;
  logic                      acc_match_ex1;
  logic      [     AccW-1:0] acc_fixed_ex1;
  logic                      acc_fwd_ex2_ex1;
  logic                      acc_fwd_enc_ex1;
  logic      [     AccW-1:0] acc_prev_ex1;
  logic                      acc_stored_ex1;
  logic                      acc_wr_enc;
  acc_code_t                 acc_code_enc;

  always_comb begin
    acc_word_ex1 = '0;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      acc_word_ex1 = acc_word_ex1 | (acc_code_q[chan_index] &
                                     {AccCodeW{acc_rd_sel_ex1_q[chan_index]}});
    end
  end

  assign acc_syndrome_ex1 = acc_check(acc_word_ex1.data) ^ acc_word_ex1.check;

  // A syndrome equal to a data column names the failed data bit; a unit
  // syndrome a failed check bit (the data is right as it stands).
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < AccW; bit_index++) begin
      acc_flip_ex1[bit_index] = (acc_syndrome_ex1 == AccColumns[bit_index]);
    end
    acc_check_flip_ex1 = 1'b0;
    for (int unsigned check_index = 0; check_index < AccCheckW; check_index++) begin
      acc_check_flip_ex1 = acc_check_flip_ex1 || (acc_syndrome_ex1 == AccCheckW'(1 << check_index));
    end
  end

  assign acc_match_ex1 = (|acc_flip_ex1) || acc_check_flip_ex1;
  assign acc_fixed_ex1 = acc_word_ex1.data ^ acc_flip_ex1;

  // The forwarded sums belong to the same command: a channel's next command
  // starts only after this one retired, and its first step reads nothing.
  assign acc_wr_enc = enc_valid_q && acc_wr_enc_q;
  assign acc_fwd_ex2_ex1 = (acc_rd_sel_ex1_q != '0) && acc_wr_ex2 &&
      (chan_ex2_q == rsp_tag_ex1.chan);
  assign acc_fwd_enc_ex1 = (acc_rd_sel_ex1_q != '0) && acc_wr_enc &&
      (chan_enc_q == rsp_tag_ex1.chan);
  assign acc_stored_ex1 = !acc_fwd_ex2_ex1 && !acc_fwd_enc_ex1;

  always_comb begin
    if (acc_fwd_ex2_ex1) begin
      acc_prev_ex1 = dot_sum_ex2;
    end else if (acc_fwd_enc_ex1) begin
      acc_prev_ex1 = result_enc_q[AccW-1:0];
    end else begin
      acc_prev_ex1 = acc_fixed_ex1;
    end
  end

  // Datapath flops: qualified by step_valid_ex2_q like the other EX2 flops.
  always_ff @(posedge clk_i) begin
    if (step_valid_ex1) begin
      acc_prev_ex2_q   <= acc_prev_ex1;
      acc_corr_ex2_q   <= acc_stored_ex1 && acc_match_ex1;
      acc_uncorr_ex2_q <= acc_stored_ex1 && (acc_syndrome_ex1 != '0) && !acc_match_ex1;
    end
  end

  assign acc_code_enc.data  = result_enc_q[AccW-1:0];
  assign acc_code_enc.check = acc_check(result_enc_q[AccW-1:0]);

  // Data flops without reset: a channel's word is read only after its
  // command's first step wrote it.
  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_acc
    logic acc_en;
    assign acc_en = acc_wr_enc && (chan_enc_q == ChanW'(chan));
    always_ff @(posedge clk_i) begin
      if (acc_en) begin
        acc_code_q[chan] <= acc_code_enc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENC: tail merge and Hsiao encode, pushed into the write queue
  // ---------------------------------------------------------------------------
  logic [DataW-1:0] merged_enc;
  logic [CodeW-1:0] codeword_enc;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      merged_enc[byte_index*ByteW+:ByteW] = keep_new_enc_q[byte_index] ?
          result_enc_q[byte_index*ByteW+:ByteW] : vd_word_enc_q[byte_index*ByteW+:ByteW];
    end
  end

  iv_secded_enc u_enc (
      .data_i    (merged_enc),
      .codeword_o(codeword_enc)
  );

  assign dp_wq_valid_o = enc_valid_q;

  always_comb begin
    dp_wq_entry_o          = '0;
    dp_wq_entry_o.write    = write_enc_q;
    dp_wq_entry_o.last     = last_enc_q;
    dp_wq_entry_o.aborted  = aborted_enc_q;
    dp_wq_entry_o.flags    = '0;
    dp_wq_entry_o.wr_inc   = StepW'(1);
    dp_wq_entry_o.chan     = chan_enc_q;
    dp_wq_entry_o.addr     = dest_enc_q;
    dp_wq_entry_o.codeword = codeword_enc;
  end

  // Response, tag and command fields this unit has no use for.
  logic unused_inputs;
  assign unused_inputs = ^{
      pool_dp_rsp_i.addr,
      pool_dp_rsp_i.codeword,
      pool_dp_rsp_i.corrected,
      pool_dp_rsp_i.syndrome,
      pool_dp_rsp_i.stale,
      pool_dp_tag_dec_i.dest,
      pool_dp_tag_dec_i.step_end,
      info_dec.tag,
      info_dec.scalar[ScalarW-1:HalfW],
      info_dec.vd_head,
      info_dec.vs1_head,
      info_dec.vs2_head,
      info_dec.nsteps
  };

endmodule
