// ============================================================================
// aw_fp_mul.v : pipelined FP32 multiplier, round to nearest even
// ============================================================================

module aw_fp_mul (
    clk,
    a,
    b,
    product
);

  `include "aw_arith.vh"

  input wire clk;
  input wire [AW_FP32_W-1:0] a;
  input wire [AW_FP32_W-1:0] b;
  output reg [AW_FP32_W-1:0] product;

  localparam MANT_W = AW_FP32_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam PART_W = MANT_W + HALF_W;
  localparam PROD_W = 2 * MANT_W;

  // ==========================================================================
  // Stage 1 : unpack and partial products
  // ==========================================================================
  wire [AW_FP32_EXP_W-1:0] exponent_a = a[30:23];
  wire [AW_FP32_EXP_W-1:0] exponent_b = b[30:23];
  wire                     zero_a = ~|exponent_a;
  wire                     zero_b = ~|exponent_b;
  wire                     nan_a = (&exponent_a) & (|a[22:0]);
  wire                     nan_b = (&exponent_b) & (|b[22:0]);
  wire                     inf_a = (&exponent_a) & ~|a[22:0];
  wire                     inf_b = (&exponent_b) & ~|b[22:0];
  wire [       MANT_W-1:0] mantissa_a = {1'b1, a[22:0]};
  wire [       MANT_W-1:0] mantissa_b = {1'b1, b[22:0]};

  // The 24 x 24 product is split into two 24 x 12 halves, summed in stage 2
  wire [       PART_W-1:0] partial_low = mantissa_a * mantissa_b[HALF_W-1:0];
  wire [       PART_W-1:0] partial_high = mantissa_a * mantissa_b[MANT_W-1:HALF_W];

  reg  [       PART_W-1:0] partial_low_s1;
  reg  [       PART_W-1:0] partial_high_s1;
  reg  [              9:0] exponent_s1;
  reg                      sign_s1;
  reg                      nan_s1;
  reg                      inf_s1;
  reg                      zero_s1;

  always @(posedge clk) begin
    partial_low_s1  <= partial_low;
    partial_high_s1 <= partial_high;
    exponent_s1     <= {2'd0, exponent_a} + {2'd0, exponent_b} - 10'd127;
    sign_s1         <= a[31] ^ b[31];
    nan_s1          <= nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b);
    inf_s1          <= inf_a | inf_b;
    zero_s1         <= zero_a | zero_b;
  end

  // ==========================================================================
  // Stage 2 : sum the halves
  // ==========================================================================
  reg [PROD_W-1:0] product_s2;
  reg [       9:0] exponent_s2;
  reg              sign_s2;
  reg              nan_s2;
  reg              inf_s2;
  reg              zero_s2;

  always @(posedge clk) begin
    product_s2  <= {partial_high_s1, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, partial_low_s1};
    exponent_s2 <= exponent_s1;
    sign_s2     <= sign_s1;
    nan_s2      <= nan_s1;
    inf_s2      <= inf_s1;
    zero_s2     <= zero_s1;
  end

  // ==========================================================================
  // Stage 3 : normalize, round and pack
  // ==========================================================================
  wire              carry = product_s2[PROD_W-1];
  wire [MANT_W-1:0] mantissa = carry ? product_s2[PROD_W-1:MANT_W] : product_s2[PROD_W-2:MANT_W-1];
  wire              guard = carry ? product_s2[MANT_W-1] : product_s2[MANT_W-2];
  wire              sticky = carry ? (|product_s2[MANT_W-2:0]) : (|product_s2[MANT_W-3:0]);
  wire              round_up = guard & (sticky | mantissa[0]);
  wire [  MANT_W:0] rounded = {1'b0, mantissa} + {{MANT_W{1'b0}}, round_up};

  // Subnormal results are detected after rounding, on the biased exponent
  wire [       9:0] exponent = exponent_s2 + {9'd0, carry} + {9'd0, rounded[MANT_W]};
  wire              overflow = ~exponent[9] & (exponent[8] | (&exponent[7:0]));
  wire              underflow = exponent[9] | ~|exponent;

  always @(posedge clk) begin
    if (nan_s2) product <= AW_FP32_QNAN;
    else if (inf_s2 | (overflow & ~zero_s2)) product <= {sign_s2, AW_FP32_POS_INF[30:0]};
    else if (zero_s2 | underflow) product <= {sign_s2, 31'd0};
    else product <= {sign_s2, exponent[7:0], rounded[AW_FP32_FRAC_W-1:0]};
  end

endmodule
