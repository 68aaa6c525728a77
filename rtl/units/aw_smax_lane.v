// ============================================================================
// aw_smax_lane.v : one exp2 lane with row-sum accumulators
// ============================================================================

module aw_smax_lane #(
    parameter VARIANT = 0
) (
    clk,
    diff_a,
    diff_b,
    mask,
    vscale,
    recip,
    direct,
    acc_valid,
    acc_phase,
    acc_pick,
    acc_bypass,
    merge_alpha,
    merge_l_old,
    power,
    weight,
    l_new
);

  `include "aw_params.vh"
  `include "aw_arith.vh"

  localparam I8 = (VARIANT != AW_VARIANT_B16);
  localparam PHASES = 4;
  localparam PHASE_W = 2;
  localparam DIRECT_DELAY = AW_LAT_FMUL_SPLIT + AW_LAT_FMUL_SPLIT + 1;

  input wire clk;
  input wire [AW_FP_W-1:0] diff_a;
  input wire [AW_FP_W-1:0] diff_b;
  input wire mask;
  input wire [AW_FP_W-1:0] vscale;
  input wire [AW_FP_W-1:0] recip;
  input wire direct;
  input wire acc_valid;
  input wire [PHASE_W-1:0] acc_phase;
  input wire [PHASES-1:0] acc_pick;
  input wire acc_bypass;
  input wire [AW_FP_W-1:0] merge_alpha;
  input wire [AW_FP_W-1:0] merge_l_old;
  output wire [AW_FP_W-1:0] power;
  output wire [AW_BF_W-1:0] weight;
  output wire [AW_FP_W-1:0] l_new;

  // ==========================================================================
  // Exponent
  // ==========================================================================
  wire [AW_FP_W-1:0] diff;

  aw_fp_add #(
      .SPLIT(1)
  ) u_diff (
      .clk(clk),
      .a  (diff_a),
      .b  ({~diff_b[AW_FP_W-1], diff_b[AW_FP_W-2:0]}),
      .sum(diff)
  );

  aw_fp_exp2 u_exp2 (
      .clk   (clk),
      .x     (diff),
      .result(power)
  );

  wire [AW_FP_W-1:0] power_kept = mask ? {AW_FP_W{1'b0}} : power;
  wire [AW_BF_W-1:0] power_bf16;

  aw_fp_to_bf16 u_power_bf16 (
      .value (power_kept),
      .result(power_bf16)
  );

  // ==========================================================================
  // Weight and row-sum term
  // ==========================================================================
  wire [AW_FP_W-1:0] term;

  generate
    if (I8) begin : g_int8
      // Weight is P x V scale rounded once. The sum adds the weight times
      // 1/V scale, or the rounded P where the V scale is zero or subnormal.
      // A hidden row forces both to +0 behind the multipliers, because a
      // zero P times the V scale or its reciprocal can still give -0 or NaN.
      wire    [   AW_FP_W-1:0] scaled;
      wire    [   AW_BF_W-1:0] scaled_bf16;
      reg     [   AW_BF_W-1:0] weight_q;
      wire    [   AW_FP_W-1:0] unscaled;
      reg     [   AW_BF_W-1:0] direct_q    [1:DIRECT_DELAY];
      reg     [DIRECT_DELAY:1] hide_q;
      integer                  stage;

      aw_fp_mul #(
          .SPLIT(1)
      ) u_weight (
          .clk    (clk),
          .a      (power_kept),
          .b      (vscale),
          .product(scaled)
      );

      aw_fp_to_bf16 u_weight_bf16 (
          .value (scaled),
          .result(scaled_bf16)
      );

      always @(posedge clk) begin
        hide_q   <= {hide_q[DIRECT_DELAY-1:1], mask};
        weight_q <= hide_q[AW_LAT_FMUL_SPLIT] ? {AW_BF_W{1'b0}} : scaled_bf16;
      end

      aw_fp_mul #(
          .SPLIT(1)
      ) u_unscale (
          .clk    (clk),
          .a      ({weight_q, {AW_BF_W{1'b0}}}),
          .b      (recip),
          .product(unscaled)
      );

      always @(posedge clk) begin
        direct_q[1] <= power_bf16;
        for (stage = 2; stage <= DIRECT_DELAY; stage = stage + 1) begin
          direct_q[stage] <= direct_q[stage-1];
        end
      end

      assign weight = weight_q;
      assign term   = hide_q[DIRECT_DELAY] ? {AW_FP_W{1'b0}} :
                      direct               ? {direct_q[DIRECT_DELAY], {AW_BF_W{1'b0}}} :
                                             unscaled;

    end else begin : g_bf16
      reg [AW_BF_W-1:0] weight_q;

      always @(posedge clk) begin
        weight_q <= power_bf16;
      end

      assign weight = weight_q;
      assign term   = {weight_q, {AW_BF_W{1'b0}}};

      wire unused_int8 = ^{vscale, recip, direct};
    end
  endgenerate

  // ==========================================================================
  // Page row sums
  // ==========================================================================
  // Each lane serves four rows, one per phase. A row's next add can start
  // four cycles after its last, as its sum leaves the split adder and one
  // cycle before that sum is stored, so acc_bypass then takes the sum
  // straight from the adder.
  reg [AW_FP_W-1:0] acc_q[0:PHASES-1];
  reg [AW_FP_W-1:0] acc_old;
  reg [AW_LAT_FADD_SPLIT-1:0] acc_valid_q;
  reg [PHASE_W-1:0] acc_phase_q[1:AW_LAT_FADD_SPLIT];
  wire [AW_FP_W-1:0] acc_sum;
  integer delay;
  integer pick;

  // The first token of a page picks no row and adds to zero
  always @(*) begin
    acc_old = {AW_FP_W{acc_bypass}} & acc_sum;
    for (pick = 0; pick < PHASES; pick = pick + 1) begin
      acc_old = acc_old | ({AW_FP_W{acc_pick[pick]}} & acc_q[pick]);
    end
  end

  aw_fp_add #(
      .SPLIT(1)
  ) u_acc (
      .clk(clk),
      .a  (acc_old),
      .b  (term),
      .sum(acc_sum)
  );

  always @(posedge clk) begin
    acc_valid_q    <= {acc_valid_q[AW_LAT_FADD_SPLIT-2:0], acc_valid};
    acc_phase_q[1] <= acc_phase;
    for (delay = 2; delay <= AW_LAT_FADD_SPLIT; delay = delay + 1) begin
      acc_phase_q[delay] <= acc_phase_q[delay-1];
    end
    if (acc_valid_q[AW_LAT_FADD_SPLIT-1]) begin
      acc_q[acc_phase_q[AW_LAT_FADD_SPLIT]] <= acc_sum;
    end
  end

  // ---- Merge into the running sum ----
  // On a job's first page both rescale operands arrive as zero, so the
  // merge adds zero to the page sum.
  wire [AW_FP_W-1:0] rescaled;

  aw_fp_mul #(
      .SPLIT(1)
  ) u_rescale (
      .clk    (clk),
      .a      (merge_alpha),
      .b      (merge_l_old),
      .product(rescaled)
  );

  aw_fp_add #(
      .SPLIT(1)
  ) u_merge (
      .clk(clk),
      .a  (rescaled),
      .b  (acc_sum),
      .sum(l_new)
  );

endmodule
