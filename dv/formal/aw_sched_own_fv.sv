// ============================================================================
// aw_sched_own_fv.sv : Formal harness for slot allocation and ownership
// ============================================================================

// Every input of the allocator, including the context state, is left free,
// which covers every behaviour of the context logic in front of it.

module aw_sched_own_fv (
    input logic         clk,
    input logic         rst_n,
    input logic         csr_start_valid,
    input logic [  1:0] csr_start_ctx,
    input logic [  3:0] ctx_active,
    input logic [  3:0] ctx_urgent,
    input logic [ 15:0] ctx_older,
    input logic [  3:0] ctx_setup_ok,
    input logic [  3:0] ctx_err_valid,
    input logic [ 79:0] ctx_err_rank,
    input logic [127:0] ctx_scale,
    input logic         ptw_pg_valid,
    input logic [  1:0] ptw_pg_ctx,
    input logic [ 14:0] ptw_pg_idx,
    input logic [  6:0] ptw_pg_count,
    input logic         ptw_pg_visit,
    input logic         ptw_pg_last,
    input logic         ptw_pg_tail,
    input logic         ptw_pg_end,
    input logic [ 47:0] ptw_pg_addr,
    input logic [ 31:0] ptw_pg_kscale,
    input logic [ 31:0] ptw_pg_vscale,
    input logic [  1:0] ptw_pg_fault,
    input logic         fetch_kv_ready,
    input logic         qk_slot_ready,
    input logic         fetch_buf_wr_en,
    input logic [  1:0] fetch_buf_wr_slot,
    input logic         fetch_buf_wr_half,
    input logic [  7:0] fetch_buf_wr_addr,
    input logic [511:0] fetch_buf_wr_data,
    input logic         fetch_qtr_done,
    input logic [  1:0] fetch_qtr_slot,
    input logic [  1:0] fetch_qtr_sel,
    input logic         fetch_qtr_err,
    input logic         qk_buf_rd_en,
    input logic [  1:0] qk_buf_rd_slot,
    input logic [  7:0] qk_buf_rd_addr,
    input logic         qk_k_release,
    input logic [  1:0] qk_k_release_slot,
    input logic [  1:0] qk_k_release_part,
    input logic         qk_k_release_drop,
    input logic         pv_buf_rd_en,
    input logic [  1:0] pv_buf_rd_slot,
    input logic [  7:0] pv_buf_rd_addr,
    input logic         pv_v_release,
    input logic [  1:0] pv_v_release_slot,
    input logic [  1:0] pv_v_release_part,
    input logic         pv_v_release_drop
);

  logic [3:0] kvbuf_slot_free;
  logic       sched_alloc;
  logic [1:0] sched_alloc_slot;
  logic       sched_kv_valid;
  logic [1:0] sched_kv_slot;

  // ---- Allocator ----
  aw_sched_alloc u_alloc (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_start_valid  (csr_start_valid),
      .csr_start_ctx    (csr_start_ctx),
      .ctx_active       (ctx_active),
      .ctx_urgent       (ctx_urgent),
      .ctx_older        (ctx_older),
      .ctx_setup_ok     (ctx_setup_ok),
      .ctx_err_valid    (ctx_err_valid),
      .ctx_err_rank     (ctx_err_rank),
      .ctx_scale        (ctx_scale),
      .ptw_pg_valid     (ptw_pg_valid),
      .sched_pg_ready   (),
      .ptw_pg_ctx       (ptw_pg_ctx),
      .ptw_pg_idx       (ptw_pg_idx),
      .ptw_pg_count     (ptw_pg_count),
      .ptw_pg_visit     (ptw_pg_visit),
      .ptw_pg_last      (ptw_pg_last),
      .ptw_pg_tail      (ptw_pg_tail),
      .ptw_pg_end       (ptw_pg_end),
      .ptw_pg_addr      (ptw_pg_addr),
      .ptw_pg_kscale    (ptw_pg_kscale),
      .ptw_pg_vscale    (ptw_pg_vscale),
      .ptw_pg_fault     (ptw_pg_fault),
      .sched_pgq_pop    (),
      .sched_pgq_pop_ctx(),
      .pop_end          (),
      .pgq_empty        (),
      .kvbuf_slot_free  (kvbuf_slot_free),
      .sched_alloc      (sched_alloc),
      .sched_alloc_slot (sched_alloc_slot),
      .alloc_last       (),
      .sched_kv_valid   (sched_kv_valid),
      .fetch_kv_ready   (fetch_kv_ready),
      .sched_kv_slot    (sched_kv_slot),
      .sched_kv_ctx     (),
      .sched_kv_addr    (),
      .sched_kv_urgent  (),
      .sched_kv_hold    (),
      .slot_ctx         (),
      .slot_idx         (),
      .ctx_slot_held    (),
      .slot_avail_any   (),
      .sched_slot_valid (),
      .qk_slot_ready    (qk_slot_ready),
      .sched_slot_id    (),
      .sched_slot_ctx   (),
      .sched_slot_first (),
      .sched_slot_last  (),
      .sched_slot_count (),
      .sched_slot_scale (),
      .sched_slot_kscale(),
      .sched_slot_vscale()
  );

  // ---- Quarter buffers with their clients ----
  aw_kvbuf_fv #(
      .ALLOC_ASSUMED(1'b0)
  ) u_own (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_alloc      (sched_alloc),
      .sched_alloc_slot (sched_alloc_slot),
      .fetch_buf_wr_en  (fetch_buf_wr_en),
      .fetch_buf_wr_slot(fetch_buf_wr_slot),
      .fetch_buf_wr_half(fetch_buf_wr_half),
      .fetch_buf_wr_addr(fetch_buf_wr_addr),
      .fetch_buf_wr_data(fetch_buf_wr_data),
      .fetch_qtr_done   (fetch_qtr_done),
      .fetch_qtr_slot   (fetch_qtr_slot),
      .fetch_qtr_sel    (fetch_qtr_sel),
      .fetch_qtr_err    (fetch_qtr_err),
      .qk_buf_rd_en     (qk_buf_rd_en),
      .qk_buf_rd_slot   (qk_buf_rd_slot),
      .qk_buf_rd_addr   (qk_buf_rd_addr),
      .qk_k_release     (qk_k_release),
      .qk_k_release_slot(qk_k_release_slot),
      .qk_k_release_part(qk_k_release_part),
      .qk_k_release_drop(qk_k_release_drop),
      .pv_buf_rd_en     (pv_buf_rd_en),
      .pv_buf_rd_slot   (pv_buf_rd_slot),
      .pv_buf_rd_addr   (pv_buf_rd_addr),
      .pv_v_release     (pv_v_release),
      .pv_v_release_slot(pv_v_release_slot),
      .pv_v_release_part(pv_v_release_part),
      .pv_v_release_drop(pv_v_release_drop),
      .kvbuf_slot_free  (kvbuf_slot_free)
  );

  // ---- KV command with every allocation ----
  a_kv_with_alloc :
  assert property (@(posedge clk) !rst_n ||
                   (sched_kv_valid == sched_alloc && (!sched_alloc || sched_kv_slot == sched_alloc_slot)));

  // ---- Slot table agrees with the buffers ----
  // A slot the allocator counts as available is free in aw_kvbuf.
  a_avail_free :
  assert property (@(posedge clk) !rst_n || (u_alloc.avail & ~kvbuf_slot_free) == 4'd0);

endmodule
