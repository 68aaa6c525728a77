// ============================================================================
// aw_append.v : new-token append into the tail page
// ============================================================================

module aw_append #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_desc,
    append_rd_valid,
    fetch_rd_ready,
    append_rd_addr,
    append_rd_beats,
    append_rd_ctx,
    append_rd_urgent,
    append_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
    ptw_tail_valid,
    ptw_tail_ctx,
    ptw_tail_idx,
    ptw_tail_addr,
    ptw_tail_kscale,
    ptw_tail_vscale,
    mask_setup_done,
    sched_q_done,
    sched_abort,
    append_wr_valid,
    out_append_wr_ready,
    append_wr_ctx,
    append_wr_addr,
    append_wr_beats,
    append_wd_valid,
    out_append_wd_ready,
    append_wd_data,
    append_wd_strb,
    append_wd_last,
    out_append_bresp_valid,
    out_append_bresp_err,
    append_ok,
    append_fail,
    append_src_done,
    append_err_valid,
    append_err_ctx,
    append_err_code,
    append_err_rank,
    append_ctx_busy,
    append_sat_count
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
  output wire append_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] append_rd_addr;
  output wire [AW_BEATS_W-1:0] append_rd_beats;
  output wire [AW_CTX_W-1:0] append_rd_ctx;
  output wire append_rd_urgent;
  output wire [AW_USER_W-1:0] append_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  input wire ptw_tail_valid;
  input wire [AW_CTX_W-1:0] ptw_tail_ctx;
  input wire [AW_IDX_W-1:0] ptw_tail_idx;
  input wire [AW_ADDR_W-1:0] ptw_tail_addr;
  input wire [AW_FP_W-1:0] ptw_tail_kscale;
  input wire [AW_FP_W-1:0] ptw_tail_vscale;
  input wire [AW_CTX_NUM-1:0] mask_setup_done;
  input wire [AW_CTX_NUM-1:0] sched_q_done;
  input wire [AW_CTX_NUM-1:0] sched_abort;
  output wire append_wr_valid;
  input wire out_append_wr_ready;
  output wire [AW_CTX_W-1:0] append_wr_ctx;
  output wire [AW_ADDR_W-1:0] append_wr_addr;
  output wire [AW_BEATS_W-1:0] append_wr_beats;
  output wire append_wd_valid;
  input wire out_append_wd_ready;
  output wire [AW_DATA_W-1:0] append_wd_data;
  output wire [AW_STRB_W-1:0] append_wd_strb;
  output wire append_wd_last;
  input wire out_append_bresp_valid;
  input wire out_append_bresp_err;
  output wire [AW_CTX_NUM-1:0] append_ok;
  output wire [AW_CTX_NUM-1:0] append_fail;
  output wire [AW_CTX_NUM-1:0] append_src_done;
  output wire append_err_valid;
  output wire [AW_CTX_W-1:0] append_err_ctx;
  output wire [AW_STATUS_W-1:0] append_err_code;
  output wire [AW_RANK_W-1:0] append_err_rank;
  output wire [AW_CTX_NUM-1:0] append_ctx_busy;
  output wire [AW_CTX_NUM*AW_SAT_W-1:0] append_sat_count;

  // ---- Placeholder outputs ----
  assign append_rd_valid = 1'b0;
  assign append_rd_addr = {(AW_ADDR_W) {1'b0}};
  assign append_rd_beats = {(AW_BEATS_W) {1'b0}};
  assign append_rd_ctx = {(AW_CTX_W) {1'b0}};
  assign append_rd_urgent = 1'b0;
  assign append_rd_user = {(AW_USER_W) {1'b0}};
  assign append_wr_valid = 1'b0;
  assign append_wr_ctx = {(AW_CTX_W) {1'b0}};
  assign append_wr_addr = {(AW_ADDR_W) {1'b0}};
  assign append_wr_beats = {(AW_BEATS_W) {1'b0}};
  assign append_wd_valid = 1'b0;
  assign append_wd_data = {(AW_DATA_W) {1'b0}};
  assign append_wd_strb = {(AW_STRB_W) {1'b0}};
  assign append_wd_last = 1'b0;
  assign append_ok = {(AW_CTX_NUM) {1'b0}};
  assign append_fail = {(AW_CTX_NUM) {1'b0}};
  assign append_src_done = {(AW_CTX_NUM) {1'b0}};
  assign append_err_valid = 1'b0;
  assign append_err_ctx = {(AW_CTX_W) {1'b0}};
  assign append_err_code = {(AW_STATUS_W) {1'b0}};
  assign append_err_rank = {(AW_RANK_W) {1'b0}};
  assign append_ctx_busy = {(AW_CTX_NUM) {1'b0}};
  assign append_sat_count = {(AW_CTX_NUM * AW_SAT_W) {1'b0}};

endmodule
