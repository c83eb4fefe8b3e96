// Hsiao (72,64) encoder: check bit j is the parity of the data bits whose
// parity-check column has bit j set (columns from iv_pkg::HsiaoColumns).
module iv_secded_enc
  import iv_pkg::*;
(
    input  logic [DataW-1:0] data_i,
    output logic [CodeW-1:0] codeword_o
);

  logic [CheckW-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (data_i[bit_index]) begin
        check = check ^ HsiaoColumns[bit_index];
      end
    end
  end

  assign codeword_o = {check, data_i};

endmodule
