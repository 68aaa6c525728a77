// ============================================================================
// m55_seen.sv : Unit aw_qk as the score banks and aw_smax see it
// ============================================================================

module m55_seen (
    clk,
    rst_n,
    sched_slot_valid,
    qk_slot_ready,
    sched_slot_id,
    sched_slot_ctx,
    sched_slot_first,
    sched_slot_last,
    sched_slot_count,
    sched_slot_j0,
    sched_slot_block_only,
    sched_slot_scale,
    sched_slot_kscale,
    sched_slot_vscale,
    kvbuf_k_ready,
    kvbuf_k_err,
    sched_ctx_err,
    mask_tree_valid,
    mask_tree_ctx,
    mask_tree_rows,
    qk_buf_rd_en,
    qk_buf_rd_slot,
    qk_buf_rd_addr,
    kvbuf_k_rdata,
    qk_k_release,
    qk_k_release_slot,
    qk_k_release_part,
    qk_k_release_drop,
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
    qk_page_skip,
    qk_page_slot,
    qk_page_ctx,
    qk_page_first,
    qk_page_last,
    qk_page_count,
    qk_page_vscale,
    qk_page_tree_rows,
    qk_page_j0,
    qk_page_block_only,
    qk_page_max,
    smax_bank_free,
    smax_bank_free_id
);

  parameter VARIANT = 0;
  parameter ROWS = 2;

  `include "aw_params.vh"

  input wire clk;
  input wire rst_n;
  input wire sched_slot_valid;
  output wire qk_slot_ready;
  input wire [AW_SLOT_W-1:0] sched_slot_id;
  input wire [AW_CTX_W-1:0] sched_slot_ctx;
  input wire sched_slot_first;
  input wire sched_slot_last;
  input wire [AW_COUNT_W-1:0] sched_slot_count;
  input wire [AW_TREE_J0_W-1:0] sched_slot_j0;
  input wire sched_slot_block_only;
  input wire [AW_FP_W-1:0] sched_slot_scale;
  input wire [AW_FP_W-1:0] sched_slot_kscale;
  input wire [AW_FP_W-1:0] sched_slot_vscale;
  input wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_ready;
  input wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_err;
  input wire [AW_CTX_NUM-1:0] sched_ctx_err;
  input wire mask_tree_valid;
  input wire [AW_CTX_W-1:0] mask_tree_ctx;
  input wire [AW_TREE_ROWS_W-1:0] mask_tree_rows;
  output wire qk_buf_rd_en;
  output wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  output wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  input wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  output wire qk_k_release;
  output wire [AW_SLOT_W-1:0] qk_k_release_slot;
  output wire [AW_PARTS-1:0] qk_k_release_part;
  output wire qk_k_release_drop;
  output wire qk_q_rd_en;
  output wire [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  input wire sched_q_rd_gnt;
  input wire sched_q_rd_valid;
  input wire [AW_DATA_W-1:0] sched_q_rd_data;
  output wire qk_sc_wr_en;
  output wire [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank;
  output wire [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  output wire [ROWS * AW_FP_W-1:0] qk_sc_wr_data;
  output wire qk_page_valid;
  input wire smax_page_ready;
  output wire [AW_SCORE_BANK_W-1:0] qk_page_bank;
  output wire qk_page_skip;
  output wire [AW_SLOT_W-1:0] qk_page_slot;
  output wire [AW_CTX_W-1:0] qk_page_ctx;
  output wire qk_page_first;
  output wire qk_page_last;
  output wire [AW_COUNT_W-1:0] qk_page_count;
  output wire [AW_FP_W-1:0] qk_page_vscale;
  output wire [ROWS * AW_TREE_ROW_WORD_W-1:0] qk_page_tree_rows;
  output wire [AW_TREE_J0_W-1:0] qk_page_j0;
  output wire qk_page_block_only;
  output wire [ROWS * AW_FP_W-1:0] qk_page_max;
  input wire smax_bank_free;
  input wire [AW_SCORE_BANK_W-1:0] smax_bank_free_id;

  wire [ROWS*AW_FP_W-1:0] sc_wr_data;

  // The score banks take write data only with its enable, so the data
  // reads as zero without it.
  assign qk_sc_wr_data = qk_sc_wr_en ? sc_wr_data : {(ROWS * AW_FP_W) {1'b0}};

  aw_qk #(
      .VARIANT(VARIANT),
      .ROWS   (ROWS)
  ) u_qk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_slot_valid     (sched_slot_valid),
      .qk_slot_ready        (qk_slot_ready),
      .sched_slot_id        (sched_slot_id),
      .sched_slot_ctx       (sched_slot_ctx),
      .sched_slot_first     (sched_slot_first),
      .sched_slot_last      (sched_slot_last),
      .sched_slot_count     (sched_slot_count),
      .sched_slot_j0        (sched_slot_j0),
      .sched_slot_block_only(sched_slot_block_only),
      .sched_slot_scale     (sched_slot_scale),
      .sched_slot_kscale    (sched_slot_kscale),
      .sched_slot_vscale    (sched_slot_vscale),
      .kvbuf_k_ready        (kvbuf_k_ready),
      .kvbuf_k_err          (kvbuf_k_err),
      .sched_ctx_err        (sched_ctx_err),
      .mask_tree_valid      (mask_tree_valid),
      .mask_tree_ctx        (mask_tree_ctx),
      .mask_tree_rows       (mask_tree_rows),
      .qk_buf_rd_en         (qk_buf_rd_en),
      .qk_buf_rd_slot       (qk_buf_rd_slot),
      .qk_buf_rd_addr       (qk_buf_rd_addr),
      .kvbuf_k_rdata        (kvbuf_k_rdata),
      .qk_k_release         (qk_k_release),
      .qk_k_release_slot    (qk_k_release_slot),
      .qk_k_release_part    (qk_k_release_part),
      .qk_k_release_drop    (qk_k_release_drop),
      .qk_q_rd_en           (qk_q_rd_en),
      .qk_q_rd_addr         (qk_q_rd_addr),
      .sched_q_rd_gnt       (sched_q_rd_gnt),
      .sched_q_rd_valid     (sched_q_rd_valid),
      .sched_q_rd_data      (sched_q_rd_data),
      .qk_sc_wr_en          (qk_sc_wr_en),
      .qk_sc_wr_bank        (qk_sc_wr_bank),
      .qk_sc_wr_addr        (qk_sc_wr_addr),
      .qk_sc_wr_data        (sc_wr_data),
      .qk_page_valid        (qk_page_valid),
      .smax_page_ready      (smax_page_ready),
      .qk_page_bank         (qk_page_bank),
      .qk_page_skip         (qk_page_skip),
      .qk_page_slot         (qk_page_slot),
      .qk_page_ctx          (qk_page_ctx),
      .qk_page_first        (qk_page_first),
      .qk_page_last         (qk_page_last),
      .qk_page_count        (qk_page_count),
      .qk_page_vscale       (qk_page_vscale),
      .qk_page_tree_rows    (qk_page_tree_rows),
      .qk_page_j0           (qk_page_j0),
      .qk_page_block_only   (qk_page_block_only),
      .qk_page_max          (qk_page_max),
      .smax_bank_free       (smax_bank_free),
      .smax_bank_free_id    (smax_bank_free_id)
  );

endmodule
