// ============================================================================
// aw_sched.v : job contexts, page slots and context storage
// ============================================================================

module aw_sched #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_merge,
    csr_start_desc,
    csr_urgent_accept,
    sched_end_valid,
    csr_end_ready,
    sched_end_ctx,
    sched_end_status,
    sched_end_pages,
    sched_end_mode,
    sched_rd_valid,
    fetch_rd_ready,
    sched_rd_addr,
    sched_rd_beats,
    sched_rd_ctx,
    sched_rd_urgent,
    sched_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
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
    sched_pgq_pop,
    sched_pgq_pop_ctx,
    mask_err_valid,
    mask_err_ctx,
    mask_err_code,
    mask_err_rank,
    append_err_valid,
    append_err_ctx,
    append_err_code,
    append_err_rank,
    sched_merge_valid,
    sched_merge_ctx,
    sched_merge_urgent,
    sched_merge_count,
    sched_merge_list,
    merge_err_valid,
    merge_err_ctx,
    merge_err_code,
    merge_err_rank,
    merge_done,
    merge_done_ctx,
    merge_done_ok,
    mask_setup_done,
    append_src_done,
    mask_ctx_busy,
    ptw_ctx_busy,
    fetch_ctx_busy,
    append_ctx_busy,
    sched_abort,
    sched_ctx_err,
    sched_q_done,
    kvbuf_slot_free,
    sched_alloc,
    sched_alloc_slot,
    sched_kv_valid,
    fetch_kv_ready,
    sched_kv_slot,
    sched_kv_ctx,
    sched_kv_addr,
    sched_kv_urgent,
    sched_kv_hold,
    fetch_kv_issue,
    fetch_kv_issue_ctx,
    fetch_qtr_done,
    fetch_qtr_slot,
    fetch_qtr_sel,
    fetch_qtr_err,
    sched_bulk_pause,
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
    qk_q_rd_en,
    qk_q_rd_addr,
    sched_q_rd_gnt,
    sched_q_rd_valid,
    sched_q_rd_data,
    pv_acc_en,
    pv_acc_we,
    pv_acc_addr,
    pv_acc_wdata,
    sched_acc_rdata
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
  input wire csr_start_merge;
  input wire [AW_DATA_W-1:0] csr_start_desc;
  input wire [AW_CTX_NUM-1:0] csr_urgent_accept;
  output wire sched_end_valid;
  input wire csr_end_ready;
  output wire [AW_CTX_W-1:0] sched_end_ctx;
  output wire [AW_STATUS_W-1:0] sched_end_status;
  output wire [AW_IDX_W-1:0] sched_end_pages;
  output wire [AW_MODE_W-1:0] sched_end_mode;
  output wire sched_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] sched_rd_addr;
  output wire [AW_BEATS_W-1:0] sched_rd_beats;
  output wire [AW_CTX_W-1:0] sched_rd_ctx;
  output wire sched_rd_urgent;
  output wire [AW_USER_W-1:0] sched_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  input wire ptw_pg_valid;
  output wire sched_pg_ready;
  input wire [AW_CTX_W-1:0] ptw_pg_ctx;
  input wire [AW_PAGE_W-1:0] ptw_pg_page;
  input wire [AW_IDX_W-1:0] ptw_pg_idx;
  input wire [AW_COUNT_W-1:0] ptw_pg_count;
  input wire ptw_pg_visit;
  input wire ptw_pg_last;
  input wire ptw_pg_tail;
  input wire ptw_pg_end;
  input wire [AW_TREE_J0_W-1:0] ptw_pg_j0;
  input wire ptw_pg_block_only;
  input wire [AW_ADDR_W-1:0] ptw_pg_addr;
  input wire [AW_FP_W-1:0] ptw_pg_kscale;
  input wire [AW_FP_W-1:0] ptw_pg_vscale;
  input wire [AW_FAULT_W-1:0] ptw_pg_fault;
  output wire sched_pgq_pop;
  output wire [AW_CTX_W-1:0] sched_pgq_pop_ctx;
  input wire mask_err_valid;
  input wire [AW_CTX_W-1:0] mask_err_ctx;
  input wire [AW_STATUS_W-1:0] mask_err_code;
  input wire [AW_RANK_W-1:0] mask_err_rank;
  input wire append_err_valid;
  input wire [AW_CTX_W-1:0] append_err_ctx;
  input wire [AW_STATUS_W-1:0] append_err_code;
  input wire [AW_RANK_W-1:0] append_err_rank;
  output wire sched_merge_valid;
  output wire [AW_CTX_W-1:0] sched_merge_ctx;
  output wire sched_merge_urgent;
  output wire [AW_MERGE_K_W-1:0] sched_merge_count;
  output wire [AW_ADDR_W-1:0] sched_merge_list;
  input wire merge_err_valid;
  input wire [AW_CTX_W-1:0] merge_err_ctx;
  input wire [AW_STATUS_W-1:0] merge_err_code;
  input wire [AW_RANK_W-1:0] merge_err_rank;
  input wire merge_done;
  input wire [AW_CTX_W-1:0] merge_done_ctx;
  input wire merge_done_ok;
  input wire [AW_CTX_NUM-1:0] mask_setup_done;
  input wire [AW_CTX_NUM-1:0] append_src_done;
  input wire [AW_CTX_NUM-1:0] mask_ctx_busy;
  input wire [AW_CTX_NUM-1:0] ptw_ctx_busy;
  input wire [AW_CTX_NUM-1:0] fetch_ctx_busy;
  input wire [AW_CTX_NUM-1:0] append_ctx_busy;
  output wire [AW_CTX_NUM-1:0] sched_abort;
  output wire [AW_CTX_NUM-1:0] sched_ctx_err;
  output wire [AW_CTX_NUM-1:0] sched_q_done;
  input wire [AW_SLOTS-1:0] kvbuf_slot_free;
  output wire sched_alloc;
  output wire [AW_SLOT_W-1:0] sched_alloc_slot;
  output wire sched_kv_valid;
  input wire fetch_kv_ready;
  output wire [AW_SLOT_W-1:0] sched_kv_slot;
  output wire [AW_CTX_W-1:0] sched_kv_ctx;
  output wire [AW_ADDR_W-1:0] sched_kv_addr;
  output wire sched_kv_urgent;
  output wire sched_kv_hold;
  input wire fetch_kv_issue;
  input wire [AW_CTX_W-1:0] fetch_kv_issue_ctx;
  input wire fetch_qtr_done;
  input wire [AW_SLOT_W-1:0] fetch_qtr_slot;
  input wire [AW_QTR_W-1:0] fetch_qtr_sel;
  input wire fetch_qtr_err;
  output wire sched_bulk_pause;
  output wire sched_slot_valid;
  input wire qk_slot_ready;
  output wire [AW_SLOT_W-1:0] sched_slot_id;
  output wire [AW_CTX_W-1:0] sched_slot_ctx;
  output wire sched_slot_first;
  output wire sched_slot_last;
  output wire [AW_COUNT_W-1:0] sched_slot_count;
  output wire [AW_TREE_J0_W-1:0] sched_slot_j0;
  output wire sched_slot_block_only;
  output wire [AW_FP_W-1:0] sched_slot_scale;
  output wire [AW_FP_W-1:0] sched_slot_kscale;
  output wire [AW_FP_W-1:0] sched_slot_vscale;
  input wire qk_q_rd_en;
  input wire [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  output wire sched_q_rd_gnt;
  output wire sched_q_rd_valid;
  output wire [AW_DATA_W-1:0] sched_q_rd_data;
  input wire pv_acc_en;
  input wire pv_acc_we;
  input wire [AW_ACC_ADDR_W-1:0] pv_acc_addr;
  input wire [AW_ACC_W-1:0] pv_acc_wdata;
  output wire [AW_ACC_W-1:0] sched_acc_rdata;

  localparam Q_BEAT_W = 6;

  // ---- Descriptor fields ----
  wire [AW_ADDR_W-1:0] start_qaddr = csr_start_desc[AW_DESC_QADDR_LSB+:AW_ADDR_W];
  wire [AW_FP_W-1:0] start_scale = csr_start_desc[AW_DESC_SCALE_LSB+:AW_FP_W];
  wire [AW_MERGE_K_W-1:0] start_count = csr_start_desc[AW_DESC_K_LSB+:AW_DESC_K_W];
  wire [AW_ADDR_W-1:0] start_list = csr_start_desc[AW_DESC_LIST_LSB+:AW_ADDR_W];

  // ---- Internal connections ----
  wire [AW_CTX_NUM-1:0] ctx_active;
  wire [AW_CTX_NUM-1:0] ctx_urgent;
  wire [AW_CTX_NUM*AW_CTX_NUM-1:0] ctx_older;
  wire [AW_CTX_NUM-1:0] ctx_setup_ok;
  wire [AW_CTX_NUM-1:0] ctx_err_valid;
  wire [AW_CTX_NUM*AW_RANK_W-1:0] ctx_err_rank;
  wire [AW_CTX_NUM*AW_FP_W-1:0] ctx_scale;
  wire [AW_CTX_NUM-1:0] ctx_slot_held;
  wire [AW_CTX_NUM-1:0] q_stop;
  wire [AW_CTX_NUM-1:0] q_busy;
  wire q_err_valid;
  wire [AW_CTX_W-1:0] q_err_ctx;
  wire pop_end;
  wire [AW_CTX_NUM-1:0] pgq_empty;
  wire alloc_last;
  wire [AW_SLOTS*AW_CTX_W-1:0] slot_ctx;
  wire [AW_SLOTS*AW_IDX_W-1:0] slot_idx;
  wire slot_avail_any;
  wire [AW_CTX_NUM-1:0] ctx_merge;
  wire [AW_CTX_NUM-1:0] merge_end_ok;
  wire [AW_CTX_NUM-1:0] merge_ok;
  wire merge_end_pop;

  assign ctx_setup_ok  = sched_q_done & mask_setup_done & append_src_done;

  // The arrays skip the pages of a job in error
  assign sched_ctx_err = ctx_err_valid;

  // verilator lint_off UNUSEDSIGNAL
  // Fields used by other units. The burst's context comes back on
  // fetch_rd_ctx as well as in the user field, and all four quarters of a
  // page share one error rank.
  wire [AW_DATA_W-1:0] unused_desc = csr_start_desc;
  wire [AW_PAGE_W-1:0] unused_page = ptw_pg_page;
  wire unused_rd_last = fetch_rd_last;
  wire [AW_USER_W-1:0] unused_rd_user = fetch_rd_user;
  wire [AW_QTR_W-1:0] unused_qtr_sel = fetch_qtr_sel;
  // verilator lint_on UNUSEDSIGNAL

  // ---- Q read and Q store ----
  aw_sched_q u_q (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_start_valid (csr_start_valid),
      .csr_start_ctx   (csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .start_qaddr     (start_qaddr),
      .q_stop          (q_stop),
      .sched_rd_valid  (sched_rd_valid),
      .fetch_rd_ready  (fetch_rd_ready),
      .sched_rd_addr   (sched_rd_addr),
      .sched_rd_beats  (sched_rd_beats),
      .sched_rd_ctx    (sched_rd_ctx),
      .sched_rd_urgent (sched_rd_urgent),
      .sched_rd_user   (sched_rd_user),
      .fetch_rd_valid  (fetch_rd_valid),
      .fetch_rd_data   (fetch_rd_data),
      .fetch_rd_err    (fetch_rd_err),
      .fetch_rd_ctx    (fetch_rd_ctx),
      .rd_first_beat   (fetch_rd_user[Q_BEAT_W-1:0]),
      .fetch_rd_beat   (fetch_rd_beat),
      .q_done          (sched_q_done),
      .q_busy          (q_busy),
      .q_err_valid     (q_err_valid),
      .q_err_ctx       (q_err_ctx),
      .qk_q_rd_en      (qk_q_rd_en),
      .qk_q_rd_addr    (qk_q_rd_addr),
      .sched_q_rd_gnt  (sched_q_rd_gnt),
      .sched_q_rd_valid(sched_q_rd_valid),
      .sched_q_rd_data (sched_q_rd_data)
  );

  // ---- Page queues and slot allocation ----
  aw_sched_alloc u_alloc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_start_valid      (csr_start_valid),
      .csr_start_ctx        (csr_start_ctx),
      .ctx_active           (ctx_active),
      .ctx_urgent           (ctx_urgent),
      .ctx_older            (ctx_older),
      .ctx_setup_ok         (ctx_setup_ok),
      .ctx_err_valid        (ctx_err_valid),
      .ctx_err_rank         (ctx_err_rank),
      .ctx_scale            (ctx_scale),
      .ptw_pg_valid         (ptw_pg_valid),
      .sched_pg_ready       (sched_pg_ready),
      .ptw_pg_ctx           (ptw_pg_ctx),
      .ptw_pg_idx           (ptw_pg_idx),
      .ptw_pg_count         (ptw_pg_count),
      .ptw_pg_visit         (ptw_pg_visit),
      .ptw_pg_last          (ptw_pg_last),
      .ptw_pg_tail          (ptw_pg_tail),
      .ptw_pg_end           (ptw_pg_end),
      .ptw_pg_j0            (ptw_pg_j0),
      .ptw_pg_block_only    (ptw_pg_block_only),
      .ptw_pg_addr          (ptw_pg_addr),
      .ptw_pg_kscale        (ptw_pg_kscale),
      .ptw_pg_vscale        (ptw_pg_vscale),
      .ptw_pg_fault         (ptw_pg_fault),
      .sched_pgq_pop        (sched_pgq_pop),
      .sched_pgq_pop_ctx    (sched_pgq_pop_ctx),
      .pop_end              (pop_end),
      .pgq_empty            (pgq_empty),
      .kvbuf_slot_free      (kvbuf_slot_free),
      .sched_alloc          (sched_alloc),
      .sched_alloc_slot     (sched_alloc_slot),
      .alloc_last           (alloc_last),
      .sched_kv_valid       (sched_kv_valid),
      .fetch_kv_ready       (fetch_kv_ready),
      .sched_kv_slot        (sched_kv_slot),
      .sched_kv_ctx         (sched_kv_ctx),
      .sched_kv_addr        (sched_kv_addr),
      .sched_kv_urgent      (sched_kv_urgent),
      .sched_kv_hold        (sched_kv_hold),
      .slot_ctx             (slot_ctx),
      .slot_idx             (slot_idx),
      .ctx_slot_held        (ctx_slot_held),
      .slot_avail_any       (slot_avail_any),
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
      .sched_slot_vscale    (sched_slot_vscale)
  );

  // ---- Contexts, errors and job end ----
  aw_sched_ctx u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_start_valid   (csr_start_valid),
      .csr_start_ctx     (csr_start_ctx),
      .csr_start_urgent  (csr_start_urgent),
      .csr_start_merge   (csr_start_merge),
      .csr_urgent_accept (csr_urgent_accept),
      .start_scale       (start_scale),
      .start_count       (start_count),
      .ctx_active        (ctx_active),
      .ctx_urgent        (ctx_urgent),
      .ctx_older         (ctx_older),
      .ctx_err_valid     (ctx_err_valid),
      .ctx_err_rank      (ctx_err_rank),
      .ctx_scale         (ctx_scale),
      .q_stop            (q_stop),
      .sched_abort       (sched_abort),
      .ptw_pg_valid      (ptw_pg_valid),
      .sched_pg_ready    (sched_pg_ready),
      .ptw_pg_ctx        (ptw_pg_ctx),
      .ptw_pg_idx        (ptw_pg_idx),
      .ptw_pg_visit      (ptw_pg_visit),
      .ptw_pg_fault      (ptw_pg_fault),
      .sched_pgq_pop     (sched_pgq_pop),
      .sched_pgq_pop_ctx (sched_pgq_pop_ctx),
      .pop_end           (pop_end),
      .pgq_empty         (pgq_empty),
      .sched_alloc       (sched_alloc),
      .alloc_ctx         (sched_kv_ctx),
      .alloc_last        (alloc_last),
      .slot_ctx          (slot_ctx),
      .slot_idx          (slot_idx),
      .ctx_slot_held     (ctx_slot_held),
      .slot_avail_any    (slot_avail_any),
      .mask_err_valid    (mask_err_valid),
      .mask_err_ctx      (mask_err_ctx),
      .mask_err_code     (mask_err_code),
      .mask_err_rank     (mask_err_rank),
      .append_err_valid  (append_err_valid),
      .append_err_ctx    (append_err_ctx),
      .append_err_code   (append_err_code),
      .append_err_rank   (append_err_rank),
      .q_err_valid       (q_err_valid),
      .q_err_ctx         (q_err_ctx),
      .merge_err_valid   (merge_err_valid),
      .merge_err_ctx     (merge_err_ctx),
      .merge_err_code    (merge_err_code),
      .merge_err_rank    (merge_err_rank),
      .ctx_merge         (ctx_merge),
      .merge_end_ok      (merge_end_ok),
      .merge_ok          (merge_ok),
      .merge_end_pop     (merge_end_pop),
      .fetch_qtr_done    (fetch_qtr_done),
      .fetch_qtr_slot    (fetch_qtr_slot),
      .fetch_qtr_err     (fetch_qtr_err),
      .q_busy            (q_busy),
      .mask_ctx_busy     (mask_ctx_busy),
      .ptw_ctx_busy      (ptw_ctx_busy),
      .fetch_ctx_busy    (fetch_ctx_busy),
      .append_ctx_busy   (append_ctx_busy),
      .fetch_kv_issue    (fetch_kv_issue),
      .fetch_kv_issue_ctx(fetch_kv_issue_ctx),
      .sched_bulk_pause  (sched_bulk_pause),
      .sched_end_valid   (sched_end_valid),
      .csr_end_ready     (csr_end_ready),
      .sched_end_ctx     (sched_end_ctx),
      .sched_end_status  (sched_end_status),
      .sched_end_pages   (sched_end_pages),
      .sched_end_mode    (sched_end_mode)
  );

  // ---- Merge hand-off and end order ----
  aw_sched_merge u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_start_valid   (csr_start_valid),
      .csr_start_ctx     (csr_start_ctx),
      .csr_start_urgent  (csr_start_urgent),
      .csr_start_merge   (csr_start_merge),
      .start_count       (start_count),
      .start_list        (start_list),
      .sched_merge_valid (sched_merge_valid),
      .sched_merge_ctx   (sched_merge_ctx),
      .sched_merge_urgent(sched_merge_urgent),
      .sched_merge_count (sched_merge_count),
      .sched_merge_list  (sched_merge_list),
      .merge_done        (merge_done),
      .merge_done_ctx    (merge_done_ctx),
      .merge_done_ok     (merge_done_ok),
      .merge_end_pop     (merge_end_pop),
      .ctx_merge         (ctx_merge),
      .merge_end_ok      (merge_end_ok),
      .merge_ok          (merge_ok)
  );

  // ---- Accumulator store ----
  // Only aw_pv's merge uses it, so its port is passed straight through.
  aw_lib_ram_sp #(
      .WIDTH(AW_ACC_W),
      .DEPTH(AW_ACC_DEPTH)
  ) u_acc_store (
      .clk  (clk),
      .en   (pv_acc_en),
      .we   (pv_acc_we),
      .addr (pv_acc_addr),
      .wdata(pv_acc_wdata),
      .rdata(sched_acc_rdata)
  );

endmodule
