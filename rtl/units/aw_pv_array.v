// ============================================================================
// aw_pv_array.v : 16 x 32 BF16 products into page accumulators
// ============================================================================

module aw_pv_array (
    clk,
    weight,
    value,
    hide,
    clear,
    accum
);

  `include "aw_params.vh"
  `include "aw_arith.vh"

  parameter ROWS = AW_ROWS;

  localparam LANES = 32;
  localparam WEIGHT_W = ROWS * AW_BF_W;
  localparam ACCUM_W = ROWS * LANES * AW_FP_W;

  input wire clk;
  input wire [WEIGHT_W-1:0] weight;
  input wire [LANES*AW_BF_W-1:0] value;
  input wire [ROWS-1:0] hide;
  input wire clear;
  output wire [ACCUM_W-1:0] accum;

  // ---- Ring latency check ----
  // The accumulation ring below works only while the split adder takes
  // exactly one cycle per chunk, so any other latency instantiates a module
  // that does not exist and elaboration stops.
  generate
    if (AW_LAT_FADD_SPLIT != AW_CHUNKS) begin : g_bad_ring
      aw_pv_array_adder_latency_not_chunk_count u_bad_ring ();
    end
  endgenerate

  // ---- Clear aligned with the products ----
  // The multipliers take their split form, which registers the mantissa
  // product ahead of the normalization. An operand bit drives 16 or 32
  // multipliers, and the one-cycle form missed the clock behind that
  // fan-out. aw_pv counts the extra cycle.
  reg [AW_LAT_BMUL_SPLIT-1:0] clear_q;
  reg [ROWS-1:0] hide_q[1:AW_LAT_BMUL_SPLIT];
  integer stage;

  always @(posedge clk) begin
    clear_q   <= {clear_q[AW_LAT_BMUL_SPLIT-2:0], clear};
    hide_q[1] <= hide;
    for (stage = 2; stage <= AW_LAT_BMUL_SPLIT; stage = stage + 1) begin
      hide_q[stage] <= hide_q[stage-1];
    end
  end

  // ---- Products into the adders ----
  // A row that does not see the token adds +0 whatever its V holds, so a
  // NaN or infinity of a hidden token reaches no sum.
  wire [ACCUM_W-1:0] addend;

  // ---- Product and accumulate ring per lane ----
  // Each lane keeps four accumulators in flight, one in each stage of the
  // split adder, so chunk j meets its own sum every fourth cycle without a
  // select. The adder latency must therefore equal the chunk count. An idle
  // cycle adds -0, which changes no value.
  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam BIT = (row * LANES + lane) * AW_FP_W;

        wire [AW_FP_W-1:0] product;
        wire [AW_FP_W-1:0] sum;

        assign addend[BIT+:AW_FP_W] = hide_q[AW_LAT_BMUL_SPLIT][row] ? {AW_FP_W{1'b0}} : product;

        aw_fp_bf16_mul #(
            .SPLIT(1)
        ) u_mul (
            .clk    (clk),
            .a      (weight[row*AW_BF_W+:AW_BF_W]),
            .b      (value[lane*AW_BF_W+:AW_BF_W]),
            .product(product)
        );

        aw_fp_add #(
            .SPLIT(1)
        ) u_add (
            .clk(clk),
            .a  (clear_q[AW_LAT_BMUL_SPLIT-1] ? {AW_FP_W{1'b0}} : sum),
            .b  (addend[BIT+:AW_FP_W]),
            .sum(sum)
        );

        assign accum[BIT+:AW_FP_W] = sum;
      end
    end
  endgenerate

endmodule
