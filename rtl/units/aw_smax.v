// ============================================================================
// aw_smax.v : online softmax and exp2 lanes
// ============================================================================

module aw_smax #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    qk_sc_wr_en,
    qk_sc_wr_bank,
    qk_sc_wr_addr,
    qk_sc_wr_data,
    qk_page_valid,
    smax_page_ready,
    qk_page_bank,
    qk_page_slot,
    qk_page_ctx,
    qk_page_first,
    qk_page_last,
    qk_page_count,
    qk_page_vscale,
    qk_page_max,
    smax_bank_free,
    smax_bank_free_id,
    smax_pg_valid,
    pv_pg_ready,
    smax_pg_slot,
    smax_pg_ctx,
    smax_pg_first,
    smax_pg_last,
    smax_pg_count,
    smax_pg_alpha,
    smax_pg_m,
    smax_p_valid,
    pv_p_ready,
    smax_p_data,
    smax_p_token,
    smax_p_l
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire qk_sc_wr_en;
  input wire qk_sc_wr_bank;
  input wire [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  input wire [AW_ROW_FP_W-1:0] qk_sc_wr_data;
  input wire qk_page_valid;
  output wire smax_page_ready;
  input wire qk_page_bank;
  input wire [AW_SLOT_W-1:0] qk_page_slot;
  input wire [AW_CTX_W-1:0] qk_page_ctx;
  input wire qk_page_first;
  input wire qk_page_last;
  input wire [AW_COUNT_W-1:0] qk_page_count;
  input wire [AW_FP_W-1:0] qk_page_vscale;
  input wire [AW_ROW_FP_W-1:0] qk_page_max;
  output wire smax_bank_free;
  output wire smax_bank_free_id;
  output wire smax_pg_valid;
  input wire pv_pg_ready;
  output wire [AW_SLOT_W-1:0] smax_pg_slot;
  output wire [AW_CTX_W-1:0] smax_pg_ctx;
  output wire smax_pg_first;
  output wire smax_pg_last;
  output wire [AW_COUNT_W-1:0] smax_pg_count;
  output wire [AW_ROW_FP_W-1:0] smax_pg_alpha;
  output wire [AW_ROW_FP_W-1:0] smax_pg_m;
  output wire smax_p_valid;
  input wire pv_p_ready;
  output wire [AW_ROW_BF_W-1:0] smax_p_data;
  output wire [AW_TOKEN_W-1:0] smax_p_token;
  output wire [AW_ROW_FP_W-1:0] smax_p_l;

  // ---- Placeholder outputs ----
  assign smax_page_ready = 1'b0;
  assign smax_bank_free = 1'b0;
  assign smax_bank_free_id = 1'b0;
  assign smax_pg_valid = 1'b0;
  assign smax_pg_slot = {(AW_SLOT_W) {1'b0}};
  assign smax_pg_ctx = {(AW_CTX_W) {1'b0}};
  assign smax_pg_first = 1'b0;
  assign smax_pg_last = 1'b0;
  assign smax_pg_count = {(AW_COUNT_W) {1'b0}};
  assign smax_pg_alpha = {(AW_ROW_FP_W) {1'b0}};
  assign smax_pg_m = {(AW_ROW_FP_W) {1'b0}};
  assign smax_p_valid = 1'b0;
  assign smax_p_data = {(AW_ROW_BF_W) {1'b0}};
  assign smax_p_token = {(AW_TOKEN_W) {1'b0}};
  assign smax_p_l = {(AW_ROW_FP_W) {1'b0}};

endmodule
