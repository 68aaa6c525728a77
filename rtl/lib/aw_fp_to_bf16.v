// ============================================================================
// aw_fp_to_bf16.v : FP32 to BF16 rounding, nearest even
// ============================================================================

module aw_fp_to_bf16 (
    value,
    result
);

  `include "aw_arith.vh"

  input wire [AW_FP32_W-1:0] value;
  output wire [AW_BF16_W-1:0] result;

  // Fraction bits dropped by the rounding, the highest of them the guard bit
  localparam DROP_W = AW_FP32_FRAC_W - AW_BF16_FRAC_W;

  // ---- Unpack ----------------------------------------------------------------
  wire sign = value[AW_FP32_W-1];
  wire [AW_FP32_EXP_W-1:0] exponent = value[AW_FP32_W-2:AW_FP32_FRAC_W];
  wire [AW_FP32_FRAC_W-1:0] fraction = value[AW_FP32_FRAC_W-1:0];
  wire is_zero = ~|exponent;
  wire is_nan = (&exponent) & (|fraction);

  // ---- Round -----------------------------------------------------------------
  // A carry out of the fraction moves into the exponent, and 7F7F rounds up to
  // infinity as it must.
  wire round_up = fraction[DROP_W-1] & ((|fraction[DROP_W-2:0]) | fraction[DROP_W]);
  wire [AW_BF16_W-2:0] magnitude = value[AW_FP32_W-2:AW_BF16_W] +
      {{(AW_BF16_W - 2) {1'b0}}, round_up};

  assign result = is_nan ? AW_BF16_QNAN :
      is_zero ? {sign, {(AW_BF16_W - 1) {1'b0}}} : {sign, magnitude};

endmodule
