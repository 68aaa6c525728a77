// ============================================================================
// aw_fp_exp2.v : pipelined FP32 exp2 by table and quadratic
// ============================================================================

module aw_fp_exp2 (
    clk,
    x,
    result
);

  `include "aw_arith.vh"
  `include "aw_exp2_table.vh"

  input wire clk;
  input wire [AW_FP32_W-1:0] x;
  output reg [AW_FP32_W-1:0] result;

  // Fixed-point argument: 8 integer bits (two's complement) and 24 fraction bits
  localparam FIX_INT_W = 8;
  localparam FIX_FRAC_W = 24;
  localparam FIX_W = FIX_INT_W + FIX_FRAC_W;
  localparam SHIFT_W = 5;
  localparam BIASED_W = AW_FP32_EXP_W + 2;
  localparam FP_SIGN = AW_FP32_W - 1;
  localparam INDEX_W = 6;
  localparam DELTA_W = FIX_FRAC_W - INDEX_W;
  localparam DELTA_HI_W = 12;
  localparam SLOPE_W = AW_EXP2_B_W;
  localparam SUM_W = AW_EXP2_A_W + 1;

  // Biased exponents of 64 and 128
  localparam [AW_FP32_EXP_W-1:0] EXP_64 = 8'd133;
  localparam [AW_FP32_EXP_W-1:0] EXP_128 = 8'd134;

  // ==========================================================================
  // Stage 1 : convert |x| to fixed point
  // ==========================================================================
  wire [AW_FP32_EXP_W-1:0] exponent = x[AW_FP32_FRAC_W+:AW_FP32_EXP_W];
  wire nan = (&exponent) & (|x[AW_FP32_FRAC_W-1:0]);
  wire big = exponent >= EXP_128;
  wire [AW_FP32_EXP_W-1:0] shift = EXP_64 - exponent;

  // Truncation drops bits only when |x| < 1, costing at most 2^-24 in x
  wire [FIX_W-2:0] aligned = {1'b1, x[AW_FP32_FRAC_W-1:0], {(FIX_W - 2 - AW_FP32_FRAC_W) {1'b0}}} >> shift[SHIFT_W-1:0];
  wire in_range = (exponent != {AW_FP32_EXP_W{1'b0}}) & ~big & ~|shift[AW_FP32_EXP_W-1:SHIFT_W];

  reg [FIX_W-2:0] magnitude_s1;
  reg sign_s1;
  reg nan_s1;
  reg big_s1;

  always @(posedge clk) begin
    magnitude_s1 <= in_range ? aligned : {(FIX_W - 1) {1'b0}};
    sign_s1      <= x[FP_SIGN];
    nan_s1       <= nan;
    big_s1       <= big;
  end

  // ==========================================================================
  // Stage 2 : apply the sign
  // ==========================================================================
  reg [FIX_W-1:0] fixed_s2;
  reg             nan_s2;
  reg             overflow_s2;
  reg             underflow_s2;

  always @(posedge clk) begin
    fixed_s2     <= sign_s1 ? -{1'b0, magnitude_s1} : {1'b0, magnitude_s1};
    nan_s2       <= nan_s1;
    overflow_s2  <= big_s1 & ~sign_s1;
    underflow_s2 <= big_s1 & sign_s1;
  end

  // ==========================================================================
  // Stage 3 : table lookup
  // ==========================================================================
  wire [AW_EXP2_COEF_W-1:0] coef = aw_exp2_coef(fixed_s2[FIX_FRAC_W-1:DELTA_W]);

  reg  [   AW_EXP2_A_W-1:0] a_s3;
  reg  [   AW_EXP2_B_W-1:0] b_s3;
  reg  [   AW_EXP2_C_W-1:0] c_s3;
  reg  [       DELTA_W-1:0] delta_s3;
  reg  [     FIX_INT_W-1:0] integer_s3;
  reg                       nan_s3;
  reg                       overflow_s3;
  reg                       underflow_s3;

  always @(posedge clk) begin
    {a_s3, b_s3, c_s3} <= coef;
    delta_s3 <= fixed_s2[DELTA_W-1:0];
    integer_s3 <= fixed_s2[FIX_W-1:FIX_FRAC_W];
    nan_s3 <= nan_s2;
    overflow_s3 <= overflow_s2;
    // Integer part below -126 leaves 2^x under the smallest normal
    underflow_s3 <= underflow_s2 | (fixed_s2[FIX_W-1] & (fixed_s2[FIX_W-2:FIX_FRAC_W] <= {{(FIX_INT_W - 2) {1'b0}}, 1'b1}));
  end

  // ==========================================================================
  // Stages 4 to 7 : a + d * (b + c * d)
  // ==========================================================================
  // Low product bits lie below the kept precision
  // verilator lint_off UNUSEDSIGNAL
  wire [AW_EXP2_C_W+DELTA_HI_W-1:0] curve = c_s3 * delta_s3[DELTA_W-1:DELTA_W-DELTA_HI_W];
  // verilator lint_on UNUSEDSIGNAL

  reg  [           AW_EXP2_A_W-1:0] a_s4;
  reg  [           AW_EXP2_B_W-1:0] b_s4;
  reg  [           AW_EXP2_C_W-1:0] curve_s4;
  reg  [               DELTA_W-1:0] delta_s4;
  reg  [             FIX_INT_W-1:0] integer_s4;
  reg                               nan_s4;
  reg                               overflow_s4;
  reg                               underflow_s4;

  always @(posedge clk) begin
    a_s4         <= a_s3;
    b_s4         <= b_s3;
    curve_s4     <= curve[AW_EXP2_C_W+DELTA_HI_W-1:DELTA_HI_W];
    delta_s4     <= delta_s3;
    integer_s4   <= integer_s3;
    nan_s4       <= nan_s3;
    overflow_s4  <= overflow_s3;
    underflow_s4 <= underflow_s3;
  end

  reg [AW_EXP2_A_W-1:0] a_s5;
  reg [    SLOPE_W-1:0] slope_s5;
  reg [    DELTA_W-1:0] delta_s5;
  reg [  FIX_INT_W-1:0] integer_s5;
  reg                   nan_s5;
  reg                   overflow_s5;
  reg                   underflow_s5;

  always @(posedge clk) begin
    a_s5         <= a_s4;
    slope_s5     <= b_s4 + {{(SLOPE_W - AW_EXP2_C_W) {1'b0}}, curve_s4};
    delta_s5     <= delta_s4;
    integer_s5   <= integer_s4;
    nan_s5       <= nan_s4;
    overflow_s5  <= overflow_s4;
    underflow_s5 <= underflow_s4;
  end

  // The 18 x 21 product is split on delta into six 3 x 21 parts, and the
  // parts are added to a in one seven-input sum. The low bits of that sum
  // only carry into the kept ones, so power equals a plus the truncated
  // product, as with a whole multiply.
  localparam PARTS = 6;
  localparam PART_DELTA_W = DELTA_W / PARTS;
  localparam PART_W = PART_DELTA_W + SLOPE_W;
  localparam TOTAL_W = SUM_W + DELTA_W;

  reg     [AW_EXP2_A_W-1:0] a_s6;
  reg     [     PART_W-1:0] rise_s6      [0:PARTS-1];
  reg     [  FIX_INT_W-1:0] integer_s6;
  reg                       nan_s6;
  reg                       overflow_s6;
  reg                       underflow_s6;
  integer                   part;

  always @(posedge clk) begin
    a_s6 <= a_s5;
    for (part = 0; part < PARTS; part = part + 1) begin
      rise_s6[part] <= delta_s5[part*PART_DELTA_W+:PART_DELTA_W] * slope_s5;
    end
    integer_s6   <= integer_s5;
    nan_s6       <= nan_s5;
    overflow_s6  <= overflow_s5;
    underflow_s6 <= underflow_s5;
  end

  // Low sum bits lie below the kept precision
  // verilator lint_off UNUSEDSIGNAL
  reg     [TOTAL_W-1:0] total;
  // verilator lint_on UNUSEDSIGNAL
  integer               addend;

  always @(*) begin
    total = {1'b0, a_s6, {DELTA_W{1'b0}}};
    for (addend = 0; addend < PARTS; addend = addend + 1) begin
      total = total + ({{(TOTAL_W - PART_W) {1'b0}}, rise_s6[addend]} << (addend * PART_DELTA_W));
    end
  end

  reg [SUM_W-1:0] power_s7;
  reg [FIX_INT_W-1:0] integer_s7;
  reg nan_s7;
  reg overflow_s7;
  reg underflow_s7;

  always @(posedge clk) begin
    power_s7     <= total[TOTAL_W-1:DELTA_W];
    integer_s7   <= integer_s6;
    nan_s7       <= nan_s6;
    overflow_s7  <= overflow_s6;
    underflow_s7 <= underflow_s6;
  end

  // ==========================================================================
  // Stage 8 : round and pack
  // ==========================================================================
  // power_s7 holds 2^fraction with 26 fraction bits, in [1, 2]
  localparam MANT_W = AW_FP32_FRAC_W + 1;

  wire at_two = power_s7[SUM_W-1];
  wire [MANT_W-1:0] mantissa = power_s7[SUM_W-2:SUM_W-1-MANT_W];
  wire guard = power_s7[SUM_W-2-MANT_W];
  wire sticky = |power_s7[SUM_W-3-MANT_W:0];
  wire round_up = guard & (sticky | mantissa[0]);
  wire [MANT_W:0] rounded = {1'b0, mantissa} + {{MANT_W{1'b0}}, round_up};
  wire carry = at_two | rounded[MANT_W];
  wire [AW_FP32_FRAC_W-1:0] fraction = at_two ? {AW_FP32_FRAC_W{1'b0}} : rounded[AW_FP32_FRAC_W-1:0];

  wire [BIASED_W-1:0] biased = {{2{integer_s7[FIX_INT_W-1]}}, integer_s7} + {2'd0, AW_FP32_BIAS} +
      {{(BIASED_W - 1) {1'b0}}, carry};
  wire overflow = overflow_s7 |
      (~biased[BIASED_W-1] & (biased[AW_FP32_EXP_W] | (&biased[AW_FP32_EXP_W-1:0])));

  always @(posedge clk) begin
    if (nan_s7) result <= AW_FP32_QNAN;
    else if (underflow_s7) result <= {AW_FP32_W{1'b0}};
    else if (overflow) result <= AW_FP32_POS_INF;
    else result <= {1'b0, biased[AW_FP32_EXP_W-1:0], fraction};
  end

endmodule
