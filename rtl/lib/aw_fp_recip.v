// ============================================================================
// aw_fp_recip.v : pipelined FP32 reciprocal, seed and Newton step
// ============================================================================

module aw_fp_recip #(
    parameter SPLIT = 0
) (
    clk,
    x,
    result
);

  `include "aw_arith.vh"
  `include "aw_recip_table.vh"

  input wire clk;
  input wire [AW_FP32_W-1:0] x;
  output reg [AW_FP32_W-1:0] result;

  localparam INDEX_W = 6;
  localparam DELTA_HI_W = AW_RECIP_B_W;
  localparam DELTA_LSB = AW_FP32_FRAC_W - INDEX_W - DELTA_HI_W;
  localparam SEED_W = AW_RECIP_A_W;
  localparam SEED_FRAC_W = SEED_W - 1;
  localparam MANT_W = AW_FP32_FRAC_W + 1;
  localparam DROP_SHIFT = AW_RECIP_B_W + INDEX_W + DELTA_HI_W - SEED_FRAC_W;
  localparam DROP_W = AW_RECIP_B_W + DELTA_HI_W - DROP_SHIFT;
  // Residual 1 - m * seed: low bits of the product, then its upper ERROR_W bits
  localparam RESID_W = 30;
  localparam ERROR_W = 18;
  localparam ERROR_LSB = RESID_W - ERROR_W;
  localparam ERROR_FRAC_W = AW_FP32_FRAC_W + SEED_FRAC_W - ERROR_LSB;
  localparam RECIP_FRAC_W = 30;
  localparam PROD_W = SEED_W + 1 + ERROR_W;
  localparam STEP_SHIFT = SEED_FRAC_W + ERROR_FRAC_W - RECIP_FRAC_W;
  localparam STEP_W = PROD_W - STEP_SHIFT;
  localparam RECIP_W = RECIP_FRAC_W + 1;
  localparam SEED_LOW_W = SEED_W / 2;
  localparam SEED_HIGH_W = SEED_W - SEED_LOW_W;
  localparam ERROR_LOW_W = ERROR_W / 2;
  localparam ERROR_HIGH_W = ERROR_W - ERROR_LOW_W;
  localparam SIGN_BIT = AW_FP32_W - 1;
  localparam EXP_LSB = AW_FP32_FRAC_W;
  localparam EXP_W = AW_FP32_EXP_W;
  localparam EXP_SUM_W = EXP_W + 2;
  // Exponent, sign and the three special cases, carried beside the products
  localparam SIDE_W = EXP_W + 4;
  // Biased exponent of 1/x is 253 - e for a mantissa result in (0.5, 1)
  localparam [EXP_SUM_W-1:0] EXP_BASE = 253;

  // ==========================================================================
  // Stage 1 : unpack and table lookup
  // ==========================================================================
  wire [AW_FP32_FRAC_W-1:0] fraction = x[AW_FP32_FRAC_W-1:0];
  wire [EXP_W-1:0] exponent = x[EXP_LSB+:EXP_W];
  wire zero = ~|exponent;
  wire special = &exponent;

  wire [AW_RECIP_COEF_W-1:0] coef = aw_recip_coef(
      fraction[AW_FP32_FRAC_W-1:AW_FP32_FRAC_W-INDEX_W]
  );

  reg [AW_RECIP_A_W-1:0] a_s1;
  reg [AW_RECIP_B_W-1:0] b_s1;
  reg [AW_FP32_FRAC_W-1:0] fraction_s1;
  reg [EXP_W-1:0] exponent_s1;
  reg sign_s1;
  reg nan_s1;
  reg inf_s1;
  reg zero_s1;

  always @(posedge clk) begin
    {a_s1, b_s1} <= coef;
    fraction_s1  <= fraction;
    exponent_s1  <= exponent;
    sign_s1      <= x[SIGN_BIT];
    nan_s1       <= special & (|fraction);
    inf_s1       <= zero;
    zero_s1      <= special & ~|fraction;
  end

  // ==========================================================================
  // Stages 2 and 3 : linear seed
  // ==========================================================================
  // Low product bits lie below the kept precision
  // verilator lint_off UNUSEDSIGNAL
  wire [AW_RECIP_B_W+DELTA_HI_W-1:0] drop = b_s1 * fraction_s1[DELTA_LSB+DELTA_HI_W-1:DELTA_LSB];
  // verilator lint_on UNUSEDSIGNAL

  reg  [           AW_RECIP_A_W-1:0] a_s2;
  reg  [                 DROP_W-1:0] drop_s2;
  reg  [         AW_FP32_FRAC_W-1:0] fraction_s2;
  reg  [                  EXP_W-1:0] exponent_s2;
  reg                                sign_s2;
  reg                                nan_s2;
  reg                                inf_s2;
  reg                                zero_s2;

  always @(posedge clk) begin
    a_s2        <= a_s1;
    drop_s2     <= drop[AW_RECIP_B_W+DELTA_HI_W-1:DROP_SHIFT];
    fraction_s2 <= fraction_s1;
    exponent_s2 <= exponent_s1;
    sign_s2     <= sign_s1;
    nan_s2      <= nan_s1;
    inf_s2      <= inf_s1;
    zero_s2     <= zero_s1;
  end

  reg [        SEED_W-1:0] seed_s3;
  reg [AW_FP32_FRAC_W-1:0] fraction_s3;
  reg [         EXP_W-1:0] exponent_s3;
  reg                      sign_s3;
  reg                      nan_s3;
  reg                      inf_s3;
  reg                      zero_s3;

  always @(posedge clk) begin
    seed_s3     <= a_s2 - {{(SEED_W - DROP_W) {1'b0}}, drop_s2};
    fraction_s3 <= fraction_s2;
    exponent_s3 <= exponent_s2;
    sign_s3     <= sign_s2;
    nan_s3      <= nan_s2;
    inf_s3      <= inf_s2;
    zero_s3     <= zero_s2;
  end

  // ==========================================================================
  // Stages 4 to 6 : one Newton step, y = s + s * (1 - m * s)
  // ==========================================================================
  // Only the low bits of m * s are formed, because 1 - m * s is below 2^-13.
  // The inverted bits stand in for the negation, an error of one unit in 2^-42.
  // With SPLIT, the products of stages 4 and 5 are formed from pieces and
  // summed in later cycles, so stage 4 takes three cycles and stage 5 two.
  wire [ MANT_W-1:0] mantissa_s3 = {1'b1, fraction_s3};
  wire [ SIDE_W-1:0] side_s3 = {exponent_s3, sign_s3, nan_s3, inf_s3, zero_s3};

  reg  [ SEED_W-1:0] seed_s4;
  reg  [ERROR_W-1:0] error_s4;
  reg  [ SIDE_W-1:0] side_s4;

  generate
    if (SPLIT != 0) begin : g_residual_split
      // Four 12 x 10 pieces, then the sums of each seed half, then the
      // residual, so that no cycle holds a carry chain over 20 bits
      localparam MANT_HALF_W = MANT_W / 2;
      localparam PIECE_W = MANT_HALF_W + SEED_LOW_W;
      localparam SEED_LOW_SUM_W = RESID_W;
      localparam SEED_HIGH_SUM_W = RESID_W - SEED_LOW_W;

      wire [MANT_HALF_W-1:0] mantissa_low = mantissa_s3[MANT_HALF_W-1:0];
      wire [MANT_HALF_W-1:0] mantissa_high = mantissa_s3[MANT_W-1:MANT_HALF_W];
      wire [SEED_LOW_W-1:0] seed_low = seed_s3[SEED_LOW_W-1:0];
      wire [SEED_HIGH_W-1:0] seed_high = seed_s3[SEED_W-1:SEED_LOW_W];

      // Piece bits above the residual's width are dropped
      // verilator lint_off UNUSEDSIGNAL
      wire [PIECE_W-1:0] piece_high_low = mantissa_high * seed_low;
      wire [PIECE_W-1:0] piece_low_high = mantissa_low * seed_high;
      wire [PIECE_W-1:0] piece_high_high = mantissa_high * seed_high;
      // verilator lint_on UNUSEDSIGNAL

      reg [PIECE_W-1:0] low_low_q;
      reg [SEED_LOW_SUM_W-MANT_HALF_W-1:0] high_low_q;
      reg [SEED_HIGH_SUM_W-1:0] low_high_q;
      reg [SEED_HIGH_SUM_W-MANT_HALF_W-1:0] high_high_q;
      reg [SEED_LOW_SUM_W-1:0] low_sum_q;
      reg [SEED_HIGH_SUM_W-1:0] high_sum_q;
      reg [SEED_W-1:0] seed_q[1:2];
      reg [SIDE_W-1:0] side_q[1:2];

      // Sums are taken modulo the residual's width
      // verilator lint_off UNUSEDSIGNAL
      wire [SEED_LOW_SUM_W-1:0] low_sum = {high_low_q, {MANT_HALF_W{1'b0}}} +
          {{(SEED_LOW_SUM_W - PIECE_W) {1'b0}}, low_low_q};
      wire [SEED_HIGH_SUM_W-1:0] high_sum = {high_high_q, {MANT_HALF_W{1'b0}}} + low_high_q;
      wire [RESID_W-1:0] residual = {high_sum_q, {SEED_LOW_W{1'b0}}} + low_sum_q;
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        low_low_q   <= mantissa_low * seed_low;
        high_low_q  <= piece_high_low[SEED_LOW_SUM_W-MANT_HALF_W-1:0];
        low_high_q  <= piece_low_high[SEED_HIGH_SUM_W-1:0];
        high_high_q <= piece_high_high[SEED_HIGH_SUM_W-MANT_HALF_W-1:0];
        seed_q[1]   <= seed_s3;
        side_q[1]   <= side_s3;
        low_sum_q   <= low_sum;
        high_sum_q  <= high_sum;
        seed_q[2]   <= seed_q[1];
        side_q[2]   <= side_q[1];
        seed_s4     <= seed_q[2];
        error_s4    <= ~residual[RESID_W-1:ERROR_LSB];
        side_s4     <= side_q[2];
      end
    end else begin : g_residual_whole
      // verilator lint_off UNUSEDSIGNAL
      wire [RESID_W-1:0] residual = mantissa_s3 * seed_s3;
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        seed_s4  <= seed_s3;
        error_s4 <= ~residual[RESID_W-1:ERROR_LSB];
        side_s4  <= side_s3;
      end
    end
  endgenerate

  reg [SEED_W-1:0] seed_s5;
  reg [STEP_W-1:0] step_s5;
  reg [SIDE_W-1:0] side_s5;

  generate
    if (SPLIT != 0) begin : g_step_split
      // The seed is split in halves and the error into a signed high part and
      // an unsigned low part, so that no product holds a carry chain over 20
      // bits. The four products are summed in the second cycle.
      localparam HIGH_PRODUCT_W = SEED_HIGH_W + ERROR_HIGH_W + 1;
      localparam LOW_PRODUCT_W = SEED_LOW_W + ERROR_HIGH_W + 1;

      wire [SEED_LOW_W-1:0] seed_low = seed_s4[SEED_LOW_W-1:0];
      wire [SEED_HIGH_W-1:0] seed_high = seed_s4[SEED_W-1:SEED_LOW_W];
      wire signed [ERROR_HIGH_W-1:0] error_high = error_s4[ERROR_W-1:ERROR_LOW_W];
      wire [ERROR_LOW_W-1:0] error_low = error_s4[ERROR_LOW_W-1:0];

      reg signed [HIGH_PRODUCT_W-1:0] high_high_q;
      reg signed [LOW_PRODUCT_W-1:0] low_high_q;
      reg [SEED_HIGH_W+ERROR_LOW_W-1:0] high_low_q;
      reg [SEED_LOW_W+ERROR_LOW_W-1:0] low_low_q;
      reg [SEED_W-1:0] seed_q;
      reg [SIDE_W-1:0] side_q;

      // Low product bits lie below the kept precision
      // verilator lint_off UNUSEDSIGNAL
      wire [PROD_W-1:0] step = {high_high_q, {(SEED_LOW_W + ERROR_LOW_W) {1'b0}}} +
          {{(PROD_W - LOW_PRODUCT_W - ERROR_LOW_W) {low_high_q[LOW_PRODUCT_W-1]}}, low_high_q,
           {ERROR_LOW_W{1'b0}}} +
          {{(PROD_W - SEED_W - ERROR_LOW_W) {1'b0}}, high_low_q, {SEED_LOW_W{1'b0}}} +
          {{(PROD_W - SEED_LOW_W - ERROR_LOW_W) {1'b0}}, low_low_q};
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        high_high_q <= $signed({1'b0, seed_high}) * error_high;
        low_high_q  <= $signed({1'b0, seed_low}) * error_high;
        high_low_q  <= seed_high * error_low;
        low_low_q   <= seed_low * error_low;
        seed_q      <= seed_s4;
        side_q      <= side_s4;
        seed_s5     <= seed_q;
        step_s5     <= step[PROD_W-1:PROD_W-STEP_W];
        side_s5     <= side_q;
      end
    end else begin : g_step_whole
      // Low product bits lie below the kept precision
      // verilator lint_off UNUSEDSIGNAL
      wire signed [PROD_W-1:0] step = $signed({1'b0, seed_s4}) * $signed(error_s4);
      // verilator lint_on UNUSEDSIGNAL

      always @(posedge clk) begin
        seed_s5 <= seed_s4;
        step_s5 <= step[PROD_W-1:PROD_W-STEP_W];
        side_s5 <= side_s4;
      end
    end
  endgenerate

  reg [RECIP_W-1:0] recip_s6;
  reg [  EXP_W-1:0] exponent_s6;
  reg               sign_s6;
  reg               nan_s6;
  reg               inf_s6;
  reg               zero_s6;

  always @(posedge clk) begin
    recip_s6    <= {seed_s5, {(RECIP_W - SEED_W) {1'b0}}} +
                   {{(RECIP_W - STEP_W) {step_s5[STEP_W-1]}}, step_s5};
    {exponent_s6, sign_s6, nan_s6, inf_s6, zero_s6} <= side_s5;
  end

  // ==========================================================================
  // Stage 7 : round
  // ==========================================================================
  // recip_s6 is 1/m in (0.5, 1] with its leading one at bit 29 or, for m = 1, bit 30
  wire                      at_one = recip_s6[RECIP_W-1];
  wire [        MANT_W-1:0] mantissa = recip_s6[RECIP_W-2:RECIP_W-1-MANT_W];
  wire                      guard = recip_s6[RECIP_W-2-MANT_W];
  wire                      sticky = |recip_s6[RECIP_W-3-MANT_W:0];
  wire                      round_up = guard & (sticky | mantissa[0]);
  wire [          MANT_W:0] rounded = {1'b0, mantissa} + {{MANT_W{1'b0}}, round_up};
  wire                      carry = at_one | rounded[MANT_W];

  reg  [AW_FP32_FRAC_W-1:0] fraction_s7;
  reg  [     EXP_SUM_W-1:0] exponent_s7;
  reg                       sign_s7;
  reg                       nan_s7;
  reg                       inf_s7;
  reg                       zero_s7;

  always @(posedge clk) begin
    fraction_s7 <= at_one ? {AW_FP32_FRAC_W{1'b0}} : rounded[AW_FP32_FRAC_W-1:0];
    exponent_s7 <= EXP_BASE - {2'd0, exponent_s6} + {{(EXP_SUM_W - 1) {1'b0}}, carry};
    sign_s7     <= sign_s6;
    nan_s7      <= nan_s6;
    inf_s7      <= inf_s6;
    zero_s7     <= zero_s6;
  end

  // ==========================================================================
  // Stage 8 : pack
  // ==========================================================================
  wire underflow = exponent_s7[EXP_SUM_W-1] | ~|exponent_s7;

  always @(posedge clk) begin
    if (nan_s7) result <= AW_FP32_QNAN;
    else if (inf_s7) result <= {sign_s7, AW_FP32_POS_INF[SIGN_BIT-1:0]};
    else if (zero_s7 | underflow) result <= {sign_s7, {(AW_FP32_W - 1) {1'b0}}};
    else result <= {sign_s7, exponent_s7[EXP_W-1:0], fraction_s7};
  end

endmodule
