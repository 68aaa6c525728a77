// ============================================================================
// aw_fp_log2.v : pipelined FP32 log2 by table and quadratic
// ============================================================================

module aw_fp_log2 (
    clk,
    x,
    result
);

  `include "aw_arith.vh"
  `include "aw_log2_table.vh"

  input wire clk;
  input wire [AW_FP32_W-1:0] x;
  output reg [AW_FP32_W-1:0] result;

  localparam INDEX_W = 6;
  localparam DELTA_W = AW_FP32_FRAC_W - INDEX_W;
  localparam DELTA_HI_W = 12;
  localparam CURVE_PART_W = DELTA_HI_W / 2;
  localparam CURVE_PRODUCT_W = AW_LOG2_C_W + CURVE_PART_W;
  localparam DELTA_LOW_W = 8;
  localparam DELTA_TOP_W = DELTA_W - DELTA_LOW_W;
  localparam SLOPE_W = AW_LOG2_B_W;
  localparam CURVE_W = AW_LOG2_C_W;
  localparam SLOPE_PIECES = 3;
  localparam SLOPE_PIECE_W = SLOPE_W / SLOPE_PIECES;
  localparam PIECE_W = DELTA_W + SLOPE_PIECE_W;
  localparam PART_LOW_W = DELTA_LOW_W + SLOPE_PIECE_W;
  localparam PART_TOP_W = DELTA_TOP_W + SLOPE_PIECE_W;
  localparam FRAC_W = AW_LOG2_A_W;
  localparam SIGN_BIT = AW_FP32_W - 1;
  localparam EXP_LSB = AW_FP32_FRAC_W;
  localparam EXP_W = AW_FP32_EXP_W;
  localparam LEAD_W = 6;
  // Signed fixed-point log2 with EXP_W integer bits and FRAC_W fraction bits
  localparam FIX_W = EXP_W + FRAC_W;
  localparam MAG_W = FIX_W - 1;
  localparam MANT_W = AW_FP32_FRAC_W + 1;
  // Result exponent for a leading one in the top bit of the magnitude
  localparam [EXP_W-1:0] EXP_TOP = AW_FP32_BIAS + MAG_W[EXP_W-1:0] - 1'b1 - FRAC_W[EXP_W-1:0];

  // ==========================================================================
  // Stage 1 : unpack and table lookup
  // ==========================================================================
  wire [AW_FP32_FRAC_W-1:0] fraction = x[AW_FP32_FRAC_W-1:0];
  wire [         EXP_W-1:0] exponent = x[EXP_LSB+:EXP_W];
  wire                      zero = ~|exponent;
  wire                      special = &exponent;
  wire                      nan = (special & (|fraction)) | (x[SIGN_BIT] & ~zero);

  wire [AW_LOG2_COEF_W-1:0] coef = aw_log2_coef(fraction[AW_FP32_FRAC_W-1:DELTA_W]);

  reg  [   AW_LOG2_A_W-1:0] a_s1;
  reg  [   AW_LOG2_B_W-1:0] b_s1;
  reg  [   AW_LOG2_C_W-1:0] c_s1;
  reg  [       DELTA_W-1:0] delta_s1;
  reg  [         EXP_W-1:0] exponent_s1;
  reg                       nan_s1;
  reg                       neg_inf_s1;
  reg                       pos_inf_s1;

  always @(posedge clk) begin
    {a_s1, b_s1, c_s1} <= coef;
    delta_s1           <= fraction[DELTA_W-1:0];
    exponent_s1        <= exponent - AW_FP32_BIAS;
    nan_s1             <= nan;
    neg_inf_s1         <= zero;
    pos_inf_s1         <= special & ~x[SIGN_BIT];
  end

  // ==========================================================================
  // Stages 2a to 5 : d * (b - c * d)
  // ==========================================================================
  // Each product is formed from parts, to keep every carry chain near 20
  // bits, because synthesis builds the smallest adders that its layout
  // estimate allows.
  wire [     DELTA_HI_W-1:0] delta_hi = delta_s1[DELTA_W-1:DELTA_W-DELTA_HI_W];

  reg  [    AW_LOG2_A_W-1:0] a_s2a;
  reg  [    AW_LOG2_B_W-1:0] b_s2a;
  reg  [CURVE_PRODUCT_W-1:0] curve_top_s2a;
  reg  [CURVE_PRODUCT_W-1:0] curve_low_s2a;
  reg  [        DELTA_W-1:0] delta_s2a;
  reg  [          EXP_W-1:0] exponent_s2a;
  reg                        nan_s2a;
  reg                        neg_inf_s2a;
  reg                        pos_inf_s2a;

  always @(posedge clk) begin
    a_s2a         <= a_s1;
    b_s2a         <= b_s1;
    curve_top_s2a <= c_s1 * delta_hi[DELTA_HI_W-1:CURVE_PART_W];
    curve_low_s2a <= c_s1 * delta_hi[CURVE_PART_W-1:0];
    delta_s2a     <= delta_s1;
    exponent_s2a  <= exponent_s1;
    nan_s2a       <= nan_s1;
    neg_inf_s2a   <= neg_inf_s1;
    pos_inf_s2a   <= pos_inf_s1;
  end

  // Low product bits lie below the kept precision
  // verilator lint_off UNUSEDSIGNAL
  wire [CURVE_W+DELTA_HI_W-1:0] curve = {curve_top_s2a, {CURVE_PART_W{1'b0}}} +
      {{CURVE_PART_W{1'b0}}, curve_low_s2a};
  // verilator lint_on UNUSEDSIGNAL

  reg [AW_LOG2_A_W-1:0] a_s2b;
  reg [AW_LOG2_B_W-1:0] b_s2b;
  reg [CURVE_W-1:0] curve_s2b;
  reg [DELTA_W-1:0] delta_s2b;
  reg [EXP_W-1:0] exponent_s2b;
  reg nan_s2b;
  reg neg_inf_s2b;
  reg pos_inf_s2b;

  always @(posedge clk) begin
    a_s2b        <= a_s2a;
    b_s2b        <= b_s2a;
    curve_s2b    <= curve[CURVE_W+DELTA_HI_W-1:DELTA_HI_W];
    delta_s2b    <= delta_s2a;
    exponent_s2b <= exponent_s2a;
    nan_s2b      <= nan_s2a;
    neg_inf_s2b  <= neg_inf_s2a;
    pos_inf_s2b  <= pos_inf_s2a;
  end

  reg [AW_LOG2_A_W-1:0] a_s3;
  reg [    SLOPE_W-1:0] slope_s3;
  reg [    DELTA_W-1:0] delta_s3;
  reg [      EXP_W-1:0] exponent_s3;
  reg                   nan_s3;
  reg                   neg_inf_s3;
  reg                   pos_inf_s3;

  always @(posedge clk) begin
    a_s3        <= a_s2b;
    slope_s3    <= b_s2b - {{(SLOPE_W - CURVE_W) {1'b0}}, curve_s2b};
    delta_s3    <= delta_s2b;
    exponent_s3 <= exponent_s2b;
    nan_s3      <= nan_s2b;
    neg_inf_s3  <= neg_inf_s2b;
    pos_inf_s3  <= pos_inf_s2b;
  end

  // The slope is split in three and d in two, so the product takes four
  // cycles: the six parts in 4a, the three pieces in 4b, the sum of the lower
  // two pieces in 4c and the rise in 5.
  reg     [ PART_LOW_W-1:0] part_low_s4a [0:SLOPE_PIECES-1];
  reg     [ PART_TOP_W-1:0] part_top_s4a [0:SLOPE_PIECES-1];
  reg     [AW_LOG2_A_W-1:0] a_s4a;
  reg     [      EXP_W-1:0] exponent_s4a;
  reg                       nan_s4a;
  reg                       neg_inf_s4a;
  reg                       pos_inf_s4a;

  integer                   slope_piece;

  always @(posedge clk) begin
    for (slope_piece = 0; slope_piece < SLOPE_PIECES; slope_piece = slope_piece + 1) begin
      part_low_s4a[slope_piece] <= delta_s3[DELTA_LOW_W-1:0] *
          slope_s3[slope_piece*SLOPE_PIECE_W+:SLOPE_PIECE_W];
      part_top_s4a[slope_piece] <= delta_s3[DELTA_W-1:DELTA_LOW_W] *
          slope_s3[slope_piece*SLOPE_PIECE_W+:SLOPE_PIECE_W];
    end
    a_s4a        <= a_s3;
    exponent_s4a <= exponent_s3;
    nan_s4a      <= nan_s3;
    neg_inf_s4a  <= neg_inf_s3;
    pos_inf_s4a  <= pos_inf_s3;
  end

  reg [    PIECE_W-1:0] piece_s4b    [0:SLOPE_PIECES-1];
  reg [AW_LOG2_A_W-1:0] a_s4b;
  reg [      EXP_W-1:0] exponent_s4b;
  reg                   nan_s4b;
  reg                   neg_inf_s4b;
  reg                   pos_inf_s4b;

  always @(posedge clk) begin
    for (slope_piece = 0; slope_piece < SLOPE_PIECES; slope_piece = slope_piece + 1) begin
      piece_s4b[slope_piece] <= {part_top_s4a[slope_piece], {DELTA_LOW_W{1'b0}}} +
          {{(PIECE_W - PART_LOW_W) {1'b0}}, part_low_s4a[slope_piece]};
    end
    a_s4b        <= a_s4a;
    exponent_s4b <= exponent_s4a;
    nan_s4b      <= nan_s4a;
    neg_inf_s4b  <= neg_inf_s4a;
    pos_inf_s4b  <= pos_inf_s4a;
  end

  reg [PIECE_W+SLOPE_PIECE_W-1:0] lower_s4c;
  reg [              PIECE_W-1:0] upper_s4c;
  reg [          AW_LOG2_A_W-1:0] a_s4c;
  reg [                EXP_W-1:0] exponent_s4c;
  reg                             nan_s4c;
  reg                             neg_inf_s4c;
  reg                             pos_inf_s4c;

  always @(posedge clk) begin
    lower_s4c    <= {piece_s4b[1], {SLOPE_PIECE_W{1'b0}}} + {{SLOPE_PIECE_W{1'b0}}, piece_s4b[0]};
    upper_s4c    <= piece_s4b[2];
    a_s4c        <= a_s4b;
    exponent_s4c <= exponent_s4b;
    nan_s4c      <= nan_s4b;
    neg_inf_s4c  <= neg_inf_s4b;
    pos_inf_s4c  <= pos_inf_s4b;
  end

  // Low product bits lie below the kept precision
  // verilator lint_off UNUSEDSIGNAL
  wire [DELTA_W+SLOPE_W-1:0] rise = {upper_s4c, {(2 * SLOPE_PIECE_W) {1'b0}}} +
      {{(DELTA_W + SLOPE_W - PIECE_W - SLOPE_PIECE_W) {1'b0}}, lower_s4c};
  // verilator lint_on UNUSEDSIGNAL

  reg [AW_LOG2_A_W-1:0] a_s5;
  reg [SLOPE_W-1:0] rise_s5;
  reg [EXP_W-1:0] exponent_s5;
  reg [EXP_W-1:0] exponent_up_s5;
  reg nan_s5;
  reg neg_inf_s5;
  reg pos_inf_s5;

  always @(posedge clk) begin
    a_s5           <= a_s4c;
    rise_s5        <= rise[DELTA_W+SLOPE_W-1:DELTA_W];
    exponent_s5    <= exponent_s4c;
    exponent_up_s5 <= exponent_s4c + 1'b1;
    nan_s5         <= nan_s4c;
    neg_inf_s5     <= neg_inf_s4c;
    pos_inf_s5     <= pos_inf_s4c;
  end

  // ==========================================================================
  // Stage 6 : add the segment value and the exponent
  // ==========================================================================
  // The exponent and the segment value a share one word, because a is below
  // one. The sum a + rise can reach 1.0 at the top of the last segment and
  // then carries into the exponent, which selects the exponent plus one
  // formed a stage ahead.
  wire [AW_LOG2_A_W:0] segment_sum = {1'b0, a_s5} + {{(AW_LOG2_A_W + 1 - SLOPE_W) {1'b0}}, rise_s5};
  wire [EXP_W-1:0] exponent_sum = segment_sum[AW_LOG2_A_W] ? exponent_up_s5 : exponent_s5;

  reg [FIX_W-1:0] fixed_s6;
  reg nan_s6;
  reg neg_inf_s6;
  reg pos_inf_s6;

  always @(posedge clk) begin
    fixed_s6   <= {exponent_sum, segment_sum[AW_LOG2_A_W-1:0]};
    nan_s6     <= nan_s5;
    neg_inf_s6 <= neg_inf_s5;
    pos_inf_s6 <= pos_inf_s5;
  end

  // ==========================================================================
  // Stage 7 : magnitude and leading zeros
  // ==========================================================================
  function [LEAD_W-1:0] leading_zeros;
    input [MAG_W-1:0] value;
    integer k;
    begin
      leading_zeros = MAG_W[LEAD_W-1:0];
      for (k = 0; k < MAG_W; k = k + 1) begin
        if (value[k]) leading_zeros = MAG_W[LEAD_W-1:0] - 1'b1 - k[LEAD_W-1:0];
      end
    end
  endfunction

  // |fixed| is below 2^MAG_W, so the negation is formed on the low MAG_W bits
  wire [ MAG_W-1:0] negated = -fixed_s6[MAG_W-1:0];
  wire [ MAG_W-1:0] magnitude = fixed_s6[FIX_W-1] ? negated : fixed_s6[MAG_W-1:0];

  reg  [ MAG_W-1:0] magnitude_s7;
  reg  [LEAD_W-1:0] lead_s7;
  reg               sign_s7;
  reg               nan_s7;
  reg               neg_inf_s7;
  reg               pos_inf_s7;

  always @(posedge clk) begin
    magnitude_s7 <= magnitude;
    lead_s7      <= leading_zeros(magnitude);
    sign_s7      <= fixed_s6[FIX_W-1];
    nan_s7       <= nan_s6;
    neg_inf_s7   <= neg_inf_s6;
    pos_inf_s7   <= pos_inf_s6;
  end

  // ==========================================================================
  // Stage 8a : normalize
  // ==========================================================================
  wire [ MAG_W-1:0] normalized = magnitude_s7 << lead_s7;

  reg  [MANT_W-1:0] mantissa_s8a;
  reg               guard_s8a;
  reg               sticky_s8a;
  reg  [ EXP_W-1:0] biased_s8a;
  reg               zero_s8a;
  reg               sign_s8a;
  reg               nan_s8a;
  reg               neg_inf_s8a;
  reg               pos_inf_s8a;

  always @(posedge clk) begin
    mantissa_s8a <= normalized[MAG_W-1:MAG_W-MANT_W];
    guard_s8a    <= normalized[MAG_W-MANT_W-1];
    sticky_s8a   <= |normalized[MAG_W-MANT_W-2:0];
    biased_s8a   <= EXP_TOP - {{(EXP_W - LEAD_W) {1'b0}}, lead_s7};
    zero_s8a     <= ~|magnitude_s7;
    sign_s8a     <= sign_s7;
    nan_s8a      <= nan_s7;
    neg_inf_s8a  <= neg_inf_s7;
    pos_inf_s8a  <= pos_inf_s7;
  end

  // ==========================================================================
  // Stage 8b : round and pack
  // ==========================================================================
  wire round_up = guard_s8a & (sticky_s8a | mantissa_s8a[0]);
  wire [MANT_W:0] rounded = {1'b0, mantissa_s8a} + {{MANT_W{1'b0}}, round_up};
  wire [EXP_W-1:0] biased = biased_s8a + {{(EXP_W - 1) {1'b0}}, rounded[MANT_W]};

  always @(posedge clk) begin
    if (nan_s8a) result <= AW_FP32_QNAN;
    else if (neg_inf_s8a) result <= AW_FP32_NEG_INF;
    else if (pos_inf_s8a) result <= AW_FP32_POS_INF;
    else if (zero_s8a) result <= {AW_FP32_W{1'b0}};
    else result <= {sign_s8a, biased, rounded[AW_FP32_FRAC_W-1:0]};
  end

endmodule
