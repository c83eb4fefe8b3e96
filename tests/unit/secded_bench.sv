// SECDED unit-test top: the Hsiao encoder and decoder side by side, each with
// its own inputs, so a test can corrupt any codeword before decoding it.
module secded_bench
  import iv_pkg::*;
(
    input  logic [ DataW-1:0] enc_data_i,
    output logic [ CodeW-1:0] enc_codeword_o,
    input  logic [ CodeW-1:0] dec_codeword_i,
    output logic [ DataW-1:0] dec_data_o,
    output logic [ CodeW-1:0] dec_codeword_o,
    output logic [CheckW-1:0] dec_syndrome_o,
    output logic              dec_corrected_o,
    output logic              dec_uncorrectable_o
);

  iv_secded_enc u_enc (
      .data_i    (enc_data_i),
      .codeword_o(enc_codeword_o)
  );

  iv_secded_dec u_dec (
      .codeword_i     (dec_codeword_i),
      .data_o         (dec_data_o),
      .codeword_o     (dec_codeword_o),
      .syndrome_o     (dec_syndrome_o),
      .corrected_o    (dec_corrected_o),
      .uncorrectable_o(dec_uncorrectable_o)
  );

endmodule
