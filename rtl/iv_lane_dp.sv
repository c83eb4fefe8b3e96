// Lane datapath: collects a step's operands from command read responses, then
// EX1 (SIMD multiply, add/sub), EX2 (axpy add, dot tree into the channel's TMR
// accumulator) and ENC (tail merge, Hsiao encode) into the write queue.
// A signal suffixed _ex2 or _enc is held in the flops that feed that stage.
module iv_lane_dp
  import iv_pkg::*;
#(
    parameter int unsigned CHANNELS = 8
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  pool_rsp_t             pool_dp_rsp_i,
    input  cmd_info_t             sched_dp_info_i       [CHANNELS],
    output logic                  dp_wq_valid_o,
    output wq_entry_t             dp_wq_entry_o,
    output logic                  dp_sched_abort_valid_o,
    output logic      [ChanW-1:0] dp_sched_abort_chan_o,
    output logic                  tmr_mismatch_o
);

  localparam int unsigned ByteW = 8;
  localparam int unsigned HalfW = 16;
  localparam int unsigned Bytes = DataW / ByteW;  // int8 lanes
  localparam int unsigned Halves = DataW / HalfW;  // int16 lanes
  localparam int unsigned Lanes8 = Bytes;
  localparam int unsigned Lanes16 = Halves;
  localparam int unsigned ProdW = 2 * DataW;  // SIMD multiplier output
  localparam int unsigned Sum8W = 2 * ByteW + 3;  // eight int8 products
  localparam int unsigned Sum16W = 2 * HalfW + 2;  // four int16 products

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

  // ---------------------------------------------------------------------------
  // EX1: operand collection (the response cycle), SIMD multiply, add/sub
  // ---------------------------------------------------------------------------
  cmd_tag_t              rsp_tag_ex1;
  logic                  rsp_cmd_ex1;
  logic                  step_valid_ex1;
  cmd_info_t             info_ex1;
  logic                  same_source_ex1;
  logic                  bcast_rhs_ex1;
  logic                  elementwise_ex1;
  logic      [DataW-1:0] scalar_bcast_ex1;
  logic      [DataW-1:0] vs1_word_ex1;
  logic      [DataW-1:0] vs2_word_ex1;
  logic      [DataW-1:0] opb_ex1;
  logic      [DataW-1:0] mul_rhs_ex1;
  logic      [ProdW-1:0] prod_ex1;
  logic      [DataW-1:0] alu_ex1;
  logic                  poison_ex1;
  logic      [Bytes-1:0] lane_mask_ex1;

  // Collector: words of the step's earlier reads wait here for the step_end
  // response. A VS1 response always opens a new step, so a step abandoned by
  // an abort leaves nothing behind.
  logic      [DataW-1:0] col_vs1_q;
  logic      [DataW-1:0] col_vs2_q;
  logic                  col_poison_q;
  logic                  col_vs1_en;
  logic                  col_vs2_en;
  logic                  col_poison_en;

  assign rsp_tag_ex1    = pool_dp_rsp_i.tag;
  assign rsp_cmd_ex1    = pool_dp_rsp_i.valid && (pool_dp_rsp_i.src == SRC_CMD);
  assign step_valid_ex1 = rsp_cmd_ex1 && rsp_tag_ex1.step_end;

  // Operand selects are decoded per channel, in parallel with the channel
  // multiplexer, to keep them off the path into the multiplier.
  logic [CHANNELS-1:0] chan_same_source;
  logic [CHANNELS-1:0] chan_bcast_rhs;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_chan_decode
    assign chan_same_source[chan] = !sched_dp_info_i[chan].scalar_form &&
        (sched_dp_info_i[chan].vs1_head == sched_dp_info_i[chan].vs2_head);
    assign chan_bcast_rhs[chan] = sched_dp_info_i[chan].scalar_form ||
        (sched_dp_info_i[chan].exe == EXE_AXPY);
  end

  always_comb begin
    info_ex1 = sched_dp_info_i[0];
    same_source_ex1 = chan_same_source[0];
    bcast_rhs_ex1 = chan_bcast_rhs[0];
    for (int unsigned chan_index = 1; chan_index < CHANNELS; chan_index++) begin
      if (rsp_tag_ex1.chan == ChanW'(chan_index)) begin
        info_ex1 = sched_dp_info_i[chan_index];
        same_source_ex1 = chan_same_source[chan_index];
        bcast_rhs_ex1 = chan_bcast_rhs[chan_index];
      end
    end
  end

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

  // The step_end response supplies its own word directly.
  assign vs1_word_ex1 = (rsp_tag_ex1.opnd == OPND_VS1) ? pool_dp_rsp_i.data : col_vs1_q;
  assign vs2_word_ex1 = (rsp_tag_ex1.opnd == OPND_VS2) ? pool_dp_rsp_i.data : col_vs2_q;
  assign poison_ex1 = pool_dp_rsp_i.uncorrectable ||
      ((rsp_tag_ex1.opnd != OPND_VS1) && col_poison_q);

  // Second operand: the scalar in every lane, vs1 again when both sources are
  // the same group (it was read once), or the vs2 word.
  assign elementwise_ex1 = is_elementwise(info_ex1.exe);
  assign scalar_bcast_ex1 = info_ex1.ew16 ? {Halves{info_ex1.scalar[HalfW-1:0]}} :
      {Bytes{info_ex1.scalar[ByteW-1:0]}};

  always_comb begin
    if (info_ex1.scalar_form) begin
      opb_ex1 = scalar_bcast_ex1;
    end else if (same_source_ex1) begin
      opb_ex1 = vs1_word_ex1;
    end else begin
      opb_ex1 = vs2_word_ex1;
    end
  end

  // AXPY multiplies the scalar a by vs1 and adds vs2 in EX2.
  assign mul_rhs_ex1 = bcast_rhs_ex1 ? scalar_bcast_ex1 : (same_source_ex1 ? vs1_word_ex1 :
      vs2_word_ex1);

  iv_simd_mul u_simd_mul (
      .ew16_i(info_ex1.ew16),
      .lhs_i (vs1_word_ex1),
      .rhs_i (mul_rhs_ex1),
      .prod_o(prod_ex1)
  );

  assign alu_ex1 = (info_ex1.exe == EXE_SUB) ? simd_sub(
      vs1_word_ex1, opb_ex1, info_ex1.ew16
  ) : simd_add(
      vs1_word_ex1, opb_ex1, info_ex1.ew16
  );

  // Valid lanes of the step, one bit per byte: all in every step but the
  // last, the first last_lanes elements in the last.
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < Bytes; byte_index++) begin
      if (info_ex1.ew16) begin
        lane_mask_ex1[byte_index] = !rsp_tag_ex1.last ||
            (LaneCntW'(byte_index / (HalfW / ByteW)) < info_ex1.last_lanes);
      end else begin
        lane_mask_ex1[byte_index] = !rsp_tag_ex1.last ||
            (LaneCntW'(byte_index) < info_ex1.last_lanes);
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
  // One-hot accumulator select, zero for a command's first step (a fresh
  // sum): decoded here so EX2 selects the running sum straight from flops.
  logic [CHANNELS-1:0] acc_sel_ex2_q;
  logic [CHANNELS-1:0] acc_sel_ex1;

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

  always_comb begin
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      acc_sel_ex1[chan_index] = !rsp_tag_ex1.first && (rsp_tag_ex1.chan == ChanW'(chan_index));
    end
  end

  // Datapath flops: qualified by step_valid_ex2_q, no reset needed.
  always_ff @(posedge clk_i) begin
    if (step_valid_ex1) begin
      exe_ex2_q         <= info_ex1.exe;
      ew16_ex2_q        <= info_ex1.ew16;
      elementwise_ex2_q <= elementwise_ex1;
      chan_ex2_q        <= rsp_tag_ex1.chan;
      dest_ex2_q        <= rsp_tag_ex1.dest;
      first_ex2_q       <= rsp_tag_ex1.first;
      last_ex2_q        <= rsp_tag_ex1.last;
      poison_ex2_q      <= poison_ex1;
      prod_ex2_q        <= prod_ex1;
      alu_ex2_q         <= alu_ex1;
      addend_ex2_q      <= opb_ex1;
      vd_word_ex2_q     <= pool_dp_rsp_i.data;
      lane_mask_ex2_q   <= lane_mask_ex1;
      acc_sel_ex2_q     <= acc_sel_ex1;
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

  assign inherited_ex2 = !first_ex2_q && chan_poisoned_ex2;
  assign marker_ex2    = poison_ex2_q && !inherited_ex2;
  assign live_ex2      = !poison_ex2_q && !inherited_ex2;

  // Every step rewrites its channel's bit; the other channels keep theirs.
  logic [CHANNELS-1:0] chan_poisoned_d;
  logic                chan_poisoned_mismatch;

  always_comb begin
    chan_poisoned_d = chan_poisoned_q;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      if (chan_ex2_q == ChanW'(chan_index)) begin
        chan_poisoned_d[chan_index] = poison_ex2_q || inherited_ex2;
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

  // One abort event per command: at its first poisoned step.
  assign dp_sched_abort_valid_o = step_valid_ex2_q && marker_ex2;
  assign dp_sched_abort_chan_o  = chan_ex2_q;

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

  // Dot product: balanced trees over the valid lanes' products, then the
  // channel's running sum (restarted by the command's first step).
  logic signed [ 2*ByteW-1:0] dot_prod8_ex2 [  Lanes8];
  logic signed [ 2*HalfW-1:0] dot_prod16_ex2[ Lanes16];
  logic signed [   Sum8W-1:0] dot_sum8_ex2;
  logic signed [  Sum16W-1:0] dot_sum16_ex2;
  logic signed [    AccW-1:0] dot_tree_ex2;
  logic        [    AccW-1:0] acc_prev_ex2;
  logic        [    AccW-1:0] dot_sum_ex2;
  logic        [    AccW-1:0] acc_q         [CHANNELS];
  logic        [CHANNELS-1:0] acc_mismatch;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes8; lane++) begin
      dot_prod8_ex2[lane] = lane_mask_ex2_q[lane] ? prod_ex2_q[lane*HalfW+:HalfW] : '0;
    end
    for (int unsigned lane = 0; lane < Lanes16; lane++) begin
      dot_prod16_ex2[lane] = lane_mask_ex2_q[lane*(HalfW/ByteW)] ? prod_ex2_q[lane*2*HalfW+:2*HalfW] : '0;
    end
  end

  assign dot_sum8_ex2 = ((Sum8W'(dot_prod8_ex2[0]) + Sum8W'(dot_prod8_ex2[1])) +
                         (Sum8W'(dot_prod8_ex2[2]) + Sum8W'(dot_prod8_ex2[3]))) +
      ((Sum8W'(dot_prod8_ex2[4]) + Sum8W'(dot_prod8_ex2[5])) +
       (Sum8W'(dot_prod8_ex2[6]) + Sum8W'(dot_prod8_ex2[7])));
  assign dot_sum16_ex2 = (Sum16W'(dot_prod16_ex2[0]) + Sum16W'(dot_prod16_ex2[1])) +
      (Sum16W'(dot_prod16_ex2[2]) + Sum16W'(dot_prod16_ex2[3]));
  assign dot_tree_ex2 = ew16_ex2_q ? AccW'(dot_sum16_ex2) : AccW'(dot_sum8_ex2);

  // AND-OR select from the registered one-hot: no decode or priority chain in
  // front of the 48-bit add, the stage's critical path.
  always_comb begin
    acc_prev_ex2 = '0;
    for (int unsigned chan_index = 0; chan_index < CHANNELS; chan_index++) begin
      acc_prev_ex2 = acc_prev_ex2 | (acc_q[chan_index] & {AccW{acc_sel_ex2_q[chan_index]}});
    end
  end

  assign dot_sum_ex2 = acc_prev_ex2 + dot_tree_ex2;

  for (genvar chan = 0; chan < CHANNELS; chan++) begin : gen_acc
    logic acc_en;
    assign acc_en = step_valid_ex2_q && (exe_ex2_q == EXE_DOT) && live_ex2 &&
        (chan_ex2_q == ChanW'(chan));
    iv_tmr_reg #(
        .WIDTH(AccW)
    ) u_acc (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .en_i      (acc_en),
        .d_i       (dot_sum_ex2),
        .q_o       (acc_q[chan]),
        .mismatch_o(acc_mismatch[chan])
    );
  end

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
    end
  end

  // Every TMR register of the unit: accumulators, poison bits, stage valids.
  assign tmr_mismatch_o = (|acc_mismatch) || col_poison_mismatch || step_valid_ex2_mismatch ||
      chan_poisoned_mismatch || enc_valid_mismatch;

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

  // Response and command fields this unit has no use for.
  logic unused_inputs;
  assign unused_inputs = ^{
      pool_dp_rsp_i.addr,
      pool_dp_rsp_i.codeword,
      pool_dp_rsp_i.corrected,
      pool_dp_rsp_i.syndrome,
      pool_dp_rsp_i.stale,
      info_ex1.tag,
      info_ex1.scalar[ScalarW-1:HalfW],
      info_ex1.vd_head,
      info_ex1.vs1_head,
      info_ex1.vs2_head,
      info_ex1.nsteps
  };

endmodule
