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
    csr_start_alone,
    csr_start_desc,
    mask_rd_valid,
    fetch_rd_ready,
    mask_rd_addr,
    mask_rd_beats,
    mask_rd_ctx,
    mask_rd_urgent,
    mask_rd_user,
    mask_rd_ahead,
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
    mask_pg_j0,
    mask_pg_block_only,
    mask_hint_valid,
    mask_hint_page,
    sched_pgq_pop,
    sched_pgq_pop_ctx,
    sched_abort,
    mask_err_valid,
    mask_err_ctx,
    mask_err_code,
    mask_err_rank,
    mask_tree_valid,
    mask_tree_ctx,
    mask_tree_rows,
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
  input wire csr_start_alone;
  input wire [AW_DATA_W-1:0] csr_start_desc;
  output wire mask_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] mask_rd_addr;
  output wire [AW_BEATS_W-1:0] mask_rd_beats;
  output wire [AW_CTX_W-1:0] mask_rd_ctx;
  output wire mask_rd_urgent;
  output wire [AW_USER_W-1:0] mask_rd_user;
  output wire mask_rd_ahead;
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
  output wire [AW_TREE_J0_W-1:0] mask_pg_j0;
  output wire mask_pg_block_only;
  output wire [AW_CTX_NUM-1:0] mask_hint_valid;
  output wire [AW_CTX_NUM*AW_PAGE_W-1:0] mask_hint_page;
  input wire sched_pgq_pop;
  input wire [AW_CTX_W-1:0] sched_pgq_pop_ctx;
  input wire [AW_CTX_NUM-1:0] sched_abort;
  output wire mask_err_valid;
  output wire [AW_CTX_W-1:0] mask_err_ctx;
  output wire [AW_STATUS_W-1:0] mask_err_code;
  output wire [AW_RANK_W-1:0] mask_err_rank;
  output wire mask_tree_valid;
  output wire [AW_CTX_W-1:0] mask_tree_ctx;
  output wire [AW_TREE_ROWS_W-1:0] mask_tree_rows;
  output wire [AW_CTX_NUM-1:0] mask_setup_done;
  output wire [AW_CTX_NUM-1:0] mask_ctx_busy;

  localparam CTX = AW_CTX_NUM;
  localparam GLOBALS = AW_MH_GLOBALS;

  // ---- Start fields ----
  wire [AW_CTX_LEN_W-1:0] start_len = csr_start_desc[AW_DESC_LEN_LSB+:AW_CTX_LEN_W];
  wire start_append = csr_start_desc[AW_DESC_APPEND_BIT];
  wire start_q_first = csr_start_urgent & start_append & ~csr_start_alone;
  wire [AW_ADDR_W-1:0] start_addr = csr_start_desc[AW_DESC_MASKADDR_LSB+:AW_ADDR_W];
  wire start_len_zero = start_len == {AW_CTX_LEN_W{1'b0}};
  wire [AW_CTX_LEN_W-2:0] start_len_less = start_len[AW_CTX_LEN_W-2:0] - 1'b1;
  wire [AW_PAGE_W-1:0] start_qp = start_len_less[AW_TOKEN_W+:AW_PAGE_W];
  wire [AW_COUNT_W-1:0] start_qcount = {1'b0, start_len_less[AW_TOKEN_W-1:0]} + 1'b1;
  wire start_tree = csr_start_desc[AW_DESC_TREE_BIT];
  wire [AW_TREE_T_W-1:0] start_tree_limit = (|start_len[AW_CTX_LEN_W-1:AW_TREE_NODE_W]) ?
      AW_TREE_T_MAX[AW_TREE_T_W-1:0] : {1'b0, start_len[AW_TREE_NODE_W-1:0]};

  // ---- Setup ----
  wire [CTX-1:0] cfg_valid;
  wire cfg_win_en;
  wire [AW_MH_W_W-1:0] cfg_window;
  wire [AW_MASK_DIL_W-1:0] cfg_dil_n;
  wire [AW_MASK_DIL_W-1:0] cfg_dil_d;
  wire [AW_MH_G_W-1:0] cfg_globals_n;
  wire [GLOBALS*AW_PAGE_W-1:0] cfg_globals;
  wire [AW_TREE_T_W-1:0] cfg_tree_t;
  wire load_valid;
  wire [AW_CTX_W-1:0] load_ctx;
  wire [AW_MH_SUMMARY_W-1:0] load_summary;
  wire flag_valid;
  wire [AW_CTX_W-1:0] flag_ctx;
  wire [AW_MASK_SLOT_W-1:0] flag_line;
  wire [AW_MASK_LINE_LEAVES-1:0] flag_any;
  wire [AW_MASK_LINE_LEAVES-1:0] flag_masked;
  wire scan_valid;
  wire [AW_CTX_W-1:0] scan_ctx;
  wire [AW_MASK_LEAVES_W-1:0] scan_leaves;
  wire scan_qbit;
  wire [CTX-1:0] scan_done;
  wire store_valid;
  wire [AW_CTX_W-1:0] store_ctx;
  wire [AW_MASK_SLOT_W-1:0] store_line;
  wire [AW_DATA_W-1:0] store_data;
  wire [CTX-1:0] setup_busy;

  aw_mask_setup u_setup (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (csr_start_valid),
      .start_ctx       (csr_start_ctx),
      .start_urgent    (csr_start_urgent),
      .start_q_first   (start_q_first),
      .start_len_zero  (start_len_zero),
      .start_qp        (start_qp),
      .start_addr      (start_addr),
      .start_tree      (start_tree),
      .start_tree_limit(start_tree_limit),
      .cancel          (sched_abort),
      .mask_rd_valid   (mask_rd_valid),
      .fetch_rd_ready  (fetch_rd_ready),
      .mask_rd_addr    (mask_rd_addr),
      .mask_rd_beats   (mask_rd_beats),
      .mask_rd_ctx     (mask_rd_ctx),
      .mask_rd_urgent  (mask_rd_urgent),
      .mask_rd_user    (mask_rd_user),
      .mask_rd_ahead   (mask_rd_ahead),
      .fetch_rd_valid  (fetch_rd_valid),
      .fetch_rd_data   (fetch_rd_data),
      .fetch_rd_err    (fetch_rd_err),
      .fetch_rd_last   (fetch_rd_last),
      .fetch_rd_ctx    (fetch_rd_ctx),
      .fetch_rd_user   (fetch_rd_user),
      .fetch_rd_beat   (fetch_rd_beat),
      .mask_err_valid  (mask_err_valid),
      .mask_err_ctx    (mask_err_ctx),
      .mask_err_code   (mask_err_code),
      .mask_err_rank   (mask_err_rank),
      .cfg_valid       (cfg_valid),
      .cfg_win_en      (cfg_win_en),
      .cfg_window      (cfg_window),
      .cfg_dil_n       (cfg_dil_n),
      .cfg_dil_d       (cfg_dil_d),
      .cfg_globals_n   (cfg_globals_n),
      .cfg_globals     (cfg_globals),
      .cfg_tree_t      (cfg_tree_t),
      .load_valid      (load_valid),
      .load_ctx        (load_ctx),
      .load_summary    (load_summary),
      .flag_valid      (flag_valid),
      .flag_ctx        (flag_ctx),
      .flag_line       (flag_line),
      .flag_any        (flag_any),
      .flag_masked     (flag_masked),
      .scan_valid      (scan_valid),
      .scan_ctx        (scan_ctx),
      .scan_leaves     (scan_leaves),
      .scan_qbit       (scan_qbit),
      .scan_done       (scan_done),
      .store_valid     (store_valid),
      .store_ctx       (store_ctx),
      .store_line      (store_line),
      .store_data      (store_data),
      .mask_tree_valid (mask_tree_valid),
      .mask_tree_ctx   (mask_tree_ctx),
      .mask_tree_rows  (mask_tree_rows),
      .setup_done      (mask_setup_done),
      .busy            (setup_busy)
  );

  // ---- Leaf store and bitmap producer ----
  wire [CTX-1:0] leaf_valid;
  wire [CTX*AW_MASK_GROUP_W-1:0] leaf_group;
  wire [CTX*AW_LEAF_W-1:0] leaf_bits;
  wire [CTX-1:0] leaf_pop;
  wire [CTX-1:0] bitmap_done;
  wire [CTX-1:0] bitmap_busy;

  aw_mask_bmap u_bmap (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (csr_start_valid),
      .start_ctx   (csr_start_ctx),
      .start_qp    (start_qp),
      .load_valid  (load_valid),
      .load_ctx    (load_ctx),
      .load_summary(load_summary),
      .flag_valid  (flag_valid),
      .flag_ctx    (flag_ctx),
      .flag_line   (flag_line),
      .flag_any    (flag_any),
      .flag_masked (flag_masked),
      .scan_valid  (scan_valid),
      .scan_ctx    (scan_ctx),
      .scan_leaves (scan_leaves),
      .scan_qbit   (scan_qbit),
      .store_valid (store_valid),
      .store_ctx   (store_ctx),
      .store_line  (store_line),
      .store_data  (store_data),
      .cancel      (sched_abort),
      .scan_done   (scan_done),
      .leaf_valid  (leaf_valid),
      .leaf_group  (leaf_group),
      .leaf_bits   (leaf_bits),
      .leaf_pop    (leaf_pop),
      .bitmap_done (bitmap_done),
      .busy        (bitmap_busy)
  );

  // ---- Page generators ----
  wire [CTX-1:0] tok_valid;
  wire [CTX-1:0] tok_take;
  wire [AW_PAGE_W-1:0] tok_page[0:CTX-1];
  wire [AW_IDX_W-1:0] tok_idx[0:CTX-1];
  wire [AW_COUNT_W-1:0] tok_count[0:CTX-1];
  wire [CTX-1:0] tok_visit;
  wire [CTX-1:0] tok_last;
  wire [CTX-1:0] tok_tail;
  wire [CTX-1:0] tok_end;
  wire [AW_TREE_J0_W-1:0] tok_j0[0:CTX-1];
  wire [CTX-1:0] tok_block_only;
  wire [CTX-1:0] gen_busy;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_gen
      aw_mask_gen u_gen (
          .clk           (clk),
          .rst_n         (rst_n),
          .start_valid   (csr_start_valid && (csr_start_ctx == ctx)),
          .start_len_zero(start_len_zero),
          .start_qp      (start_qp),
          .start_qcount  (start_qcount),
          .start_append  (start_append),
          .start_tree    (start_tree),
          .cfg_valid     (cfg_valid[ctx]),
          .cfg_win_en    (cfg_win_en),
          .cfg_window    (cfg_window),
          .cfg_dil_n     (cfg_dil_n),
          .cfg_dil_d     (cfg_dil_d),
          .cfg_globals_n (cfg_globals_n),
          .cfg_globals   (cfg_globals),
          .cfg_tree_t    (cfg_tree_t),
          .setup_done    (mask_setup_done[ctx]),
          .cancel        (sched_abort[ctx]),
          .leaf_valid    (leaf_valid[ctx]),
          .leaf_group    (leaf_group[ctx*AW_MASK_GROUP_W+:AW_MASK_GROUP_W]),
          .leaf_bits     (leaf_bits[ctx*AW_LEAF_W+:AW_LEAF_W]),
          .leaf_pop      (leaf_pop[ctx]),
          .bitmap_done   (bitmap_done[ctx]),
          .tok_valid     (tok_valid[ctx]),
          .tok_take      (tok_take[ctx]),
          .tok_page      (tok_page[ctx]),
          .tok_idx       (tok_idx[ctx]),
          .tok_count     (tok_count[ctx]),
          .tok_visit     (tok_visit[ctx]),
          .tok_last      (tok_last[ctx]),
          .tok_tail      (tok_tail[ctx]),
          .tok_end       (tok_end[ctx]),
          .tok_j0        (tok_j0[ctx]),
          .tok_block_only(tok_block_only[ctx]),
          .hint_valid    (mask_hint_valid[ctx]),
          .hint_page     (mask_hint_page[ctx*AW_PAGE_W+:AW_PAGE_W]),
          .busy          (gen_busy[ctx])
      );
    end
  endgenerate

  // ---- Credits ----
  reg [AW_PGQ_CREDIT_W-1:0] credit[0:CTX-1];
  reg [CTX-1:0] urgent;
  integer c;

  // ---- Output arbiter: urgent first, then round robin ----
  reg [CTX-1:0] eligible;
  reg [AW_CTX_W-1:0] rr_next;
  reg [AW_CTX_W-1:0] rr_ctx;
  reg grant;
  reg grant_urgent;
  reg [AW_CTX_W-1:0] grant_ctx;
  integer offset;

  reg out_valid;
  wire out_free = !out_valid || ptw_pg_ready;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      eligible[c] = tok_valid[c] && (credit[c] != {AW_PGQ_CREDIT_W{1'b0}}) && !sched_abort[c];
    end
    grant = 1'b0;
    grant_urgent = 1'b0;
    grant_ctx = rr_next;
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (eligible[rr_ctx]) begin
        grant = out_free;
        grant_ctx = rr_ctx;
      end
    end
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (eligible[rr_ctx] && urgent[rr_ctx]) begin
        grant_urgent = 1'b1;
        grant_ctx = rr_ctx;
      end
    end
  end

  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_take
      assign tok_take[ctx] = grant && (grant_ctx == ctx);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      rr_next   <= {AW_CTX_W{1'b0}};
      urgent    <= {CTX{1'b0}};
      for (c = 0; c < CTX; c = c + 1) begin
        credit[c] <= {AW_PGQ_CREDIT_W{1'b0}};
      end
    end else begin
      if (grant) begin
        out_valid <= 1'b1;
        if (!grant_urgent) begin
          rr_next <= grant_ctx + 1'b1;
        end
      end else if (ptw_pg_ready) begin
        out_valid <= 1'b0;
      end
      for (c = 0; c < CTX; c = c + 1) begin
        if (csr_start_valid && (csr_start_ctx == c[AW_CTX_W-1:0])) begin
          credit[c] <= AW_PGQ_DEPTH[AW_PGQ_CREDIT_W-1:0];
          urgent[c] <= csr_start_urgent;
        end else begin
          credit[c] <= credit[c] - {{(AW_PGQ_CREDIT_W - 1) {1'b0}}, tok_take[c]} +
              {{(AW_PGQ_CREDIT_W - 1) {1'b0}}, sched_pgq_pop && (sched_pgq_pop_ctx == c[AW_CTX_W-1:0])};
        end
      end
    end
  end

  // ---- Output register ----
  reg [AW_CTX_W-1:0] out_ctx;
  reg [AW_PAGE_W-1:0] out_page;
  reg [AW_IDX_W-1:0] out_idx;
  reg [AW_COUNT_W-1:0] out_count;
  reg out_visit;
  reg out_last;
  reg out_tail;
  reg out_end;
  reg [AW_TREE_J0_W-1:0] out_j0;
  reg out_block_only;

  always @(posedge clk) begin
    if (grant) begin
      out_ctx   <= grant_ctx;
      out_page  <= tok_page[grant_ctx];
      out_idx   <= tok_idx[grant_ctx];
      out_count <= tok_count[grant_ctx];
      out_visit <= tok_visit[grant_ctx];
      out_last  <= tok_last[grant_ctx];
      out_tail  <= tok_tail[grant_ctx];
      out_end   <= tok_end[grant_ctx];
      out_j0    <= tok_j0[grant_ctx];
      out_block_only <= tok_block_only[grant_ctx];
    end
  end

  assign mask_pg_valid = out_valid;
  assign mask_pg_ctx   = out_ctx;
  assign mask_pg_page  = out_page;
  assign mask_pg_idx   = out_idx;
  assign mask_pg_count = out_count;
  assign mask_pg_visit = out_visit;
  assign mask_pg_last  = out_last;
  assign mask_pg_tail  = out_tail;
  assign mask_pg_end   = out_end;
  assign mask_pg_j0    = out_j0;
  assign mask_pg_block_only = out_block_only;

  // ---- Busy ----
  // A token waiting in the output register keeps its context busy, so the
  // context is not restarted before an aborted job's token has left.
  reg [CTX-1:0] out_busy;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      out_busy[c] = out_valid && (out_ctx == c[AW_CTX_W-1:0]);
    end
  end

  assign mask_ctx_busy = setup_busy | bitmap_busy | gen_busy | out_busy;

endmodule
