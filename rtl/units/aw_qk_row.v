// ============================================================================
// aw_qk_row.v : one query row, products to scaled score
// ============================================================================

module aw_qk_row (
    clk,
    q_chunk,
    k_chunk,
    hold_pair,
    scale,
    score
);

  `include "aw_params.vh"

  localparam LANES = 32;

  input wire clk;
  input wire [LANES*AW_BF_W-1:0] q_chunk;
  input wire [LANES*AW_BF_W-1:0] k_chunk;
  input wire hold_pair;
  input wire [AW_FP_W-1:0] scale;
  output wire [AW_FP_W-1:0] score;

  // ---- Products ----
  wire [LANES*AW_FP_W-1:0] product;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      aw_fp_bf16_mul #(
          .SPLIT(1)
      ) u_mul (
          .clk    (clk),
          .a      (q_chunk[lane*AW_BF_W+:AW_BF_W]),
          .b      (k_chunk[lane*AW_BF_W+:AW_BF_W]),
          .product(product[lane*AW_FP_W+:AW_FP_W])
      );
    end
  endgenerate

  // ---- Chunk sum ----
  wire [AW_FP_W-1:0] chunk_sum;

  aw_qk_tree u_tree (
      .clk  (clk),
      .terms(product),
      .sum  (chunk_sum)
  );

  // ---- Token combine ----
  // The four chunks of a token leave the tree on consecutive cycles. The
  // pair adder runs every cycle on the last two chunk sums, and its results
  // for chunks 1 and 3 are the two halves of the token.
  reg  [AW_FP_W-1:0] chunk_prev_q;
  wire [AW_FP_W-1:0] pair_sum;
  reg  [AW_FP_W-1:0] pair_low_q;
  wire [AW_FP_W-1:0] token_sum;

  always @(posedge clk) begin
    chunk_prev_q <= chunk_sum;
  end

  aw_fp_add #(
      .SPLIT(1)
  ) u_pair (
      .clk(clk),
      .a  (chunk_prev_q),
      .b  (chunk_sum),
      .sum(pair_sum)
  );

  always @(posedge clk) begin
    if (hold_pair) begin
      pair_low_q <= pair_sum;
    end
  end

  aw_fp_add #(
      .SPLIT(1)
  ) u_token (
      .clk(clk),
      .a  (pair_low_q),
      .b  (pair_sum),
      .sum(token_sum)
  );

  // ---- Page constant ----
  aw_fp_mul #(
      .SPLIT(1)
  ) u_scale (
      .clk    (clk),
      .a      (token_sum),
      .b      (scale),
      .product(score)
  );

endmodule
