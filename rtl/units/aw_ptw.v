// ============================================================================
// aw_ptw.v : block-table walk and translation
// ============================================================================

module aw_ptw #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_desc,
    csr_kv_base,
    csr_kv_heads,
    ptw_rd_valid,
    fetch_rd_ready,
    ptw_rd_addr,
    ptw_rd_beats,
    ptw_rd_ctx,
    ptw_rd_urgent,
    ptw_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
    mask_pg_valid,
    ptw_pg_ready,
    mask_pg_ctx,
    mask_pg_page,
    mask_pg_idx,
    mask_pg_count,
    mask_pg_visit,
    mask_pg_last,
    mask_pg_tail,
    mask_pg_end,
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
    sched_abort,
    ptw_ctx_busy
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire csr_start_urgent;
  input wire [AW_DATA_W-1:0] csr_start_desc;
  input wire [AW_ADDR_W-1:0] csr_kv_base;
  input wire [AW_KV_HEADS_W-1:0] csr_kv_heads;
  output wire ptw_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] ptw_rd_addr;
  output wire [AW_BEATS_W-1:0] ptw_rd_beats;
  output wire [AW_CTX_W-1:0] ptw_rd_ctx;
  output wire ptw_rd_urgent;
  output wire [AW_USER_W-1:0] ptw_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  input wire mask_pg_valid;
  output wire ptw_pg_ready;
  input wire [AW_CTX_W-1:0] mask_pg_ctx;
  input wire [AW_PAGE_W-1:0] mask_pg_page;
  input wire [AW_IDX_W-1:0] mask_pg_idx;
  input wire [AW_COUNT_W-1:0] mask_pg_count;
  input wire mask_pg_visit;
  input wire mask_pg_last;
  input wire mask_pg_tail;
  input wire mask_pg_end;
  output wire ptw_pg_valid;
  input wire sched_pg_ready;
  output wire [AW_CTX_W-1:0] ptw_pg_ctx;
  output wire [AW_PAGE_W-1:0] ptw_pg_page;
  output wire [AW_IDX_W-1:0] ptw_pg_idx;
  output wire [AW_COUNT_W-1:0] ptw_pg_count;
  output wire ptw_pg_visit;
  output wire ptw_pg_last;
  output wire ptw_pg_tail;
  output wire ptw_pg_end;
  output wire [AW_ADDR_W-1:0] ptw_pg_addr;
  output wire [AW_FP_W-1:0] ptw_pg_kscale;
  output wire [AW_FP_W-1:0] ptw_pg_vscale;
  output wire [AW_FAULT_W-1:0] ptw_pg_fault;
  output wire ptw_tail_valid;
  output wire [AW_CTX_W-1:0] ptw_tail_ctx;
  output wire [AW_IDX_W-1:0] ptw_tail_idx;
  output wire [AW_ADDR_W-1:0] ptw_tail_addr;
  output wire [AW_FP_W-1:0] ptw_tail_kscale;
  output wire [AW_FP_W-1:0] ptw_tail_vscale;
  input wire [AW_CTX_NUM-1:0] sched_abort;
  output wire [AW_CTX_NUM-1:0] ptw_ctx_busy;

  // ---- Placeholder outputs ----
  assign ptw_rd_valid = 1'b0;
  assign ptw_rd_addr = {(AW_ADDR_W) {1'b0}};
  assign ptw_rd_beats = {(AW_BEATS_W) {1'b0}};
  assign ptw_rd_ctx = {(AW_CTX_W) {1'b0}};
  assign ptw_rd_urgent = 1'b0;
  assign ptw_rd_user = {(AW_USER_W) {1'b0}};
  assign ptw_pg_ready = 1'b0;
  assign ptw_pg_valid = 1'b0;
  assign ptw_pg_ctx = {(AW_CTX_W) {1'b0}};
  assign ptw_pg_page = {(AW_PAGE_W) {1'b0}};
  assign ptw_pg_idx = {(AW_IDX_W) {1'b0}};
  assign ptw_pg_count = {(AW_COUNT_W) {1'b0}};
  assign ptw_pg_visit = 1'b0;
  assign ptw_pg_last = 1'b0;
  assign ptw_pg_tail = 1'b0;
  assign ptw_pg_end = 1'b0;
  assign ptw_pg_addr = {(AW_ADDR_W) {1'b0}};
  assign ptw_pg_kscale = {(AW_FP_W) {1'b0}};
  assign ptw_pg_vscale = {(AW_FP_W) {1'b0}};
  assign ptw_pg_fault = {(AW_FAULT_W) {1'b0}};
  assign ptw_tail_valid = 1'b0;
  assign ptw_tail_ctx = {(AW_CTX_W) {1'b0}};
  assign ptw_tail_idx = {(AW_IDX_W) {1'b0}};
  assign ptw_tail_addr = {(AW_ADDR_W) {1'b0}};
  assign ptw_tail_kscale = {(AW_FP_W) {1'b0}};
  assign ptw_tail_vscale = {(AW_FP_W) {1'b0}};
  assign ptw_ctx_busy = {(AW_CTX_NUM) {1'b0}};

endmodule
