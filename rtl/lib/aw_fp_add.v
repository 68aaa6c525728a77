// ============================================================================
// aw_fp_add.v : pipelined FP32 adder, round to nearest even
// ============================================================================

module aw_fp_add #(
    parameter SPLIT = 0
) (
    clk,
    a,
    b,
    sum
);

  `include "aw_arith.vh"

  input wire clk;
  input wire [AW_FP32_W-1:0] a;
  input wire [AW_FP32_W-1:0] b;
  output reg [AW_FP32_W-1:0] sum;

  // Mantissa plus guard, round and sticky bits
  localparam MANT_W = AW_FP32_FRAC_W + 1;
  localparam GRS_W = 3;
  localparam SUM_W = MANT_W + GRS_W;
  localparam SIGN_BIT = AW_FP32_W - 1;
  localparam EXP_LSB = AW_FP32_FRAC_W;
  localparam EXP_SUM_W = AW_FP32_EXP_W + 2;
  localparam SHIFT_W = 5;
  localparam LEAD_W = 5;

  // Special-case flags: NaN, infinity, sign of infinity, sign of exact zero
  localparam SPECIAL_W = 4;

  // Fields held at each optional stage boundary
  localparam COMPARE_W = 1 + 2 * SIGN_BIT + 2 * SHIFT_W + 3 + SPECIAL_W;
  localparam ORDER_W = AW_FP32_EXP_W + 2 * MANT_W + SHIFT_W + 2 + SPECIAL_W;
  localparam ALIGN_W = AW_FP32_EXP_W + MANT_W + SUM_W + 2 + SPECIAL_W;

  // ==========================================================================
  // Stage 1 : unpack and compare magnitudes
  // ==========================================================================
  wire [AW_FP32_EXP_W-1:0] exponent_a = a[EXP_LSB+:AW_FP32_EXP_W];
  wire [AW_FP32_EXP_W-1:0] exponent_b = b[EXP_LSB+:AW_FP32_EXP_W];
  wire [AW_FP32_FRAC_W-1:0] fraction_a = a[AW_FP32_FRAC_W-1:0];
  wire [AW_FP32_FRAC_W-1:0] fraction_b = b[AW_FP32_FRAC_W-1:0];
  wire zero_a = ~|exponent_a;
  wire zero_b = ~|exponent_b;
  wire nan_a = (&exponent_a) & (|fraction_a);
  wire nan_b = (&exponent_b) & (|fraction_b);
  wire inf_a = (&exponent_a) & ~|fraction_a;
  wire inf_b = (&exponent_b) & ~|fraction_b;
  wire subtract = a[SIGN_BIT] ^ b[SIGN_BIT];

  wire [SIGN_BIT-1:0] magnitude_a = zero_a ? {SIGN_BIT{1'b0}} : a[SIGN_BIT-1:0];
  wire [SIGN_BIT-1:0] magnitude_b = zero_b ? {SIGN_BIT{1'b0}} : b[SIGN_BIT-1:0];
  wire a_larger = magnitude_a >= magnitude_b;

  // Both exponent gaps are formed beside the magnitude compare, which only
  // selects one, to keep the subtraction off the compare's path. A zero
  // operand already has a zero exponent field.
  wire [AW_FP32_EXP_W-1:0] gap_a_over_b = exponent_a - exponent_b;
  wire [AW_FP32_EXP_W-1:0] gap_b_over_a = exponent_b - exponent_a;
  wire [SHIFT_W-1:0] shift_a_over_b = (|gap_a_over_b[AW_FP32_EXP_W-1:SHIFT_W]) ? {SHIFT_W{1'b1}} :
      gap_a_over_b[SHIFT_W-1:0];
  wire [SHIFT_W-1:0] shift_b_over_a = (|gap_b_over_a[AW_FP32_EXP_W-1:SHIFT_W]) ? {SHIFT_W{1'b1}} :
      gap_b_over_a[SHIFT_W-1:0];

  // An exact zero is +0 unless both operands are -0
  wire [SPECIAL_W-1:0] special = {
    nan_a | nan_b | (inf_a & inf_b & subtract),
    inf_a | inf_b,
    inf_a ? a[SIGN_BIT] : b[SIGN_BIT],
    a[SIGN_BIT] & b[SIGN_BIT]
  };

  wire [COMPARE_W-1:0] compare = {
    a_larger,
    magnitude_a,
    magnitude_b,
    shift_a_over_b,
    shift_b_over_a,
    a[SIGN_BIT],
    b[SIGN_BIT],
    subtract,
    special
  };

  // ---- Compare register, split only ----
  // SPLIT moves the stage 1 register ahead of the operand swap and adds one
  // after the alignment, so the compare, the shift and the add each get a
  // cycle of their own.
  wire [COMPARE_W-1:0] compare_s1a;

  generate
    if (SPLIT != 0) begin : g_compare_reg
      reg [COMPARE_W-1:0] compare_q;
      always @(posedge clk) begin
        compare_q <= compare;
      end
      assign compare_s1a = compare_q;
    end else begin : g_compare_wire
      assign compare_s1a = compare;
    end
  endgenerate

  // ---- Order by magnitude ----
  wire a_larger_s1a;
  wire [SIGN_BIT-1:0] magnitude_a_s1a;
  wire [SIGN_BIT-1:0] magnitude_b_s1a;
  wire [SHIFT_W-1:0] shift_a_over_b_s1a;
  wire [SHIFT_W-1:0] shift_b_over_a_s1a;
  wire sign_a_s1a;
  wire sign_b_s1a;
  wire subtract_s1a;
  wire [SPECIAL_W-1:0] special_s1a;

  assign {a_larger_s1a, magnitude_a_s1a, magnitude_b_s1a, shift_a_over_b_s1a, shift_b_over_a_s1a,
          sign_a_s1a, sign_b_s1a, subtract_s1a, special_s1a} = compare_s1a;

  wire [SIGN_BIT-1:0] larger = a_larger_s1a ? magnitude_a_s1a : magnitude_b_s1a;
  wire [SIGN_BIT-1:0] smaller = a_larger_s1a ? magnitude_b_s1a : magnitude_a_s1a;

  wire [ORDER_W-1:0] order = {
    larger[EXP_LSB+:AW_FP32_EXP_W],
    |larger[EXP_LSB+:AW_FP32_EXP_W],
    larger[AW_FP32_FRAC_W-1:0],
    |smaller[EXP_LSB+:AW_FP32_EXP_W],
    smaller[AW_FP32_FRAC_W-1:0],
    a_larger_s1a ? shift_a_over_b_s1a : shift_b_over_a_s1a,
    a_larger_s1a ? sign_a_s1a : sign_b_s1a,
    subtract_s1a,
    special_s1a
  };

  // ---- Stage 1 register, whole adder only ----
  // The split adder aligns in the cycle after the compare instead.
  wire [ORDER_W-1:0] order_s1;

  generate
    if (SPLIT != 0) begin : g_order_wire
      assign order_s1 = order;
    end else begin : g_order_reg
      reg [ORDER_W-1:0] order_q;
      always @(posedge clk) begin
        order_q <= order;
      end
      assign order_s1 = order_q;
    end
  endgenerate

  wire [AW_FP32_EXP_W-1:0] exponent_s1;
  wire [MANT_W-1:0] larger_s1;
  wire [MANT_W-1:0] smaller_s1;
  wire [SHIFT_W-1:0] shift_s1;
  wire sign_s1;
  wire subtract_s1;
  wire [SPECIAL_W-1:0] special_s1;

  assign {exponent_s1, larger_s1, smaller_s1, shift_s1, sign_s1, subtract_s1, special_s1} = order_s1;

  // ==========================================================================
  // Stage 2 : align and add
  // ==========================================================================
  // Only the bits that stay at or above the round bit go through the
  // shifter. The sticky bit collects the others, those with index up to
  // shift - 3, straight from the unshifted operand by a mask, because it
  // feeds the carry-in end of the adder and must not wait for the shifter.
  wire [MANT_W+1:0] smaller_top = {smaller_s1, 2'b00} >> shift_s1;
  wire [MANT_W-1:0] sticky_mask;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MANT_W; bit_index = bit_index + 1) begin : g_sticky
      localparam [SHIFT_W:0] FIRST_SHIFT = bit_index + GRS_W;
      assign sticky_mask[bit_index] = {1'b0, shift_s1} >= FIRST_SHIFT;
    end
  endgenerate

  wire sticky_in = |(smaller_s1 & sticky_mask);

  wire [ALIGN_W-1:0] align = {
    exponent_s1, larger_s1, smaller_top, sticky_in, sign_s1, subtract_s1, special_s1
  };

  // ---- Alignment register, split only ----
  wire [ALIGN_W-1:0] align_s2a;

  generate
    if (SPLIT != 0) begin : g_align_reg
      reg [ALIGN_W-1:0] align_q;
      always @(posedge clk) begin
        align_q <= align;
      end
      assign align_s2a = align_q;
    end else begin : g_align_wire
      assign align_s2a = align;
    end
  endgenerate

  // ---- Sum ----
  wire [AW_FP32_EXP_W-1:0] exponent_s2a;
  wire [MANT_W-1:0] larger_s2a;
  wire [SUM_W-1:0] aligned_s2a;
  wire sign_s2a;
  wire subtract_s2a;
  wire [SPECIAL_W-1:0] special_s2a;

  assign {exponent_s2a, larger_s2a, aligned_s2a, sign_s2a, subtract_s2a, special_s2a} = align_s2a;

  wire [SUM_W-1:0] larger_ext = {larger_s2a, {GRS_W{1'b0}}};
  wire [SUM_W:0] raw_sum = subtract_s2a ? {1'b0, larger_ext} - {1'b0, aligned_s2a} :
                                          {1'b0, larger_ext} + {1'b0, aligned_s2a};

  reg [SUM_W:0] sum_s2;
  reg [AW_FP32_EXP_W-1:0] exponent_s2;
  reg sign_s2;
  reg nan_s2;
  reg inf_s2;
  reg inf_sign_s2;
  reg zero_sign_s2;

  always @(posedge clk) begin
    sum_s2 <= raw_sum;
    exponent_s2 <= exponent_s2a;
    sign_s2 <= sign_s2a;
    {nan_s2, inf_s2, inf_sign_s2, zero_sign_s2} <= special_s2a;
  end

  // ==========================================================================
  // Stage 3 : normalize, round and pack
  // ==========================================================================
  function [LEAD_W-1:0] leading_zeros;
    input [SUM_W-1:0] value;
    integer k;
    begin
      leading_zeros = SUM_W[LEAD_W-1:0];
      for (k = 0; k < SUM_W; k = k + 1) begin
        if (value[k]) leading_zeros = SUM_W[LEAD_W-1:0] - 1'b1 - k[LEAD_W-1:0];
      end
    end
  endfunction

  wire carry = sum_s2[SUM_W];
  wire [LEAD_W-1:0] lead = leading_zeros(sum_s2[SUM_W-1:0]);
  wire [SUM_W-1:0] normalized = sum_s2[SUM_W-1:0] << lead;

  wire [MANT_W-1:0] mantissa = carry ? sum_s2[SUM_W:4] : normalized[SUM_W-1:3];
  wire guard = carry ? sum_s2[3] : normalized[2];
  wire sticky = carry ? (|sum_s2[2:0]) : (|normalized[1:0]);
  wire round_up = guard & (sticky | mantissa[0]);
  wire [AW_FP32_FRAC_W-1:0] rounded = mantissa[AW_FP32_FRAC_W-1:0] +
      {{(AW_FP32_FRAC_W - 1) {1'b0}}, round_up};
  wire round_carry = round_up & (&mantissa);

  // Biased exponent as a 10-bit two's complement value, formed with and
  // without the rounding carry while the mantissa rounds, because the carry
  // arrives last.
  wire [EXP_SUM_W-1:0] exponent = {2'd0, exponent_s2} + {{(EXP_SUM_W - 1) {1'b0}}, carry} -
      {{(EXP_SUM_W - LEAD_W) {1'b0}}, carry ? {LEAD_W{1'b0}} : lead};
  wire [EXP_SUM_W-1:0] exponent_up = exponent + {{(EXP_SUM_W - 1) {1'b0}}, 1'b1};
  wire overflow_plain = ~exponent[EXP_SUM_W-1] &
      (exponent[AW_FP32_EXP_W] | (&exponent[AW_FP32_EXP_W-1:0]));
  wire overflow_up = ~exponent_up[EXP_SUM_W-1] &
      (exponent_up[AW_FP32_EXP_W] | (&exponent_up[AW_FP32_EXP_W-1:0]));
  wire underflow_plain = exponent[EXP_SUM_W-1] | ~|exponent;
  wire underflow_up = exponent_up[EXP_SUM_W-1] | ~|exponent_up;
  wire overflow = round_carry ? overflow_up : overflow_plain;
  wire underflow = round_carry ? underflow_up : underflow_plain;
  wire [AW_FP32_EXP_W-1:0] exponent_out = round_carry ? exponent_up[AW_FP32_EXP_W-1:0] :
      exponent[AW_FP32_EXP_W-1:0];
  wire exact_zero = ~|sum_s2;

  always @(posedge clk) begin
    if (nan_s2) sum <= AW_FP32_QNAN;
    else if (inf_s2) sum <= {inf_sign_s2, AW_FP32_POS_INF[SIGN_BIT-1:0]};
    else if (exact_zero) sum <= {zero_sign_s2, {SIGN_BIT{1'b0}}};
    else if (overflow) sum <= {sign_s2, AW_FP32_POS_INF[SIGN_BIT-1:0]};
    else if (underflow) sum <= {sign_s2, {SIGN_BIT{1'b0}}};
    else sum <= {sign_s2, exponent_out, rounded};
  end

endmodule
