// ============================================================================
// aw_fp_bf16_mul.v : exact BF16 product into FP32
// ============================================================================

module aw_fp_bf16_mul (
    clk,
    a,
    b,
    product
);

  `include "aw_arith.vh"

  input wire clk;
  input wire [AW_BF16_W-1:0] a;
  input wire [AW_BF16_W-1:0] b;
  output reg [AW_FP32_W-1:0] product;

  // ---- Unpack ----------------------------------------------------------------
  localparam BF_SIGN = AW_BF16_W - 1;
  localparam PRODUCT_W = 2 * (AW_BF16_FRAC_W + 1);
  localparam BIASED_W = AW_FP32_EXP_W + 2;

  wire [AW_FP32_EXP_W-1:0] exponent_a = a[AW_BF16_FRAC_W+:AW_FP32_EXP_W];
  wire [AW_FP32_EXP_W-1:0] exponent_b = b[AW_BF16_FRAC_W+:AW_FP32_EXP_W];
  wire zero_a = ~|exponent_a;
  wire zero_b = ~|exponent_b;
  wire inf_a = (&exponent_a) & ~|a[AW_BF16_FRAC_W-1:0];
  wire inf_b = (&exponent_b) & ~|b[AW_BF16_FRAC_W-1:0];
  wire nan_a = (&exponent_a) & (|a[AW_BF16_FRAC_W-1:0]);
  wire nan_b = (&exponent_b) & (|b[AW_BF16_FRAC_W-1:0]);
  wire sign = a[BF_SIGN] ^ b[BF_SIGN];

  // ---- Multiply --------------------------------------------------------------
  wire [PRODUCT_W-1:0] mantissa_product = {1'b1, a[AW_BF16_FRAC_W-1:0]} * {1'b1, b[AW_BF16_FRAC_W-1:0]};
  wire carry = mantissa_product[PRODUCT_W-1];
  wire [AW_FP32_FRAC_W-1:0] fraction = carry ?
      {mantissa_product[PRODUCT_W-2:0], {(AW_FP32_FRAC_W - PRODUCT_W + 1) {1'b0}}} :
      {mantissa_product[PRODUCT_W-3:0], {(AW_FP32_FRAC_W - PRODUCT_W + 2) {1'b0}}};

  // Biased exponent as a 10-bit two's complement value
  wire [BIASED_W-1:0] exponent = {2'd0, exponent_a} + {2'd0, exponent_b} + {{(BIASED_W - 1) {1'b0}}, carry} -
      {2'd0, AW_FP32_BIAS};
  wire overflow = ~exponent[BIASED_W-1] & (exponent[AW_FP32_EXP_W] | (&exponent[AW_FP32_EXP_W-1:0]));
  wire underflow = exponent[BIASED_W-1] | ~|exponent;

  // ---- Result ----------------------------------------------------------------
  always @(posedge clk) begin
    if (nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b)) product <= AW_FP32_QNAN;
    else if (inf_a | inf_b | overflow) product <= {sign, AW_FP32_POS_INF[AW_FP32_W-2:0]};
    else if (zero_a | zero_b | underflow) product <= {sign, {(AW_FP32_W - 1) {1'b0}}};
    else product <= {sign, exponent[AW_FP32_EXP_W-1:0], fraction};
  end

endmodule
