// Hsiao (39,32) decoder: syndrome, single-error correction in data or check
// bits, detection of every other non-zero syndrome. Combinational; the pin
// sequencer feeds it from the capture flops and registers its results.
module sram_edac_dec
  import sram_edac_pkg::*;
(
    input  logic [ CodeW-1:0] codeword_i,
    output logic [ DataW-1:0] data_o,
    output logic [ CodeW-1:0] codeword_o,
    output logic [CheckW-1:0] syndrome_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  logic [CheckW-1:0] recomputed;
  logic [CheckW-1:0] syndrome;
  logic [ CodeW-1:0] flip_mask;

  always_comb begin
    recomputed = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      if (codeword_i[bit_index]) begin
        recomputed = recomputed ^ SeHsiaoColumns[bit_index];
      end
    end
  end

  assign syndrome = recomputed ^ codeword_i[CodeW-1:DataW];

  // A syndrome equal to one column names the failed bit; every column has odd
  // weight, so a double error (even weight, non-zero) never matches one.
  always_comb begin
    flip_mask = '0;
    for (int unsigned bit_index = 0; bit_index < DataW; bit_index++) begin
      flip_mask[bit_index] = (syndrome == SeHsiaoColumns[bit_index]);
    end
    for (int unsigned check_index = 0; check_index < CheckW; check_index++) begin
      flip_mask[DataW+check_index] = (syndrome == CheckW'(1 << check_index));
    end
  end

  assign codeword_o = codeword_i ^ flip_mask;
  assign data_o = codeword_o[DataW-1:0];
  assign syndrome_o = syndrome;
  assign corrected_o = |flip_mask;
  assign uncorrectable_o = (syndrome != '0) && !(|flip_mask);

endmodule
