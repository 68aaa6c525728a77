// ============================================================================
// aw_fp_recip.v : pipelined FP32 reciprocal, seed and Newton step
// ============================================================================

module aw_fp_recip (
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
  // Biased exponent of 1/x is 253 - e for a mantissa result in (0.5, 1)
  localparam [9:0] EXP_BASE = 10'd253;

  // ==========================================================================
  // Stage 1 : unpack and table lookup
  // ==========================================================================
  wire [                7:0] exponent = x[30:23];
  wire                       zero = ~|exponent;
  wire                       special = &exponent;

  wire [AW_RECIP_COEF_W-1:0] coef = aw_recip_coef(x[22:AW_FP32_FRAC_W-INDEX_W]);

  reg  [   AW_RECIP_A_W-1:0] a_s1;
  reg  [   AW_RECIP_B_W-1:0] b_s1;
  reg  [ AW_FP32_FRAC_W-1:0] fraction_s1;
  reg  [                7:0] exponent_s1;
  reg                        sign_s1;
  reg                        nan_s1;
  reg                        inf_s1;
  reg                        zero_s1;

  always @(posedge clk) begin
    {a_s1, b_s1} <= coef;
    fraction_s1  <= x[22:0];
    exponent_s1  <= exponent;
    sign_s1      <= x[31];
    nan_s1       <= special & (|x[22:0]);
    inf_s1       <= zero;
    zero_s1      <= special & ~|x[22:0];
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
  reg  [                        7:0] exponent_s2;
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
  reg [               7:0] exponent_s3;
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
  // verilator lint_off UNUSEDSIGNAL
  wire [RESID_W-1:0] residual = {1'b1, fraction_s3} * seed_s3;
  // verilator lint_on UNUSEDSIGNAL

  reg  [ SEED_W-1:0] seed_s4;
  reg  [ERROR_W-1:0] error_s4;
  reg  [        7:0] exponent_s4;
  reg                sign_s4;
  reg                nan_s4;
  reg                inf_s4;
  reg                zero_s4;

  always @(posedge clk) begin
    seed_s4     <= seed_s3;
    error_s4    <= ~residual[RESID_W-1:ERROR_LSB];
    exponent_s4 <= exponent_s3;
    sign_s4     <= sign_s3;
    nan_s4      <= nan_s3;
    inf_s4      <= inf_s3;
    zero_s4     <= zero_s3;
  end

  // Low product bits lie below the kept precision
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PROD_W-1:0] step = $signed({1'b0, seed_s4}) * $signed(error_s4);
  // verilator lint_on UNUSEDSIGNAL

  reg         [SEED_W-1:0] seed_s5;
  reg         [STEP_W-1:0] step_s5;
  reg         [       7:0] exponent_s5;
  reg                      sign_s5;
  reg                      nan_s5;
  reg                      inf_s5;
  reg                      zero_s5;

  always @(posedge clk) begin
    seed_s5     <= seed_s4;
    step_s5     <= step[PROD_W-1:PROD_W-STEP_W];
    exponent_s5 <= exponent_s4;
    sign_s5     <= sign_s4;
    nan_s5      <= nan_s4;
    inf_s5      <= inf_s4;
    zero_s5     <= zero_s4;
  end

  reg [RECIP_W-1:0] recip_s6;
  reg [        7:0] exponent_s6;
  reg               sign_s6;
  reg               nan_s6;
  reg               inf_s6;
  reg               zero_s6;

  always @(posedge clk) begin
    recip_s6    <= {seed_s5, {(RECIP_W - SEED_W) {1'b0}}} +
                   {{(RECIP_W - STEP_W) {step_s5[STEP_W-1]}}, step_s5};
    exponent_s6 <= exponent_s5;
    sign_s6 <= sign_s5;
    nan_s6 <= nan_s5;
    inf_s6 <= inf_s5;
    zero_s6 <= zero_s5;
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
  reg  [               9:0] exponent_s7;
  reg                       sign_s7;
  reg                       nan_s7;
  reg                       inf_s7;
  reg                       zero_s7;

  always @(posedge clk) begin
    fraction_s7 <= at_one ? {AW_FP32_FRAC_W{1'b0}} : rounded[AW_FP32_FRAC_W-1:0];
    exponent_s7 <= EXP_BASE - {2'd0, exponent_s6} + {9'd0, carry};
    sign_s7     <= sign_s6;
    nan_s7      <= nan_s6;
    inf_s7      <= inf_s6;
    zero_s7     <= zero_s6;
  end

  // ==========================================================================
  // Stage 8 : pack
  // ==========================================================================
  wire underflow = exponent_s7[9] | ~|exponent_s7;

  always @(posedge clk) begin
    if (nan_s7) result <= AW_FP32_QNAN;
    else if (inf_s7) result <= {sign_s7, AW_FP32_POS_INF[30:0]};
    else if (zero_s7 | underflow) result <= {sign_s7, 31'd0};
    else result <= {sign_s7, exponent_s7[7:0], fraction_s7};
  end

endmodule
