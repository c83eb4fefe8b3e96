// Command store storage: one single-port SRAM macro for the 64 data bits of
// each codeword and a flop array for its 8 check bits, picked by WORDS.
// Whole-word writes only (bit masks all ones), BIST port disabled.
module iv_store_sram_wrap
  import iv_pkg::*;
#(
    parameter  int unsigned WORDS = 48,
    localparam int unsigned AddrW = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             cs_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [CodeW-1:0] wdata_i,
    output logic [CodeW-1:0] rdata_o
);

  // Check bits of up to 4,096 bits stay in flops: no check-bit macro is
  // smaller than 256 words.
  localparam int unsigned CheckArrayBits = WORDS * CheckW;

  if (CheckArrayBits > 4096) begin : gen_bad_check_array
    $error("iv_store_sram_wrap: the check bits exceed 4,096 flops");
  end

  logic macro_enable;
  logic macro_write;
  logic macro_read;
  logic [DataW-1:0] macro_data_din;
  logic [DataW-1:0] macro_data_dout;

  // The macro stays deselected while reset is held, so requester state that
  // is not yet known cannot write the array.
  assign macro_enable = cs_i && rst_ni;
  assign macro_write = macro_enable && we_i;
  assign macro_read = macro_enable && !we_i;
  assign macro_data_din = wdata_i[DataW-1:0];

  // ---------------------------------------------------------------------------
  // Check bits: flop array with a registered read, like the macro's port
  // ---------------------------------------------------------------------------
  logic [CheckW-1:0] check_mem_q  [WORDS];
  logic [CheckW-1:0] check_dout_q;

  always_ff @(posedge clk_i) begin
    if (macro_write) begin
      check_mem_q[addr_i] <= wdata_i[CodeW-1:DataW];
    end
  end

  // Held until the next read, as the macro's output is.
  always_ff @(posedge clk_i) begin
    if (macro_read) begin
      check_dout_q <= check_mem_q[addr_i];
    end
  end

  assign rdata_o = {check_dout_q, macro_data_dout};

  // ---------------------------------------------------------------------------
  // Data macro
  // ---------------------------------------------------------------------------
  // The supported sizes share one block name so the macro keeps the same
  // hierarchical path whatever the store size.
  if (WORDS <= 64) begin : g_macro
    localparam int unsigned MacroAddrW = 6;
    logic [MacroAddrW-1:0] macro_addr;

    assign macro_addr = MacroAddrW'(addr_i);

    RM_IHPSG13_1P_64x64_c2_bm_bist u_data_macro (
        .A_CLK      (clk_i),
        .A_MEN      (macro_enable),
        .A_WEN      (macro_write),
        .A_REN      (macro_read),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_data_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_data_dout),
        .A_BM       ({DataW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({DataW{1'b0}}),
        .A_BIST_BM  ({DataW{1'b0}})
    );
  end else if (WORDS <= 256) begin : g_macro
    localparam int unsigned MacroAddrW = 8;
    logic [MacroAddrW-1:0] macro_addr;

    assign macro_addr = MacroAddrW'(addr_i);

    RM_IHPSG13_1P_256x64_c2_bm_bist u_data_macro (
        .A_CLK      (clk_i),
        .A_MEN      (macro_enable),
        .A_WEN      (macro_write),
        .A_REN      (macro_read),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_data_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_data_dout),
        .A_BM       ({DataW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({DataW{1'b0}}),
        .A_BIST_BM  ({DataW{1'b0}})
    );
  end else begin : g_unsupported
    $error("iv_store_sram_wrap: WORDS must be 256 or fewer");
  end

endmodule
