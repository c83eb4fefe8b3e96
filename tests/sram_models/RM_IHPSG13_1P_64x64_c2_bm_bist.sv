// Behavioural model of the IHP SG13G2 macro RM_IHPSG13_1P_64x64_c2_bm_bist:
// 64 words of 64 bits, bit mask, BIST port; storage in u_core.memory.
module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 5:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);

  iv_sram_model_core #(
      .WORDS(64),
      .WIDTH(64)
  ) u_core (
      .clk_i      (A_CLK),
      .men_i      (A_MEN),
      .wen_i      (A_WEN),
      .ren_i      (A_REN),
      .addr_i     (A_ADDR),
      .din_i      (A_DIN),
      .bm_i       (A_BM),
      .dly_i      (A_DLY),
      .bist_clk_i (A_BIST_CLK),
      .bist_en_i  (A_BIST_EN),
      .bist_men_i (A_BIST_MEN),
      .bist_wen_i (A_BIST_WEN),
      .bist_ren_i (A_BIST_REN),
      .bist_addr_i(A_BIST_ADDR),
      .bist_din_i (A_BIST_DIN),
      .bist_bm_i  (A_BIST_BM),
      .dout_o     (A_DOUT)
  );

endmodule
