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
  wire [7:0] exponent_a = a[14:7];
  wire [7:0] exponent_b = b[14:7];
  wire zero_a = ~|exponent_a;
  wire zero_b = ~|exponent_b;
  wire inf_a = (&exponent_a) & ~|a[6:0];
  wire inf_b = (&exponent_b) & ~|b[6:0];
  wire nan_a = (&exponent_a) & (|a[6:0]);
  wire nan_b = (&exponent_b) & (|b[6:0]);
  wire sign = a[15] ^ b[15];

  // ---- Multiply --------------------------------------------------------------
  wire [15:0] mantissa_product = {1'b1, a[6:0]} * {1'b1, b[6:0]};
  wire carry = mantissa_product[15];
  wire [AW_FP32_FRAC_W-1:0] fraction = carry ? {mantissa_product[14:0], 8'd0} :
                                               {mantissa_product[13:0], 9'd0};

  // Biased exponent as a 10-bit two's complement value
  wire [9:0] exponent = {2'd0, exponent_a} + {2'd0, exponent_b} + {9'd0, carry} - 10'd127;
  wire overflow = ~exponent[9] & (exponent[8] | (&exponent[7:0]));
  wire underflow = exponent[9] | ~|exponent;

  // ---- Result ----------------------------------------------------------------
  always @(posedge clk) begin
    if (nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b)) product <= AW_FP32_QNAN;
    else if (inf_a | inf_b | overflow) product <= {sign, AW_FP32_POS_INF[30:0]};
    else if (zero_a | zero_b | underflow) product <= {sign, 31'd0};
    else product <= {sign, exponent[7:0], fraction};
  end

endmodule
