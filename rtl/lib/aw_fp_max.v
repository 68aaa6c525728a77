// ============================================================================
// aw_fp_max.v : FP32 maximum, canonical NaN above every number
// ============================================================================

module aw_fp_max (
    a,
    b,
    result
);

  `include "aw_arith.vh"

  input wire [AW_FP32_W-1:0] a;
  input wire [AW_FP32_W-1:0] b;
  output wire [AW_FP32_W-1:0] result;

  // ---- Flush subnormals ------------------------------------------------------
  wire [AW_FP32_W-1:0] flushed_a = (~|a[AW_FP32_W-2:AW_FP32_FRAC_W]) ? {a[AW_FP32_W-1], {(AW_FP32_W - 1) {1'b0}}} : a;
  wire [AW_FP32_W-1:0] flushed_b = (~|b[AW_FP32_W-2:AW_FP32_FRAC_W]) ? {b[AW_FP32_W-1], {(AW_FP32_W - 1) {1'b0}}} : b;

  // ---- Compare as ordered integers -------------------------------------------
  // Negative values are inverted and positive values get the top bit set, so
  // an unsigned compare orders -inf < -0 < +0 < +inf < +NaN. The canonical
  // NaN 0x7FC00000 therefore wins. A NaN with its sign set would lose, but no
  // unit passes one on.
  wire [AW_FP32_W-1:0] key_a = flushed_a[AW_FP32_W-1] ? ~flushed_a : {1'b1, flushed_a[AW_FP32_W-2:0]};
  wire [AW_FP32_W-1:0] key_b = flushed_b[AW_FP32_W-1] ? ~flushed_b : {1'b1, flushed_b[AW_FP32_W-2:0]};

  assign result = (key_a >= key_b) ? flushed_a : flushed_b;

endmodule
