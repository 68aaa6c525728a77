// ============================================================================
// aw_merge.v : merge jobs, control and accumulator parts
// ============================================================================

module aw_merge (
    clk,
    rst_n,
    sched_merge_valid,
    sched_merge_ctx,
    sched_merge_urgent,
    sched_merge_count,
    sched_merge_list,
    merge_rd_valid,
    fetch_rd_ready,
    merge_rd_addr,
    merge_rd_beats,
    merge_rd_ctx,
    merge_rd_urgent,
    merge_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
    merge_dr_valid,
    fetch_dr_ready,
    merge_dr_addr,
    merge_dr_beats,
    merge_dr_ctx,
    merge_dr_urgent,
    merge_dr_buf,
    merge_dr_offset,
    fetch_mbuf_wr_en,
    fetch_mbuf_wr_buf,
    fetch_mbuf_wr_addr,
    fetch_mbuf_wr_data,
    fetch_mbuf_wr_err,
    merge_err_valid,
    merge_err_ctx,
    merge_err_code,
    merge_err_rank,
    merge_done,
    merge_done_ctx,
    merge_done_ok,
    merge_out_valid,
    out_merge_ready,
    merge_out_ctx,
    merge_out_row,
    merge_out_chunk,
    merge_out_data,
    merge_out_last,
    merge_out_m,
    merge_out_l
);

  `include "aw_params.vh"
  `include "aw_codes.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire sched_merge_valid;
  input wire [AW_CTX_W-1:0] sched_merge_ctx;
  input wire sched_merge_urgent;
  input wire [AW_MERGE_K_W-1:0] sched_merge_count;
  input wire [AW_ADDR_W-1:0] sched_merge_list;
  output wire merge_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] merge_rd_addr;
  output wire [AW_BEATS_W-1:0] merge_rd_beats;
  output wire [AW_CTX_W-1:0] merge_rd_ctx;
  output wire merge_rd_urgent;
  output wire [AW_USER_W-1:0] merge_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  output wire merge_dr_valid;
  input wire fetch_dr_ready;
  output wire [AW_ADDR_W-1:0] merge_dr_addr;
  output wire [AW_BEATS_W-1:0] merge_dr_beats;
  output wire [AW_CTX_W-1:0] merge_dr_ctx;
  output wire merge_dr_urgent;
  output wire [AW_MERGE_BUF_W-1:0] merge_dr_buf;
  output wire [AW_MERGE_BUF_ADDR_W-1:0] merge_dr_offset;
  input wire fetch_mbuf_wr_en;
  input wire [AW_MERGE_BUF_W-1:0] fetch_mbuf_wr_buf;
  input wire [AW_MERGE_BUF_ADDR_W-1:0] fetch_mbuf_wr_addr;
  input wire [AW_DATA_W-1:0] fetch_mbuf_wr_data;
  input wire fetch_mbuf_wr_err;
  output wire merge_err_valid;
  output wire [AW_CTX_W-1:0] merge_err_ctx;
  output wire [AW_STATUS_W-1:0] merge_err_code;
  output wire [AW_RANK_W-1:0] merge_err_rank;
  output wire merge_done;
  output wire [AW_CTX_W-1:0] merge_done_ctx;
  output wire merge_done_ok;
  output wire merge_out_valid;
  input wire out_merge_ready;
  output wire [AW_CTX_W-1:0] merge_out_ctx;
  output wire [AW_ROW_W-1:0] merge_out_row;
  output wire [AW_CHUNK_W-1:0] merge_out_chunk;
  output wire [AW_ACC_W-1:0] merge_out_data;
  output wire merge_out_last;
  output wire [AW_ROW_FP_W-1:0] merge_out_m;
  output wire [AW_ROW_FP_W-1:0] merge_out_l;

  // ---- Between the parts ----
  wire ctl_cmd_valid;
  wire acc_cmd_ready;
  wire ctl_cmd_end;
  wire ctl_cmd_ok;
  wire [AW_CTX_W-1:0] ctl_cmd_ctx;
  wire [AW_MERGE_BUF_W-1:0] ctl_cmd_buf;
  wire [AW_ROW_FP_W-1:0] ctl_cmd_lse;
  wire acc_buf_rd_en;
  wire [AW_MERGE_BUF_W-1:0] acc_buf_rd_buf;
  wire [AW_MERGE_BUF_ADDR_W-1:0] acc_buf_rd_addr;
  wire [AW_DATA_W-1:0] ctl_buf_rd_data;
  wire [AW_MERGE_BUFS-1:0] ctl_buf_computing;
  wire acc_buf_release;
  wire [AW_MERGE_BUF_W-1:0] acc_buf_release_buf;
  wire acc_done;
  wire [AW_CTX_W-1:0] acc_done_ctx;

  // ==========================================================================
  // ---- Control part ----
  // ==========================================================================
  aw_merge_ctl u_ctl (
      .clk(clk),
      .rst_n(rst_n),
      .sched_merge_valid(sched_merge_valid),
      .sched_merge_ctx(sched_merge_ctx),
      .sched_merge_urgent(sched_merge_urgent),
      .sched_merge_count(sched_merge_count),
      .sched_merge_list(sched_merge_list),
      .merge_rd_valid(merge_rd_valid),
      .fetch_rd_ready(fetch_rd_ready),
      .merge_rd_addr(merge_rd_addr),
      .merge_rd_beats(merge_rd_beats),
      .merge_rd_ctx(merge_rd_ctx),
      .merge_rd_urgent(merge_rd_urgent),
      .merge_rd_user(merge_rd_user),
      .fetch_rd_valid(fetch_rd_valid),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .merge_dr_valid(merge_dr_valid),
      .fetch_dr_ready(fetch_dr_ready),
      .merge_dr_addr(merge_dr_addr),
      .merge_dr_beats(merge_dr_beats),
      .merge_dr_ctx(merge_dr_ctx),
      .merge_dr_urgent(merge_dr_urgent),
      .merge_dr_buf(merge_dr_buf),
      .merge_dr_offset(merge_dr_offset),
      .fetch_mbuf_wr_en(fetch_mbuf_wr_en),
      .fetch_mbuf_wr_buf(fetch_mbuf_wr_buf),
      .fetch_mbuf_wr_addr(fetch_mbuf_wr_addr),
      .fetch_mbuf_wr_data(fetch_mbuf_wr_data),
      .fetch_mbuf_wr_err(fetch_mbuf_wr_err),
      .merge_err_valid(merge_err_valid),
      .merge_err_ctx(merge_err_ctx),
      .merge_err_code(merge_err_code),
      .merge_err_rank(merge_err_rank),
      .merge_done(merge_done),
      .merge_done_ctx(merge_done_ctx),
      .merge_done_ok(merge_done_ok),
      .ctl_cmd_valid(ctl_cmd_valid),
      .acc_cmd_ready(acc_cmd_ready),
      .ctl_cmd_end(ctl_cmd_end),
      .ctl_cmd_ok(ctl_cmd_ok),
      .ctl_cmd_ctx(ctl_cmd_ctx),
      .ctl_cmd_buf(ctl_cmd_buf),
      .ctl_cmd_lse(ctl_cmd_lse),
      .acc_buf_rd_en(acc_buf_rd_en),
      .acc_buf_rd_buf(acc_buf_rd_buf),
      .acc_buf_rd_addr(acc_buf_rd_addr),
      .ctl_buf_rd_data(ctl_buf_rd_data),
      .ctl_buf_computing(ctl_buf_computing),
      .acc_buf_release(acc_buf_release),
      .acc_buf_release_buf(acc_buf_release_buf),
      .acc_done(acc_done),
      .acc_done_ctx(acc_done_ctx)
  );

  // ==========================================================================
  // ---- Accumulator part ----
  // ==========================================================================
  aw_merge_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_cmd_valid(ctl_cmd_valid),
      .acc_cmd_ready(acc_cmd_ready),
      .ctl_cmd_end(ctl_cmd_end),
      .ctl_cmd_ok(ctl_cmd_ok),
      .ctl_cmd_ctx(ctl_cmd_ctx),
      .ctl_cmd_buf(ctl_cmd_buf),
      .ctl_cmd_lse(ctl_cmd_lse),
      .acc_buf_rd_en(acc_buf_rd_en),
      .acc_buf_rd_buf(acc_buf_rd_buf),
      .acc_buf_rd_addr(acc_buf_rd_addr),
      .ctl_buf_rd_data(ctl_buf_rd_data),
      .ctl_buf_computing(ctl_buf_computing),
      .acc_buf_release(acc_buf_release),
      .acc_buf_release_buf(acc_buf_release_buf),
      .acc_done(acc_done),
      .acc_done_ctx(acc_done_ctx),
      .merge_out_valid(merge_out_valid),
      .out_merge_ready(out_merge_ready),
      .merge_out_ctx(merge_out_ctx),
      .merge_out_row(merge_out_row),
      .merge_out_chunk(merge_out_chunk),
      .merge_out_data(merge_out_data),
      .merge_out_last(merge_out_last),
      .merge_out_m(merge_out_m),
      .merge_out_l(merge_out_l)
  );

endmodule
