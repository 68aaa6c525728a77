// ============================================================================
// aw_qk_tree.v : 32-input pipelined FP32 adder tree
// ============================================================================

module aw_qk_tree (
    clk,
    terms,
    sum
);

  `include "aw_params.vh"

  localparam LEAVES = 32;
  localparam NODES = 2 * LEAVES - 1;
  localparam FIRST_LEAF = LEAVES - 1;

  input wire clk;
  input wire [LEAVES*AW_FP_W-1:0] terms;
  output wire [AW_FP_W-1:0] sum;

  // ---- Heap-ordered nodes ----
  // Node i adds nodes 2i+1 and 2i+2, and every leaf sits at depth five, so
  // all paths through the tree have the same latency.
  wire [AW_FP_W-1:0] node[0:NODES-1];

  genvar i;
  generate
    for (i = 0; i < LEAVES; i = i + 1) begin : g_leaf
      assign node[FIRST_LEAF+i] = terms[i*AW_FP_W+:AW_FP_W];
    end

    for (i = 0; i < FIRST_LEAF; i = i + 1) begin : g_node
      aw_fp_add #(
          .SPLIT(1)
      ) u_add (
          .clk(clk),
          .a  (node[2*i+1]),
          .b  (node[2*i+2]),
          .sum(node[i])
      );
    end
  endgenerate

  assign sum = node[0];

endmodule
