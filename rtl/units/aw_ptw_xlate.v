// ============================================================================
// aw_ptw_xlate.v : entry check, physical address and output register
// ============================================================================

module aw_ptw_xlate #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_kv_base,
    csr_kv_heads,
    advance,
    in_valid,
    in_ctx,
    in_page,
    in_idx,
    in_count,
    in_visit,
    in_last,
    in_tail,
    in_end,
    in_tree,
    in_need,
    in_head,
    in_bt_entry,
    in_bt_failed,
    in_scales,
    in_sc_failed,
    fault_valid,
    fault_ctx,
    dead,
    kill,
    ptw_pg_valid,
    sched_pg_ready,
    ptw_pg_ctx,
    ptw_pg_page,
    ptw_pg_idx,
    ptw_pg_count,
    ptw_pg_visit,
    ptw_pg_last,
    ptw_pg_tail,
    ptw_pg_end,
    ptw_pg_j0,
    ptw_pg_block_only,
    ptw_pg_addr,
    ptw_pg_kscale,
    ptw_pg_vscale,
    ptw_pg_fault,
    ptw_tail_valid,
    ptw_tail_ctx,
    ptw_tail_idx,
    ptw_tail_addr,
    ptw_tail_kscale,
    ptw_tail_vscale,
    stage_ctx_busy
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  localparam CTX = AW_CTX_NUM;
  localparam PROD_W = AW_PPN_W + AW_KV_HEADS_W;
  localparam STAGES = 4;
  localparam TOKEN_W = AW_CTX_W + AW_PAGE_W + AW_IDX_W + AW_COUNT_W + AW_TOKEN_FLAGS_W +
      AW_TOKEN_TREE_W;
  localparam TREE_LSB = AW_TOKEN_FLAGS_W;
  localparam COUNT_LSB = TREE_LSB + AW_TOKEN_TREE_W;
  localparam ROWS = AW_KV_HEADS_W;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire [AW_ADDR_W-1:0] csr_kv_base;
  input wire [AW_KV_HEADS_W-1:0] csr_kv_heads;
  output wire advance;
  input wire in_valid;
  input wire [AW_CTX_W-1:0] in_ctx;
  input wire [AW_PAGE_W-1:0] in_page;
  input wire [AW_IDX_W-1:0] in_idx;
  input wire [AW_COUNT_W-1:0] in_count;
  input wire in_visit;
  input wire in_last;
  input wire in_tail;
  input wire in_end;
  input wire [AW_TOKEN_TREE_W-1:0] in_tree;
  input wire in_need;
  input wire [AW_HEAD_W-1:0] in_head;
  input wire [AW_BT_ENTRY_W-1:0] in_bt_entry;
  input wire in_bt_failed;
  input wire [AW_SC_ENTRY_W-1:0] in_scales;
  input wire in_sc_failed;
  output wire fault_valid;
  output wire [AW_CTX_W-1:0] fault_ctx;
  input wire [CTX-1:0] dead;
  input wire [CTX-1:0] kill;
  output reg ptw_pg_valid;
  input wire sched_pg_ready;
  output reg [AW_CTX_W-1:0] ptw_pg_ctx;
  output reg [AW_PAGE_W-1:0] ptw_pg_page;
  output reg [AW_IDX_W-1:0] ptw_pg_idx;
  output reg [AW_COUNT_W-1:0] ptw_pg_count;
  output reg ptw_pg_visit;
  output reg ptw_pg_last;
  output reg ptw_pg_tail;
  output reg ptw_pg_end;
  output reg [AW_TREE_J0_W-1:0] ptw_pg_j0;
  output reg ptw_pg_block_only;
  output reg [AW_ADDR_W-1:0] ptw_pg_addr;
  output reg [AW_FP_W-1:0] ptw_pg_kscale;
  output reg [AW_FP_W-1:0] ptw_pg_vscale;
  output reg [AW_FAULT_W-1:0] ptw_pg_fault;
  output wire ptw_tail_valid;
  output wire [AW_CTX_W-1:0] ptw_tail_ctx;
  output wire [AW_IDX_W-1:0] ptw_tail_idx;
  output wire [AW_ADDR_W-1:0] ptw_tail_addr;
  output wire [AW_FP_W-1:0] ptw_tail_kscale;
  output wire [AW_FP_W-1:0] ptw_tail_vscale;
  output wire [CTX-1:0] stage_ctx_busy;

  localparam PAGE_SHIFT = (VARIANT != AW_VARIANT_B16) ? AW_PAGE_SHIFT_I8 : AW_PAGE_SHIFT_B16;

  // ---- Local copies of KV_HEADS and KV_BASE ----
  // Both change only while the block is idle. The copies keep the register
  // file's fan-out out of the product and the address sum.
  reg [AW_KV_HEADS_W-1:0] kv_heads_q;
  reg [AW_ADDR_W-1:0] kv_base_q;

  always @(posedge clk) begin
    kv_heads_q <= csr_kv_heads;
    kv_base_q  <= csr_kv_base;
  end

  // The whole back end moves together. The output register is the only
  // place a token waits for the scheduler.
  assign advance = !ptw_pg_valid || sched_pg_ready;

  // ---- Stage 1: entry check and fault code ----
  reg [STAGES-1:0] stage_valid;
  reg [TOKEN_W-1:0] token_s1;
  reg [AW_FAULT_W-1:0] fault_s1;
  reg [AW_PPN_W-1:0] ppn_s1;
  reg [AW_HEAD_W-1:0] head_s1;
  reg [AW_SC_ENTRY_W-1:0] scales_s1;

  wire entry_valid = in_bt_entry[AW_BT_VALID_BIT];
  wire [AW_FAULT_W-1:0] in_fault = !in_need ? AW_FAULT_NONE :
      (in_bt_failed || in_sc_failed) ? AW_FAULT_BUSERR :
      !entry_valid ? AW_FAULT_PAGE : AW_FAULT_NONE;

  wire in_live = in_valid && !dead[in_ctx] && !kill[in_ctx];

  assign fault_valid = advance && in_live && (in_fault != AW_FAULT_NONE);
  assign fault_ctx   = in_ctx;

  always @(posedge clk) begin
    if (advance) begin
      token_s1  <= {in_ctx, in_page, in_idx, in_count, in_tree, in_visit, in_last, in_tail, in_end};
      fault_s1  <= in_fault;
      ppn_s1    <= in_bt_entry[AW_PPN_W-1:0];
      head_s1   <= in_head;
      scales_s1 <= in_scales;
    end
  end

  // ---- Stage 2: PPN x KV_HEADS in carry-save form ----
  // The nine partial products are reduced by four levels of 3:2 counters to
  // a sum and a carry row. Stage 3 then needs a single carry-propagate add,
  // which keeps both stages short without a faster adder.
  reg [TOKEN_W-1:0] token_s2;
  reg [AW_FAULT_W-1:0] fault_s2;
  reg [PROD_W-1:0] sum_s2;
  reg [PROD_W-1:0] carry_s2;
  reg [AW_HEAD_W-1:0] head_s2;
  reg [AW_SC_ENTRY_W-1:0] scales_s2;

  function [PROD_W-1:0] csa_sum;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] d;
    csa_sum = a ^ b ^ d;
  endfunction

  function [PROD_W-1:0] csa_carry;
    input [PROD_W-1:0] a;
    input [PROD_W-1:0] b;
    input [PROD_W-1:0] d;
    csa_carry = ((a & b) | (a & d) | (b & d)) << 1;
  endfunction

  wire [PROD_W-1:0] row[0:ROWS-1];

  genvar k;
  generate
    for (k = 0; k < ROWS; k = k + 1) begin : g_row
      assign row[k] = {{(PROD_W - AW_PPN_W) {1'b0}}, ppn_s1 & {AW_PPN_W{kv_heads_q[k]}}} << k;
    end
  endgenerate

  // Level 1: nine rows to six
  wire [PROD_W-1:0] l1_sum_a = csa_sum(row[0], row[1], row[2]);
  wire [PROD_W-1:0] l1_carry_a = csa_carry(row[0], row[1], row[2]);
  wire [PROD_W-1:0] l1_sum_b = csa_sum(row[3], row[4], row[5]);
  wire [PROD_W-1:0] l1_carry_b = csa_carry(row[3], row[4], row[5]);
  wire [PROD_W-1:0] l1_sum_c = csa_sum(row[6], row[7], row[8]);
  wire [PROD_W-1:0] l1_carry_c = csa_carry(row[6], row[7], row[8]);

  // Level 2: six rows to four
  wire [PROD_W-1:0] l2_sum_a = csa_sum(l1_sum_a, l1_carry_a, l1_sum_b);
  wire [PROD_W-1:0] l2_carry_a = csa_carry(l1_sum_a, l1_carry_a, l1_sum_b);
  wire [PROD_W-1:0] l2_sum_b = csa_sum(l1_carry_b, l1_sum_c, l1_carry_c);
  wire [PROD_W-1:0] l2_carry_b = csa_carry(l1_carry_b, l1_sum_c, l1_carry_c);

  // Levels 3 and 4: four rows to two
  wire [PROD_W-1:0] l3_sum = csa_sum(l2_sum_a, l2_carry_a, l2_sum_b);
  wire [PROD_W-1:0] l3_carry = csa_carry(l2_sum_a, l2_carry_a, l2_sum_b);
  wire [PROD_W-1:0] l4_sum = csa_sum(l3_sum, l3_carry, l2_carry_b);
  wire [PROD_W-1:0] l4_carry = csa_carry(l3_sum, l3_carry, l2_carry_b);

  always @(posedge clk) begin
    if (advance) begin
      token_s2  <= token_s1;
      fault_s2  <= fault_s1;
      sum_s2    <= l4_sum;
      carry_s2  <= l4_carry;
      head_s2   <= head_s1;
      scales_s2 <= scales_s1;
    end
  end

  // ---- Stage 3: page index ----
  reg [TOKEN_W-1:0] token_s3;
  reg [AW_FAULT_W-1:0] fault_s3;
  reg [PROD_W-1:0] index_s3;
  reg [AW_SC_ENTRY_W-1:0] scales_s3;

  always @(posedge clk) begin
    if (advance) begin
      token_s3  <= token_s2;
      fault_s3  <= fault_s2;
      index_s3  <= sum_s2 + carry_s2 + {{(PROD_W - AW_HEAD_W) {1'b0}}, head_s2};
      scales_s3 <= scales_s2;
    end
  end

  // ---- Stage 4: page address ----
  // The page address wraps at 2^48, so the index bits above it are dropped.
  wire [AW_ADDR_W-1:0] index_shifted = {index_s3[AW_ADDR_W-PAGE_SHIFT-1:0], {(PAGE_SHIFT) {1'b0}}};
  wire index_unused = &{1'b0, index_s3[PROD_W-1:AW_ADDR_W-PAGE_SHIFT]};
  wire [AW_ADDR_W-1:0] page_addr = kv_base_q + index_shifted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid  <= {STAGES{1'b0}};
      ptw_pg_valid <= 1'b0;
    end else begin
      if (advance) begin
        stage_valid[0] <= in_live;
        stage_valid[1] <= stage_valid[0] && !kill[token_s1[TOKEN_W-1-:AW_CTX_W]];
        stage_valid[2] <= stage_valid[1] && !kill[token_s2[TOKEN_W-1-:AW_CTX_W]];
        stage_valid[3] <= stage_valid[2] && !kill[token_s3[TOKEN_W-1-:AW_CTX_W]];
        ptw_pg_valid   <= stage_valid[3];
      end
    end
  end

  // ---- Output register ----
  reg [TOKEN_W-1:0] token_s4;
  reg [AW_FAULT_W-1:0] fault_s4;
  reg [AW_ADDR_W-1:0] addr_s4;
  reg [AW_SC_ENTRY_W-1:0] scales_s4;

  wire [AW_TOKEN_TREE_W-1:0] tree_s4 = token_s4[TREE_LSB+:AW_TOKEN_TREE_W];

  always @(posedge clk) begin
    if (advance) begin
      token_s4 <= token_s3;
      fault_s4 <= fault_s3;
      addr_s4 <= page_addr;
      scales_s4 <= scales_s3;
      {ptw_pg_ctx, ptw_pg_page, ptw_pg_idx, ptw_pg_count} <= token_s4[TOKEN_W-1:COUNT_LSB];
      ptw_pg_j0 <= tree_s4[AW_TOKEN_J0_LSB+:AW_TREE_J0_W];
      ptw_pg_block_only <= tree_s4[AW_TOKEN_BLOCK_ONLY_BIT];
      {ptw_pg_visit, ptw_pg_last, ptw_pg_tail, ptw_pg_end} <= token_s4[TREE_LSB-1:0];
      ptw_pg_fault <= fault_s4;
      ptw_pg_addr <= ((fault_s4 == AW_FAULT_NONE) && (token_s4[AW_FLAG_VISIT] || token_s4[AW_FLAG_TAIL])) ? addr_s4 : {AW_ADDR_W{1'b0}};
      if ((VARIANT != AW_VARIANT_B16) && (token_s4[AW_FLAG_VISIT] || token_s4[AW_FLAG_TAIL])) begin
        ptw_pg_kscale <= scales_s4[AW_SC_K_LSB+:AW_FP_W];
        ptw_pg_vscale <= scales_s4[AW_SC_V_LSB+:AW_FP_W];
      end else begin
        ptw_pg_kscale <= AW_FP_ONE;
        ptw_pg_vscale <= AW_FP_ONE;
      end
    end
  end

  // ---- Tail handover ----
  assign ptw_tail_valid  = ptw_pg_valid && sched_pg_ready && ptw_pg_tail && (ptw_pg_fault == AW_FAULT_NONE);
  assign ptw_tail_ctx = ptw_pg_ctx;
  assign ptw_tail_idx = ptw_pg_idx;
  assign ptw_tail_addr = ptw_pg_addr;
  assign ptw_tail_kscale = ptw_pg_kscale;
  assign ptw_tail_vscale = ptw_pg_vscale;

  // ---- Tokens occupied ----
  reg [CTX-1:0] occupied;
  integer c;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      occupied[c] = (stage_valid[0] && (token_s1[TOKEN_W-1-:AW_CTX_W] == c[AW_CTX_W-1:0])) ||
          (stage_valid[1] && (token_s2[TOKEN_W-1-:AW_CTX_W] == c[AW_CTX_W-1:0])) ||
          (stage_valid[2] && (token_s3[TOKEN_W-1-:AW_CTX_W] == c[AW_CTX_W-1:0])) ||
          (stage_valid[3] && (token_s4[TOKEN_W-1-:AW_CTX_W] == c[AW_CTX_W-1:0])) ||
          (ptw_pg_valid && (ptw_pg_ctx == c[AW_CTX_W-1:0]));
    end
  end

  assign stage_ctx_busy = occupied;

endmodule
