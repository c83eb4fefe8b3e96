// SIMD signed multiplier: one array of four 16x16 lanes, each built from four
// 9x9 partial products, serving four int16 or eight int8 products.
module iv_simd_mul
  import iv_pkg::*;
(
    input  logic               ew16_i,
    input  logic [  DataW-1:0] lhs_i,
    input  logic [  DataW-1:0] rhs_i,
    // int16: lane j product at [32j +: 32]; int8: element i product at [16i +: 16]
    output logic [2*DataW-1:0] prod_o
);

  localparam int unsigned HalfW = 16;  // one 16x16 lane of the array
  localparam int unsigned ByteW = 8;
  localparam int unsigned MulLanes = DataW / HalfW;
  localparam int unsigned CrossW = 2 * HalfW - ByteW;  // cross terms enter at 2^8

  for (genvar lane = 0; lane < MulLanes; lane++) begin : gen_lane
    logic        [ ByteW-1:0] lhs_lo;
    logic        [ ByteW-1:0] lhs_hi;
    logic        [ ByteW-1:0] rhs_lo;
    logic        [ ByteW-1:0] rhs_hi;
    logic signed [   ByteW:0] lhs_lo_ext;
    logic signed [   ByteW:0] rhs_lo_ext;
    logic signed [   ByteW:0] lhs_hi_ext;
    logic signed [   ByteW:0] rhs_hi_ext;
    logic signed [   ByteW:0] lhs_lo_cross;
    logic signed [   ByteW:0] rhs_lo_cross;
    logic        [ HalfW-1:0] prod_lo_lo;
    logic        [ HalfW-1:0] prod_hi_hi;
    logic signed [CrossW-1:0] prod_hi_lo;
    logic signed [CrossW-1:0] prod_lo_hi;
    logic        [CrossW-1:0] cross_sum;

    assign lhs_lo = lhs_i[lane*HalfW+:ByteW];
    assign lhs_hi = lhs_i[lane*HalfW+ByteW+:ByteW];
    assign rhs_lo = rhs_i[lane*HalfW+:ByteW];
    assign rhs_hi = rhs_i[lane*HalfW+ByteW+:ByteW];

    // The low byte is the unsigned low half of an int16 element, or a signed
    // int8 element of its own.
    assign lhs_lo_ext = {!ew16_i && lhs_lo[ByteW-1], lhs_lo};
    assign rhs_lo_ext = {!ew16_i && rhs_lo[ByteW-1], rhs_lo};
    assign lhs_hi_ext = {lhs_hi[ByteW-1], lhs_hi};
    assign rhs_hi_ext = {rhs_hi[ByteW-1], rhs_hi};

    // Cross partial products exist only in int16 mode: masking one operand
    // of each keeps the two int8 products of the lane apart.
    assign lhs_lo_cross = {1'b0, lhs_lo & {ByteW{ew16_i}}};
    assign rhs_lo_cross = {1'b0, rhs_lo & {ByteW{ew16_i}}};

    // Both fit in 16 bits: an int8 product, or the unsigned low-byte product
    // of an int16 element (at most 255 x 255).
    assign prod_lo_lo = lhs_lo_ext * rhs_lo_ext;
    assign prod_hi_hi = lhs_hi_ext * rhs_hi_ext;
    assign prod_hi_lo = lhs_hi_ext * rhs_lo_cross;
    assign prod_lo_hi = lhs_lo_cross * rhs_hi_ext;

    assign cross_sum = prod_hi_lo + prod_lo_hi;

    // int16: hh * 2^16 + (hl + lh) * 2^8 + ll, modulo 2^32 (the exact product
    // fits); the unsigned ll is below 2^16. int8: the cross sum is zero and
    // the two 16-bit products sit side by side.
    assign prod_o[lane*2*HalfW+:2*HalfW] = {prod_hi_hi[HalfW-1:0], prod_lo_lo[HalfW-1:0]} +
        {cross_sum, {ByteW{1'b0}}};
  end

endmodule
