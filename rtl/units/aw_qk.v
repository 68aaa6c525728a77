// ============================================================================
// aw_qk.v : score array and adder trees
// ============================================================================

module aw_qk #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    sched_slot_valid,
    qk_slot_ready,
    sched_slot_id,
    sched_slot_ctx,
    sched_slot_first,
    sched_slot_last,
    sched_slot_count,
    sched_slot_scale,
    sched_slot_kscale,
    sched_slot_vscale,
    kvbuf_k_ready,
    qk_buf_rd_en,
    qk_buf_rd_slot,
    qk_buf_rd_addr,
    kvbuf_k_rdata,
    qk_k_release,
    qk_k_release_slot,
    qk_q_rd_en,
    qk_q_rd_addr,
    sched_q_rd_gnt,
    sched_q_rd_valid,
    sched_q_rd_data,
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
    smax_bank_free_id
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire sched_slot_valid;
  output wire qk_slot_ready;
  input wire [AW_SLOT_W-1:0] sched_slot_id;
  input wire [AW_CTX_W-1:0] sched_slot_ctx;
  input wire sched_slot_first;
  input wire sched_slot_last;
  input wire [AW_COUNT_W-1:0] sched_slot_count;
  input wire [AW_FP_W-1:0] sched_slot_scale;
  input wire [AW_FP_W-1:0] sched_slot_kscale;
  input wire [AW_FP_W-1:0] sched_slot_vscale;
  input wire [AW_SLOTS-1:0] kvbuf_k_ready;
  output wire qk_buf_rd_en;
  output wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  output wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  input wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  output wire qk_k_release;
  output wire [AW_SLOT_W-1:0] qk_k_release_slot;
  output wire qk_q_rd_en;
  output wire [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  input wire sched_q_rd_gnt;
  input wire sched_q_rd_valid;
  input wire [AW_DATA_W-1:0] sched_q_rd_data;
  output wire qk_sc_wr_en;
  output wire qk_sc_wr_bank;
  output wire [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  output wire [AW_ROW_FP_W-1:0] qk_sc_wr_data;
  output wire qk_page_valid;
  input wire smax_page_ready;
  output wire qk_page_bank;
  output wire [AW_SLOT_W-1:0] qk_page_slot;
  output wire [AW_CTX_W-1:0] qk_page_ctx;
  output wire qk_page_first;
  output wire qk_page_last;
  output wire [AW_COUNT_W-1:0] qk_page_count;
  output wire [AW_FP_W-1:0] qk_page_vscale;
  output wire [AW_ROW_FP_W-1:0] qk_page_max;
  input wire smax_bank_free;
  input wire smax_bank_free_id;

  // ---- Placeholder outputs ----
  assign qk_slot_ready = 1'b0;
  assign qk_buf_rd_en = 1'b0;
  assign qk_buf_rd_slot = {(AW_SLOT_W) {1'b0}};
  assign qk_buf_rd_addr = {(AW_BUF_ADDR_W) {1'b0}};
  assign qk_k_release = 1'b0;
  assign qk_k_release_slot = {(AW_SLOT_W) {1'b0}};
  assign qk_q_rd_en = 1'b0;
  assign qk_q_rd_addr = {(AW_QSTORE_ADDR_W) {1'b0}};
  assign qk_sc_wr_en = 1'b0;
  assign qk_sc_wr_bank = 1'b0;
  assign qk_sc_wr_addr = {(AW_SCORE_ADDR_W) {1'b0}};
  assign qk_sc_wr_data = {(AW_ROW_FP_W) {1'b0}};
  assign qk_page_valid = 1'b0;
  assign qk_page_bank = 1'b0;
  assign qk_page_slot = {(AW_SLOT_W) {1'b0}};
  assign qk_page_ctx = {(AW_CTX_W) {1'b0}};
  assign qk_page_first = 1'b0;
  assign qk_page_last = 1'b0;
  assign qk_page_count = {(AW_COUNT_W) {1'b0}};
  assign qk_page_vscale = {(AW_FP_W) {1'b0}};
  assign qk_page_max = {(AW_ROW_FP_W) {1'b0}};

endmodule
