// Hsiao (39,32) encoder: check bit j is the parity of the data bits whose
// parity-check column has bit j set (columns from sram_edac_pkg).
module sram_edac_enc
  import sram_edac_pkg::*;
(
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] codeword_o
);

  logic [CheckW-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (data_i[bit_index]) begin
        check = check ^ SeHsiaoColumns[bit_index];
      end
    end
  end

  assign codeword_o = {check, data_i};

endmodule
