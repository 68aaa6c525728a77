// ============================================================================
// aw_fp_mul.v : pipelined FP32 multiplier, round to nearest even
// ============================================================================

module aw_fp_mul #(
    parameter SPLIT = 0
) (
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

  localparam SIGN_BIT = AW_FP32_W - 1;
  localparam EXP_LSB = AW_FP32_FRAC_W;
  localparam EXP_SUM_W = AW_FP32_EXP_W + 2;
  localparam [EXP_SUM_W-1:0] EXP_BIAS = {2'd0, AW_FP32_BIAS};
  localparam MANT_W = AW_FP32_FRAC_W + 1;
  localparam HALF_W = MANT_W / 2;
  localparam QUARTER_W = HALF_W / 2;
  localparam PART_W = MANT_W + HALF_W;
  localparam QUARTER_PART_W = MANT_W + QUARTER_W;
  localparam PIECE_W = HALF_W + QUARTER_W;
  // Exponent sum, sign and the three special cases
  localparam SIDE_W = EXP_SUM_W + 4;
  localparam PROD_W = 2 * MANT_W;

  // ==========================================================================
  // Stage 1 : unpack and partial products
  // ==========================================================================
  wire [ AW_FP32_EXP_W-1:0] exponent_a = a[EXP_LSB+:AW_FP32_EXP_W];
  wire [ AW_FP32_EXP_W-1:0] exponent_b = b[EXP_LSB+:AW_FP32_EXP_W];
  wire [AW_FP32_FRAC_W-1:0] fraction_a = a[AW_FP32_FRAC_W-1:0];
  wire [AW_FP32_FRAC_W-1:0] fraction_b = b[AW_FP32_FRAC_W-1:0];
  wire                      zero_a = ~|exponent_a;
  wire                      zero_b = ~|exponent_b;
  wire                      nan_a = (&exponent_a) & (|fraction_a);
  wire                      nan_b = (&exponent_b) & (|fraction_b);
  wire                      inf_a = (&exponent_a) & ~|fraction_a;
  wire                      inf_b = (&exponent_b) & ~|fraction_b;
  wire [        MANT_W-1:0] mantissa_a = {1'b1, fraction_a};
  wire [        MANT_W-1:0] mantissa_b = {1'b1, fraction_b};

  reg  [        PART_W-1:0] partial_low_s1;
  reg  [        PART_W-1:0] partial_high_s1;
  reg  [     EXP_SUM_W-1:0] exponent_s1;
  reg                       sign_s1;
  reg                       nan_s1;
  reg                       inf_s1;
  reg                       zero_s1;

  wire [     EXP_SUM_W-1:0] exponent_sum = {2'd0, exponent_a} + {2'd0, exponent_b} - EXP_BIAS;
  wire                      sign = a[SIGN_BIT] ^ b[SIGN_BIT];
  wire                      product_nan = nan_a | nan_b | (inf_a & zero_b) | (zero_a & inf_b);
  wire                      product_inf = inf_a | inf_b;
  wire                      product_zero = zero_a | zero_b;

  generate
    if (SPLIT != 0) begin : g_split
      // Stage 1 takes three cycles, so that no stage holds a carry chain
      // much over 24 bits: 1a forms eight 12 x 6 pieces, 1b joins the two
      // halves of a into four 24 x 6 quarters, 1c joins those in pairs.
      reg     [       PIECE_W-1:0] piece_s1a  [0:7];
      reg     [QUARTER_PART_W-1:0] quarter_s1b[0:3];
      reg     [        SIDE_W-1:0] side_s1a;
      reg     [        SIDE_W-1:0] side_s1b;

      integer                      quarter;

      always @(posedge clk) begin
        for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
          piece_s1a[2*quarter] <= mantissa_a[HALF_W-1:0] * mantissa_b[quarter*QUARTER_W+:QUARTER_W];
          piece_s1a[2*quarter+1] <= mantissa_a[MANT_W-1:HALF_W] *
              mantissa_b[quarter*QUARTER_W+:QUARTER_W];
        end
        side_s1a <= {exponent_sum, sign, product_nan, product_inf, product_zero};
      end

      always @(posedge clk) begin
        for (quarter = 0; quarter < 4; quarter = quarter + 1) begin
          quarter_s1b[quarter] <= {{HALF_W{1'b0}}, piece_s1a[2*quarter]} +
              {piece_s1a[2*quarter+1], {HALF_W{1'b0}}};
        end
        side_s1b <= side_s1a;
      end

      always @(posedge clk) begin
        partial_low_s1 <= {{QUARTER_W{1'b0}}, quarter_s1b[0]} + {quarter_s1b[1], {QUARTER_W{1'b0}}};
        partial_high_s1 <= {{QUARTER_W{1'b0}}, quarter_s1b[2]} +
            {quarter_s1b[3], {QUARTER_W{1'b0}}};
        {exponent_s1, sign_s1, nan_s1, inf_s1, zero_s1} <= side_s1b;
      end
    end else begin : g_whole
      // The 24 x 24 product is split into two 24 x 12 halves, summed in stage 2
      always @(posedge clk) begin
        partial_low_s1  <= mantissa_a * mantissa_b[HALF_W-1:0];
        partial_high_s1 <= mantissa_a * mantissa_b[MANT_W-1:HALF_W];
        exponent_s1     <= exponent_sum;
        sign_s1         <= sign;
        nan_s1          <= product_nan;
        inf_s1          <= product_inf;
        zero_s1         <= product_zero;
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 2 : sum the halves
  // ==========================================================================
  reg [   PROD_W-1:0] product_s2;
  reg [EXP_SUM_W-1:0] exponent_s2;
  reg                 sign_s2;
  reg                 nan_s2;
  reg                 inf_s2;
  reg                 zero_s2;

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
  // Both normalizations are rounded side by side and the product's top bit
  // only selects between them at the end, because it arrives from a wide
  // fan-out. The exponent is likewise formed for each possible increment.
  wire              carry = product_s2[PROD_W-1];

  wire [MANT_W-1:0] mantissa_high = product_s2[PROD_W-1:MANT_W];
  wire              guard_high = product_s2[MANT_W-1];
  wire              sticky_high = |product_s2[MANT_W-2:0];
  wire              round_high = guard_high & (sticky_high | mantissa_high[0]);
  wire [  MANT_W:0] rounded_high = {1'b0, mantissa_high} + {{MANT_W{1'b0}}, round_high};

  wire [MANT_W-1:0] mantissa_low = product_s2[PROD_W-2:MANT_W-1];
  wire              guard_low = product_s2[MANT_W-2];
  wire              sticky_low = |product_s2[MANT_W-3:0];
  wire              round_low = guard_low & (sticky_low | mantissa_low[0]);
  wire [  MANT_W:0] rounded_low = {1'b0, mantissa_low} + {{MANT_W{1'b0}}, round_low};

  // Subnormal results are detected after rounding, on the biased exponent
  function overflow_of;
    input [EXP_SUM_W-1:0] value;
    begin
      overflow_of = ~value[EXP_SUM_W-1] & (value[AW_FP32_EXP_W] | (&value[AW_FP32_EXP_W-1:0]));
    end
  endfunction

  function underflow_of;
    input [EXP_SUM_W-1:0] value;
    begin
      underflow_of = value[EXP_SUM_W-1] | ~|value;
    end
  endfunction

  wire [EXP_SUM_W-1:0] exponent_plus1 = exponent_s2 + {{(EXP_SUM_W - 1) {1'b0}}, 1'b1};
  wire [EXP_SUM_W-1:0] exponent_plus2 = exponent_s2 + {{(EXP_SUM_W - 2) {1'b0}}, 2'd2};
  wire [AW_FP32_EXP_W-1:0] exponent_high = rounded_high[MANT_W] ?
      exponent_plus2[AW_FP32_EXP_W-1:0] : exponent_plus1[AW_FP32_EXP_W-1:0];
  wire [AW_FP32_EXP_W-1:0] exponent_low = rounded_low[MANT_W] ?
      exponent_plus1[AW_FP32_EXP_W-1:0] : exponent_s2[AW_FP32_EXP_W-1:0];
  wire overflow_high = rounded_high[MANT_W] ? overflow_of(
      exponent_plus2
  ) : overflow_of(
      exponent_plus1
  );
  wire overflow_low = rounded_low[MANT_W] ? overflow_of(exponent_plus1) : overflow_of(exponent_s2);
  wire underflow_high = rounded_high[MANT_W] ? underflow_of(
      exponent_plus2
  ) : underflow_of(
      exponent_plus1
  );
  wire underflow_low = rounded_low[MANT_W] ? underflow_of(
      exponent_plus1
  ) : underflow_of(
      exponent_s2
  );

  wire [AW_FP32_FRAC_W-1:0] fraction = carry ? rounded_high[AW_FP32_FRAC_W-1:0] :
      rounded_low[AW_FP32_FRAC_W-1:0];
  wire [AW_FP32_EXP_W-1:0] exponent = carry ? exponent_high : exponent_low;
  wire overflow = carry ? overflow_high : overflow_low;
  wire underflow = carry ? underflow_high : underflow_low;

  always @(posedge clk) begin
    if (nan_s2) product <= AW_FP32_QNAN;
    else if (inf_s2 | (overflow & ~zero_s2)) product <= {sign_s2, AW_FP32_POS_INF[SIGN_BIT-1:0]};
    else if (zero_s2 | underflow) product <= {sign_s2, {(AW_FP32_W - 1) {1'b0}}};
    else product <= {sign_s2, exponent, fraction};
  end

endmodule
