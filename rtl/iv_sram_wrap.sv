// Pool storage: one single-port SRAM macro for the 64 data bits and one for
// the 8 check bits of each codeword, side by side, picked by NREG.
// Whole-word writes only (bit masks all ones), BIST port disabled.
module iv_sram_wrap
  import iv_pkg::*;
#(
    parameter int unsigned NREG = 512
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                cs_i,
    input  logic                we_i,
    input  logic [RegAddrW-1:0] addr_i,
    input  logic [   CodeW-1:0] wdata_i,
    output logic [   CodeW-1:0] rdata_o
);

  localparam int unsigned MacroAddrW = $clog2(NREG);

  logic                  macro_enable;
  logic                  macro_write;
  logic                  macro_read;
  logic [MacroAddrW-1:0] macro_addr;
  logic [     DataW-1:0] macro_data_din;
  logic [    CheckW-1:0] macro_check_din;
  logic [     DataW-1:0] macro_data_dout;
  logic [    CheckW-1:0] macro_check_dout;
  logic                  unused_addr_high;

  // The macro stays deselected while reset is held, so requester state that
  // is not yet known cannot write the array.
  assign macro_enable = cs_i && rst_ni;
  assign macro_write = macro_enable && we_i;
  assign macro_read = macro_enable && !we_i;
  assign macro_addr = addr_i[MacroAddrW-1:0];
  assign macro_data_din = wdata_i[DataW-1:0];
  assign macro_check_din = wdata_i[CodeW-1:DataW];
  assign rdata_o = {macro_check_dout, macro_data_dout};

  // Register fields are 13 bits wide for every pool size; addresses are
  // checked against NREG before they reach the port.
  assign unused_addr_high = ^addr_i[RegAddrW-1:MacroAddrW];

  // The supported sizes share one block name so the macros keep the same
  // hierarchical path whatever the pool size.
  if (NREG == 512) begin : g_macro
    RM_IHPSG13_1P_512x64_c2_bm_bist u_data_macro (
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
    RM_IHPSG13_1P_512x8_c3_bm_bist u_check_macro (
        .A_CLK      (clk_i),
        .A_MEN      (macro_enable),
        .A_WEN      (macro_write),
        .A_REN      (macro_read),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_check_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_check_dout),
        .A_BM       ({CheckW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({CheckW{1'b0}}),
        .A_BIST_BM  ({CheckW{1'b0}})
    );
  end else if (NREG == 256) begin : g_macro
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
    RM_IHPSG13_1P_256x8_c3_bm_bist u_check_macro (
        .A_CLK      (clk_i),
        .A_MEN      (macro_enable),
        .A_WEN      (macro_write),
        .A_REN      (macro_read),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_check_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_check_dout),
        .A_BM       ({CheckW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({CheckW{1'b0}}),
        .A_BIST_BM  ({CheckW{1'b0}})
    );
  end else if (NREG == 1024) begin : g_macro
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_data_macro (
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
    RM_IHPSG13_1P_1024x8_c2_bm_bist u_check_macro (
        .A_CLK      (clk_i),
        .A_MEN      (macro_enable),
        .A_WEN      (macro_write),
        .A_REN      (macro_read),
        .A_ADDR     (macro_addr),
        .A_DIN      (macro_check_din),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_check_dout),
        .A_BM       ({CheckW{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MacroAddrW{1'b0}}),
        .A_BIST_DIN ({CheckW{1'b0}}),
        .A_BIST_BM  ({CheckW{1'b0}})
    );
  end else begin : g_unsupported
    $error("iv_sram_wrap: NREG must be 256, 512 or 1024");
  end

endmodule
