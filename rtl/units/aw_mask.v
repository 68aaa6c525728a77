// ============================================================================
// aw_mask.v : visited-page generator
// ============================================================================

module aw_mask #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_desc,
    mask_rd_valid,
    fetch_rd_ready,
    mask_rd_addr,
    mask_rd_beats,
    mask_rd_ctx,
    mask_rd_urgent,
    mask_rd_user,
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
    sched_pgq_pop,
    sched_pgq_pop_ctx,
    sched_abort,
    mask_err_valid,
    mask_err_ctx,
    mask_err_code,
    mask_err_rank,
    mask_setup_done,
    mask_ctx_busy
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
  output wire mask_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] mask_rd_addr;
  output wire [AW_BEATS_W-1:0] mask_rd_beats;
  output wire [AW_CTX_W-1:0] mask_rd_ctx;
  output wire mask_rd_urgent;
  output wire [AW_USER_W-1:0] mask_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  output wire mask_pg_valid;
  input wire ptw_pg_ready;
  output wire [AW_CTX_W-1:0] mask_pg_ctx;
  output wire [AW_PAGE_W-1:0] mask_pg_page;
  output wire [AW_IDX_W-1:0] mask_pg_idx;
  output wire [AW_COUNT_W-1:0] mask_pg_count;
  output wire mask_pg_visit;
  output wire mask_pg_last;
  output wire mask_pg_tail;
  output wire mask_pg_end;
  input wire sched_pgq_pop;
  input wire [AW_CTX_W-1:0] sched_pgq_pop_ctx;
  input wire [AW_CTX_NUM-1:0] sched_abort;
  output wire mask_err_valid;
  output wire [AW_CTX_W-1:0] mask_err_ctx;
  output wire [AW_STATUS_W-1:0] mask_err_code;
  output wire [AW_RANK_W-1:0] mask_err_rank;
  output wire [AW_CTX_NUM-1:0] mask_setup_done;
  output wire [AW_CTX_NUM-1:0] mask_ctx_busy;

  // ---- Placeholder outputs ----
  assign mask_rd_valid = 1'b0;
  assign mask_rd_addr = {(AW_ADDR_W) {1'b0}};
  assign mask_rd_beats = {(AW_BEATS_W) {1'b0}};
  assign mask_rd_ctx = {(AW_CTX_W) {1'b0}};
  assign mask_rd_urgent = 1'b0;
  assign mask_rd_user = {(AW_USER_W) {1'b0}};
  assign mask_pg_valid = 1'b0;
  assign mask_pg_ctx = {(AW_CTX_W) {1'b0}};
  assign mask_pg_page = {(AW_PAGE_W) {1'b0}};
  assign mask_pg_idx = {(AW_IDX_W) {1'b0}};
  assign mask_pg_count = {(AW_COUNT_W) {1'b0}};
  assign mask_pg_visit = 1'b0;
  assign mask_pg_last = 1'b0;
  assign mask_pg_tail = 1'b0;
  assign mask_pg_end = 1'b0;
  assign mask_err_valid = 1'b0;
  assign mask_err_ctx = {(AW_CTX_W) {1'b0}};
  assign mask_err_code = {(AW_STATUS_W) {1'b0}};
  assign mask_err_rank = {(AW_RANK_W) {1'b0}};
  assign mask_setup_done = {(AW_CTX_NUM) {1'b0}};
  assign mask_ctx_busy = {(AW_CTX_NUM) {1'b0}};

endmodule
