// ============================================================================
// aw_fp_bf16_mul.v : exact BF16 product into FP32
// ============================================================================

module aw_fp_bf16_mul #(
    parameter SPLIT = 0
) (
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

  // Sign, mantissa product, exponent sum and the three special cases
  localparam RAW_W = 1 + PRODUCT_W + BIASED_W + 3;

  wire [AW_FP32_EXP_W-1:0] exponent_a = a[AW_BF16_FRAC_W+:AW_FP32_EXP_W];
  wire [AW_FP32_EXP_W-1:0] exponent_b = b[AW_BF16_FRAC_W+:AW_FP32_EXP_W];
  wire zero_a = ~|exponent_a;
  wire zero_b = ~|exponent_b;
  wire inf_a = (&exponent_a) & ~|a[AW_BF16_FRAC_W-1:0];
  wire inf_b = (&exponent_b) & ~|b[AW_BF16_FRAC_W-1:0];
  wire nan_a = (&exponent_a) & (|a[AW_BF16_FRAC_W-1:0]);
  wire nan_b = (&exponent_b) & (|b[AW_BF16_FRAC_W-1:0]);

  // ---- Multiply --------------------------------------------------------------
  // The exponent sum leaves out the carry of the mantissa product, which is
  // added after the optional register.
  wire [PRODUCT_W-1:0] mantissa_product = {1'b1, a[AW_BF16_FRAC_W-1:0]} * {1'b1, b[AW_BF16_FRAC_W-1:0]};
  wire [BIASED_W-1:0] exponent_sum = {2'd0, exponent_a} + {2'd0, exponent_b} - {2'd0, AW_FP32_BIAS};

  wire [RAW_W-1:0] raw = {
    a[BF_SIGN] ^ b[BF_SIGN],
    mantissa_product,
    exponent_sum,
    nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b),
    inf_a | inf_b,
    zero_a | zero_b
  };

  // ---- Product register, split only ------------------------------------------
  // SPLIT registers the mantissa product ahead of the normalization, so the
  // multiplier array and the exponent adjust each get a cycle of their own.
  wire [RAW_W-1:0] raw_s1;

  generate
    if (SPLIT != 0) begin : g_raw_reg
      reg [RAW_W-1:0] raw_q;
      always @(posedge clk) begin
        raw_q <= raw;
      end
      assign raw_s1 = raw_q;
    end else begin : g_raw_wire
      assign raw_s1 = raw;
    end
  endgenerate

  wire sign_s1;
  wire [PRODUCT_W-1:0] mantissa_s1;
  wire [BIASED_W-1:0] exponent_sum_s1;
  wire nan_s1;
  wire inf_s1;
  wire zero_s1;

  assign {sign_s1, mantissa_s1, exponent_sum_s1, nan_s1, inf_s1, zero_s1} = raw_s1;

  // ---- Normalize -------------------------------------------------------------
  wire carry = mantissa_s1[PRODUCT_W-1];
  wire [AW_FP32_FRAC_W-1:0] fraction = carry ?
      {mantissa_s1[PRODUCT_W-2:0], {(AW_FP32_FRAC_W - PRODUCT_W + 1) {1'b0}}} :
      {mantissa_s1[PRODUCT_W-3:0], {(AW_FP32_FRAC_W - PRODUCT_W + 2) {1'b0}}};

  // Biased exponent as a 10-bit two's complement value
  wire [BIASED_W-1:0] exponent = exponent_sum_s1 + {{(BIASED_W - 1) {1'b0}}, carry};
  wire overflow = ~exponent[BIASED_W-1] & (exponent[AW_FP32_EXP_W] | (&exponent[AW_FP32_EXP_W-1:0]));
  wire underflow = exponent[BIASED_W-1] | ~|exponent;

  // ---- Result ----------------------------------------------------------------
  always @(posedge clk) begin
    if (nan_s1) product <= AW_FP32_QNAN;
    else if (inf_s1 | overflow) product <= {sign_s1, AW_FP32_POS_INF[AW_FP32_W-2:0]};
    else if (zero_s1 | underflow) product <= {sign_s1, {(AW_FP32_W - 1) {1'b0}}};
    else product <= {sign_s1, exponent[AW_FP32_EXP_W-1:0], fraction};
  end

endmodule
