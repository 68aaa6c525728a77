// ============================================================================
// aw_sched_sva.sv : scheduler handshakes, slots and job end checker
// ============================================================================

module aw_sched_sva #(
    parameter int CTX_W      = 2,
    parameter int CTXS       = 4,
    parameter int SLOT_W     = 2,
    parameter int SLOTS      = 4,
    parameter int ADDR_W     = 48,
    parameter int DATA_W     = 512,
    parameter int BEATS_W    = 5,
    parameter int BEAT_W     = 4,
    parameter int USER_W     = 8,
    parameter int PAGE_W     = 14,
    parameter int IDX_W      = 15,
    parameter int COUNT_W    = 7,
    parameter int J0_W       = 7,
    parameter int FP_W       = 32,
    parameter int FAULT_W    = 2,
    parameter int STATUS_W   = 2,
    parameter int RANK_W     = 20,
    parameter int MODE_W     = 3,
    parameter int K_W        = 7,
    parameter int QADDR_W    = 8,
    parameter int ACC_W      = 1024,
    parameter int ACC_ADDR_W = 8,
    parameter int PGQ_DEPTH  = 4,
    parameter int BULK_MAX   = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  csr_start_valid,
    input logic [     CTX_W-1:0] csr_start_ctx,
    input logic                  csr_start_urgent,
    input logic                  csr_start_merge,
    input logic [    DATA_W-1:0] csr_start_desc,
    input logic [      CTXS-1:0] csr_urgent_accept,
    input logic                  sched_end_valid,
    input logic                  csr_end_ready,
    input logic [     CTX_W-1:0] sched_end_ctx,
    input logic [  STATUS_W-1:0] sched_end_status,
    input logic [     IDX_W-1:0] sched_end_pages,
    input logic [    MODE_W-1:0] sched_end_mode,
    input logic                  sched_rd_valid,
    input logic                  fetch_rd_ready,
    input logic [    ADDR_W-1:0] sched_rd_addr,
    input logic [   BEATS_W-1:0] sched_rd_beats,
    input logic [     CTX_W-1:0] sched_rd_ctx,
    input logic                  sched_rd_urgent,
    input logic [    USER_W-1:0] sched_rd_user,
    input logic                  fetch_rd_valid,
    input logic [    DATA_W-1:0] fetch_rd_data,
    input logic                  fetch_rd_err,
    input logic                  fetch_rd_last,
    input logic [     CTX_W-1:0] fetch_rd_ctx,
    input logic [    USER_W-1:0] fetch_rd_user,
    input logic [    BEAT_W-1:0] fetch_rd_beat,
    input logic                  ptw_pg_valid,
    input logic                  sched_pg_ready,
    input logic [     CTX_W-1:0] ptw_pg_ctx,
    input logic [    PAGE_W-1:0] ptw_pg_page,
    input logic [     IDX_W-1:0] ptw_pg_idx,
    input logic [   COUNT_W-1:0] ptw_pg_count,
    input logic                  ptw_pg_visit,
    input logic                  ptw_pg_last,
    input logic                  ptw_pg_tail,
    input logic                  ptw_pg_end,
    input logic [      J0_W-1:0] ptw_pg_j0,
    input logic                  ptw_pg_block_only,
    input logic [    ADDR_W-1:0] ptw_pg_addr,
    input logic [      FP_W-1:0] ptw_pg_kscale,
    input logic [      FP_W-1:0] ptw_pg_vscale,
    input logic [   FAULT_W-1:0] ptw_pg_fault,
    input logic                  sched_pgq_pop,
    input logic [     CTX_W-1:0] sched_pgq_pop_ctx,
    input logic                  mask_err_valid,
    input logic [     CTX_W-1:0] mask_err_ctx,
    input logic [  STATUS_W-1:0] mask_err_code,
    input logic [    RANK_W-1:0] mask_err_rank,
    input logic                  append_err_valid,
    input logic [     CTX_W-1:0] append_err_ctx,
    input logic [  STATUS_W-1:0] append_err_code,
    input logic [    RANK_W-1:0] append_err_rank,
    input logic                  sched_merge_valid,
    input logic [     CTX_W-1:0] sched_merge_ctx,
    input logic                  sched_merge_urgent,
    input logic [       K_W-1:0] sched_merge_count,
    input logic [    ADDR_W-1:0] sched_merge_list,
    input logic                  merge_err_valid,
    input logic [     CTX_W-1:0] merge_err_ctx,
    input logic [  STATUS_W-1:0] merge_err_code,
    input logic [    RANK_W-1:0] merge_err_rank,
    input logic                  merge_done,
    input logic [     CTX_W-1:0] merge_done_ctx,
    input logic                  merge_done_ok,
    input logic [      CTXS-1:0] ctx_err_valid,
    input logic [CTXS*RANK_W-1:0] ctx_err_rank,
    input logic                  q_err_valid,
    input logic [     CTX_W-1:0] q_err_ctx,
    input logic [      CTXS-1:0] mask_setup_done,
    input logic [      CTXS-1:0] append_src_done,
    input logic [      CTXS-1:0] mask_ctx_busy,
    input logic [      CTXS-1:0] ptw_ctx_busy,
    input logic [      CTXS-1:0] fetch_ctx_busy,
    input logic [      CTXS-1:0] append_ctx_busy,
    input logic [      CTXS-1:0] sched_abort,
    input logic [      CTXS-1:0] sched_q_done,
    input logic [     SLOTS-1:0] kvbuf_slot_free,
    input logic                  sched_alloc,
    input logic [    SLOT_W-1:0] sched_alloc_slot,
    input logic                  sched_kv_valid,
    input logic                  fetch_kv_ready,
    input logic [    SLOT_W-1:0] sched_kv_slot,
    input logic [     CTX_W-1:0] sched_kv_ctx,
    input logic [    ADDR_W-1:0] sched_kv_addr,
    input logic                  sched_kv_urgent,
    input logic                  sched_kv_hold,
    input logic                  fetch_kv_issue,
    input logic [     CTX_W-1:0] fetch_kv_issue_ctx,
    input logic                  fetch_qtr_done,
    input logic [    SLOT_W-1:0] fetch_qtr_slot,
    input logic [           1:0] fetch_qtr_sel,
    input logic                  fetch_qtr_err,
    input logic                  sched_bulk_pause,
    input logic                  sched_slot_valid,
    input logic                  qk_slot_ready,
    input logic [    SLOT_W-1:0] sched_slot_id,
    input logic [     CTX_W-1:0] sched_slot_ctx,
    input logic                  sched_slot_first,
    input logic                  sched_slot_last,
    input logic [   COUNT_W-1:0] sched_slot_count,
    input logic [      J0_W-1:0] sched_slot_j0,
    input logic                  sched_slot_block_only,
    input logic [      FP_W-1:0] sched_slot_scale,
    input logic [      FP_W-1:0] sched_slot_kscale,
    input logic [      FP_W-1:0] sched_slot_vscale,
    input logic                  qk_q_rd_en,
    input logic [   QADDR_W-1:0] qk_q_rd_addr,
    input logic                  sched_q_rd_gnt,
    input logic                  sched_q_rd_valid,
    input logic [    DATA_W-1:0] sched_q_rd_data,
    input logic                  pv_acc_en,
    input logic                  pv_acc_we,
    input logic [ACC_ADDR_W-1:0] pv_acc_addr,
    input logic [     ACC_W-1:0] pv_acc_wdata,
    input logic [     ACC_W-1:0] sched_acc_rdata
);

  localparam int Q_BEATS = 64;
  localparam int BURST_MAX = 16;
  localparam logic [2:0] MODE_NONE = 3'd0;
  localparam logic [2:0] MODE_ZERO = 3'd1;
  localparam logic [2:0] MODE_PV = 3'd2;
  localparam logic [2:0] MODE_DROP = 3'd3;
  localparam logic [2:0] MODE_MERGE = 3'd4;
  localparam logic [1:0] ST_OK = 2'd0;
  localparam int KIND_BIT = 85;
  localparam int K_LSB = 64;
  localparam int LIST_LSB = 128;

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  wire push = ptw_pg_valid && sched_pg_ready;
  wire end_fire = sched_end_valid && csr_end_ready;
  wire slot_pop = sched_slot_valid && qk_slot_ready;
  wire ordered_mode = (sched_end_mode == MODE_PV) || (sched_end_mode == MODE_DROP);

  // ---- Shadow state ----
  logic [CTXS-1:0] active;
  int pgq_count[CTXS];
  int q_beats[CTXS];
  logic [CTXS-1:0] q_err;
  logic [CTXS-1:0] job_had_slot;
  logic [CTXS-1:0] urgent_job;
  logic [CTXS-1:0] kv_seen;
  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] fresh;
  logic [SLOTS-1:0] bulk;
  logic [CTX_W-1:0] slot_owner[SLOTS];
  int slotq_count;
  logic [SLOTS-1:0] in_arrays;
  logic [CTX_W-1:0] order[CTXS];
  int order_head;
  int order_count;
  logic [CTXS-1:0] merge_job;
  logic [CTXS-1:0] merge_ended;
  logic [CTXS-1:0] merge_ok;
  logic [K_W-1:0] merge_count[CTXS];
  logic [CTX_W-1:0] merge_order[CTXS];
  int merge_head;
  int merge_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= '0;
      q_err        <= '0;
      job_had_slot <= '0;
      urgent_job   <= '0;
      kv_seen      <= '0;
      held         <= '0;
      fresh        <= '0;
      bulk         <= '0;
      slotq_count  <= 0;
      in_arrays    <= '0;
      order_head   <= 0;
      order_count  <= 0;
      merge_job    <= '0;
      merge_ended  <= '0;
      merge_ok     <= '0;
      merge_head   <= 0;
      merge_pending <= 0;
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        pgq_count[ctx] <= 0;
        q_beats[ctx]   <= 0;
      end
    end else begin
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        pgq_count[ctx] <= pgq_count[ctx] + int'(push && int'(ptw_pg_ctx) == ctx) -
            int'(sched_pgq_pop && int'(sched_pgq_pop_ctx) == ctx);
      end
      if (fetch_rd_valid) begin
        q_beats[fetch_rd_ctx] <= q_beats[fetch_rd_ctx] + 1;
        if (fetch_rd_err) begin
          q_err[fetch_rd_ctx] <= 1'b1;
        end
      end
      if (fetch_kv_issue) begin
        kv_seen[fetch_kv_issue_ctx] <= 1'b1;
      end
      if (csr_start_valid) begin
        active[csr_start_ctx]       <= 1'b1;
        q_beats[csr_start_ctx]      <= 0;
        q_err[csr_start_ctx]        <= 1'b0;
        job_had_slot[csr_start_ctx] <= 1'b0;
        urgent_job[csr_start_ctx]   <= csr_start_urgent;
        kv_seen[csr_start_ctx]      <= 1'b0;
        merge_job[csr_start_ctx]    <= csr_start_merge;
        merge_ended[csr_start_ctx]  <= 1'b0;
        merge_ok[csr_start_ctx]     <= 1'b0;
        merge_count[csr_start_ctx]  <= csr_start_desc[K_LSB+:K_W];
      end
      if (merge_done) begin
        merge_ended[merge_done_ctx] <= 1'b1;
        merge_ok[merge_done_ctx] <= merge_done_ok;
        merge_order[(merge_head+merge_pending)%CTXS] <= merge_done_ctx;
      end
      merge_head <= (merge_head + int'(end_fire && merge_job[sched_end_ctx])) % CTXS;
      merge_pending <= merge_pending + int'(merge_done) -
          int'(end_fire && merge_job[sched_end_ctx]);
      if (end_fire) begin
        active[sched_end_ctx] <= 1'b0;
      end
      order_head <= (order_head + int'(end_fire && ordered_mode)) % CTXS;
      order_count <= order_count + int'(slot_pop && sched_slot_last) -
          int'(end_fire && ordered_mode);
      if (slot_pop && sched_slot_last) begin
        order[(order_head+order_count)%CTXS] <= sched_slot_ctx;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        fresh[slot] <= sched_alloc && int'(sched_alloc_slot) == slot;
        if (sched_alloc && int'(sched_alloc_slot) == slot) begin
          held[slot]       <= 1'b1;
          bulk[slot]       <= !sched_kv_urgent;
          slot_owner[slot] <= sched_kv_ctx;
        end else if (held[slot] && !fresh[slot] && kvbuf_slot_free[slot]) begin
          held[slot] <= 1'b0;
        end
      end
      slotq_count <= slotq_count + int'(sched_alloc) - int'(slot_pop);
      if (slot_pop) begin
        job_had_slot[sched_slot_ctx] <= 1'b1;
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_pop && int'(sched_slot_id) == slot) begin
          in_arrays[slot] <= 1'b1;
        end else if (kvbuf_slot_free[slot]) begin
          in_arrays[slot] <= 1'b0;
        end
      end
    end
  end

  function automatic logic ctx_holds_slot(input logic [CTX_W-1:0] ctx);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (held[slot] && slot_owner[slot] == ctx) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic ctx_in_order(input logic [CTX_W-1:0] ctx);
    for (int entry = 0; entry < CTXS; entry++) begin
      if (entry < order_count && order[(order_head+entry)%CTXS] == ctx) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int bulk_slots();
    int count = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (held[slot] && bulk[slot]) count++;
    end
    return count;
  endfunction

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sched_end_valid,
        sched_rd_valid,
        sched_pg_ready,
        sched_pgq_pop,
        sched_abort,
        sched_q_done,
        sched_alloc,
        sched_kv_valid,
        sched_bulk_pause,
        sched_slot_valid,
        sched_q_rd_gnt,
        sched_q_rd_valid
      }
  ))
  else $error("aw_sched: unknown control output");

  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !sched_end_valid && !sched_rd_valid && !sched_pg_ready && !sched_alloc && !sched_slot_valid)
  else $error("aw_sched: port open in reset");

  // ---- Job start and end ----
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_start_valid |-> !active[csr_start_ctx])
  else $error("aw_sched: start of busy context %0d", csr_start_ctx);

  a_end_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && !csr_end_ready |=> sched_end_valid &&
      $stable(
      {sched_end_ctx, sched_end_status, sched_end_pages, sched_end_mode}
  ))
  else $error("aw_sched: end offer withdrawn or changed");

  a_end_active :
  assert property (@(posedge clk) disable iff (!rst_n) sched_end_valid |-> active[sched_end_ctx])
  else $error("aw_sched: end of idle context %0d", sched_end_ctx);

  a_end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid |-> pgq_count[sched_end_ctx] == 0 && !ctx_holds_slot(
      sched_end_ctx
  ) && !mask_ctx_busy[sched_end_ctx] && !ptw_ctx_busy[sched_end_ctx] &&
      !fetch_ctx_busy[sched_end_ctx] && !append_ctx_busy[sched_end_ctx])
  else $error("aw_sched: end of context %0d while not quiet", sched_end_ctx);

  a_end_q_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && sched_end_status == ST_OK && !merge_job[sched_end_ctx] |->
      q_beats[sched_end_ctx] == Q_BEATS && !q_err[sched_end_ctx])
  else $error("aw_sched: ok end of context %0d without its whole Q array", sched_end_ctx);

  a_end_status_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid |-> ((sched_end_status == ST_OK) ==
                           (sched_end_mode == MODE_PV || sched_end_mode == MODE_ZERO ||
                            sched_end_mode == MODE_MERGE)))
  else $error("aw_sched: end mode %0d with status %0d", sched_end_mode, sched_end_status);

  // ---- Merge jobs ----
  // A merge job is handed to aw_merge in the cycle after its start, ends
  // only after aw_merge has ended it and in the order of those ends, with
  // MERGE exactly when aw_merge reported it ok, and then with K pages.
  a_merge_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      started && $past(rst_n) |-> sched_merge_valid == $past(csr_start_valid && csr_start_merge))
  else $error("aw_sched: merge hand-off without a merge start, or missing");

  a_merge_handoff_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_merge_valid |->
      sched_merge_ctx == $past(csr_start_ctx) && sched_merge_urgent == $past(csr_start_urgent) &&
      sched_merge_count == $past(csr_start_desc[K_LSB+:K_W]) &&
      sched_merge_list == $past(csr_start_desc[LIST_LSB+:ADDR_W]))
  else $error("aw_sched: merge hand-off of context %0d differs from its start", sched_merge_ctx);

  a_merge_done_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_done |-> active[merge_done_ctx] && merge_job[merge_done_ctx] &&
      !merge_ended[merge_done_ctx])
  else $error("aw_sched: merge done for context %0d, which runs no merge job", merge_done_ctx);

  a_end_merge_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && merge_job[sched_end_ctx] |->
      merge_pending > 0 && merge_order[merge_head] == sched_end_ctx)
  else $error("aw_sched: merge end of context %0d before its turn in aw_merge", sched_end_ctx);

  a_end_merge_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid |-> (sched_end_mode == MODE_MERGE) ==
      (merge_job[sched_end_ctx] && merge_ok[sched_end_ctx]) &&
      (!merge_job[sched_end_ctx] || sched_end_mode == MODE_MERGE || sched_end_mode == MODE_NONE))
  else $error("aw_sched: end mode %0d for context %0d against its aw_merge outcome",
              sched_end_mode, sched_end_ctx);

  a_end_merge_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && sched_end_mode == MODE_MERGE |->
      sched_end_pages == IDX_W'(merge_count[sched_end_ctx]))
  else $error("aw_sched: merge end with %0d pages, not K", sched_end_pages);

  a_merge_no_token :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !merge_job[ptw_pg_ctx])
  else $error("aw_sched: page token for merge context %0d", ptw_pg_ctx);

  a_end_zero_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && sched_end_mode == MODE_ZERO |-> sched_end_pages == 0)
  else $error("aw_sched: ZERO end with pages");

  // PV and DROP ends follow the order of last-page entries in the slot
  // queue, and NONE and ZERO ends belong to jobs without one.
  a_end_ticket_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && ordered_mode |-> order_count > 0 && order[order_head] == sched_end_ctx)
  else
    $error(
        "aw_sched: %0d end of context %0d out of last-page order", sched_end_mode, sched_end_ctx
    );

  a_end_unordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_end_valid && !ordered_mode |-> !ctx_in_order(
      sched_end_ctx
  ))
  else
    $error("aw_sched: NONE or ZERO end of context %0d with its last page allocated", sched_end_ctx);

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_abort
    a_abort_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_abort[ctx] && !(csr_start_valid && csr_start_ctx == ctx) |=> sched_abort[ctx])
    else $error("aw_sched: abort of context %0d dropped before the next start", ctx);
  end

  a_abort_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) csr_start_valid |=> !sched_abort[$past(
      csr_start_ctx
  )])
  else $error("aw_sched: abort still set after a start");

  // ---- Q reads ----
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rd_valid && !fetch_rd_ready |=> sched_rd_valid &&
      $stable(
      {sched_rd_addr, sched_rd_beats, sched_rd_ctx, sched_rd_urgent, sched_rd_user}
  ))
  else $error("aw_sched: Q request withdrawn or changed");

  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rd_valid |-> int'(sched_rd_beats) >= 1 && int'(sched_rd_beats) <= BURST_MAX &&
      sched_rd_addr[5:0] == 6'd0 &&
      (int'(sched_rd_addr[11:6]) + int'(sched_rd_beats)) <= Q_BEATS)
  else $error("aw_sched: Q burst of %0d beats at %h is misshaped", sched_rd_beats, sched_rd_addr);

  a_rd_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_rd_valid |-> active[sched_rd_ctx] && !merge_job[sched_rd_ctx])
  else $error("aw_sched: Q request for idle or merge context %0d", sched_rd_ctx);

  a_beat_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_rd_valid |-> active[fetch_rd_ctx] && !merge_job[fetch_rd_ctx] &&
      q_beats[fetch_rd_ctx] < Q_BEATS)
  else $error("aw_sched: Q beat for context %0d past the array or of a merge job", fetch_rd_ctx);

  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_q
    a_q_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_q_done[ctx] |-> q_beats[ctx] == Q_BEATS && !q_err[ctx])
    else $error("aw_sched: Q done for context %0d before every beat", ctx);

    a_q_done_rises :
    assert property (@(posedge clk) disable iff (!rst_n)
        active[ctx] && q_beats[ctx] == Q_BEATS && !q_err[ctx] |-> ##[0:2] sched_q_done[ctx])
    else $error("aw_sched: Q done for context %0d missing", ctx);
  end

  // ---- Q store port ----
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sched_q_rd_gnt |-> qk_q_rd_en)
  else $error("aw_sched: Q store grant without a request");

  a_gnt_given :
  assert property (@(posedge clk) disable iff (!rst_n) qk_q_rd_en && !$past(
      fetch_rd_valid
  ) |-> sched_q_rd_gnt)
  else $error("aw_sched: Q store read refused without a write");

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) $past(fetch_rd_valid) |-> !sched_q_rd_gnt)
  else $error("aw_sched: Q store read granted over a write");

  a_q_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sched_q_rd_gnt |-> ##2 sched_q_rd_valid)
  else $error("aw_sched: Q store data not two cycles after the grant");

  a_q_rd_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) sched_q_rd_valid |-> $past(
      sched_q_rd_gnt, 2
  ))
  else $error("aw_sched: Q store data without a grant");

  // ---- Page queues ----
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> pgq_count[ptw_pg_ctx] < PGQ_DEPTH)
  else $error("aw_sched: page queue %0d overflow", ptw_pg_ctx);

  a_push_active :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> active[ptw_pg_ctx])
  else $error("aw_sched: token for idle context %0d", ptw_pg_ctx);

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_pgq_pop |-> pgq_count[sched_pgq_pop_ctx] > 0)
  else $error("aw_sched: pop of empty page queue %0d", sched_pgq_pop_ctx);

  // ---- Slot allocation ----
  a_kv_with_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_kv_valid == sched_alloc) && (!sched_alloc || sched_kv_slot == sched_alloc_slot))
  else $error("aw_sched: KV command apart from its allocation");

  a_kv_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sched_kv_valid |-> fetch_kv_ready)
  else $error("aw_sched: KV command without fetch_kv_ready");

  a_alloc_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> sched_pgq_pop && sched_pgq_pop_ctx == sched_kv_ctx)
  else $error("aw_sched: allocation without its token");

  a_alloc_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> sched_q_done[sched_kv_ctx] && mask_setup_done[sched_kv_ctx] &&
      append_src_done[sched_kv_ctx])
  else $error("aw_sched: slot for context %0d before its setup", sched_kv_ctx);

  a_bulk_limit :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_slots() <= BULK_MAX)
  else $error("aw_sched: bulk pages hold %0d slots", bulk_slots());

  a_slotq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      slotq_count <= SLOTS && (sched_slot_valid == (slotq_count > 0)))
  else $error("aw_sched: slot queue holds %0d entries", slotq_count);

  a_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && !qk_slot_ready |=> sched_slot_valid &&
      $stable(
      {sched_slot_id, sched_slot_ctx, sched_slot_first, sched_slot_last,
               sched_slot_count, sched_slot_j0, sched_slot_block_only, sched_slot_scale,
               sched_slot_kscale, sched_slot_vscale}
  ))
  else $error("aw_sched: slot entry withdrawn or changed");

  a_slot_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_pop |-> sched_slot_first == !job_had_slot[sched_slot_ctx])
  else $error("aw_sched: first flag wrong for context %0d", sched_slot_ctx);

  a_fresh_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sched_alloc |=> !kvbuf_slot_free[$past(
      sched_alloc_slot
  )])
  else $error("aw_sched: slot still free after its allocation");

  a_pause_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_bulk_pause |-> (kvbuf_slot_free & ~held) != 0)
  else $error("aw_sched: bulk pause with every slot taken");

  // An urgent job may hold the pause from its acceptance to its start, and
  // after the start only until its first KV burst and while no error is
  // recorded for it. A started merge job never holds it.
  wire [CTXS-1:0] pause_cause = csr_urgent_accept |
      (active & urgent_job & ~merge_job & ~kv_seen & ~sched_abort);

  a_pause_error_free :
  assert property (@(posedge clk) disable iff (!rst_n) sched_bulk_pause |-> pause_cause != '0)
  else $error("aw_sched: bulk pause with no urgent job waiting free of error");

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (csr_urgent_accept & active) == '0)
  else $error("aw_sched: urgent acceptance for context %b, which holds a started job",
              $sampled(csr_urgent_accept & active));

  // ---- One owner per buffer quarter ----
  // A slot goes to one page at a time: it is allocated only while all four
  // quarters are free and no earlier page of it is still held.
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc |-> kvbuf_slot_free[sched_alloc_slot] && !held[sched_alloc_slot])
  else $error("aw_sched: slot %0d given to a second page", sched_alloc_slot);

  // ---- No refill while an array reads ----
  // A slot taken by aw_qk from the slot queue is not allocated again until
  // kvbuf shows it free after both releases.
  a_no_refill :
  assert property (@(posedge clk) disable iff (!rst_n) sched_alloc |-> !in_arrays[sched_alloc_slot])
  else $error("aw_sched: slot %0d refilled while the arrays hold it", sched_alloc_slot);

  // verilator lint_off UNUSEDSIGNAL
  wire unused = ^{csr_start_desc, fetch_rd_data, fetch_rd_last, fetch_rd_user,
                  fetch_rd_beat, ptw_pg_page, ptw_pg_idx, ptw_pg_count, ptw_pg_visit, ptw_pg_last,
                  ptw_pg_tail, ptw_pg_end, ptw_pg_addr, ptw_pg_kscale, ptw_pg_vscale, ptw_pg_fault,
                  mask_err_valid, mask_err_ctx, mask_err_code, mask_err_rank, merge_err_code,
                  append_err_valid,
                  append_err_ctx, append_err_code, append_err_rank, sched_kv_addr, sched_kv_hold,
                  fetch_qtr_done, fetch_qtr_slot,
                  fetch_qtr_sel, fetch_qtr_err, qk_q_rd_addr, sched_q_rd_data, pv_acc_en,
                  pv_acc_we, pv_acc_addr, pv_acc_wdata, sched_acc_rdata, sched_slot_count,
                  sched_slot_scale, sched_slot_kscale, sched_slot_vscale, sched_rd_urgent,
                  sched_rd_user};
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // ---- Error rank ----
  // ==========================================================================
  localparam logic [2:0] PH_Q = 3'd3;
  localparam logic [2:0] PH_PAGE = 3'd4;
  localparam logic [1:0] STEP_XLATE = 2'd0;
  localparam logic [1:0] STEP_KV = 2'd2;
  localparam logic [1:0] FAULT_NONE = 2'd0;

  // ---- Page ordinals and slot fields in queue order ----
  localparam int FIELDS_W = COUNT_W + 1 + J0_W + 1;

  logic [   IDX_W-1:0] queue_idx   [CTXS][PGQ_DEPTH];
  logic [FIELDS_W-1:0] queue_fields[CTXS][PGQ_DEPTH];
  int                  queue_head  [CTXS];
  int                  queue_tail  [CTXS];
  logic [FIELDS_W-1:0] slotq_fields[SLOTS];
  int                  slotq_head;
  int                  slotq_tail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < CTXS; ctx++) begin
        queue_head[ctx] <= 0;
        queue_tail[ctx] <= 0;
      end
    end else begin
      if (push) begin
        queue_idx[ptw_pg_ctx][queue_tail[ptw_pg_ctx]] <= ptw_pg_idx;
        queue_fields[ptw_pg_ctx][queue_tail[ptw_pg_ctx]] <= {ptw_pg_count, ptw_pg_last, ptw_pg_j0,
                                                            ptw_pg_block_only};
        queue_tail[ptw_pg_ctx] <= (queue_tail[ptw_pg_ctx] + 1) % PGQ_DEPTH;
      end
      if (sched_pgq_pop) begin
        queue_head[sched_pgq_pop_ctx] <= (queue_head[sched_pgq_pop_ctx] + 1) % PGQ_DEPTH;
      end
    end
  end

  // ---- Slot queue fields ----
  // The count, last flag and tree fields of each slot queue entry are those
  // of the token that received the slot.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slotq_head <= 0;
      slotq_tail <= 0;
    end else begin
      if (sched_alloc) begin
        slotq_fields[slotq_tail] <= queue_fields[sched_pgq_pop_ctx][queue_head[sched_pgq_pop_ctx]];
        slotq_tail <= (slotq_tail + 1) % SLOTS;
      end
      if (slot_pop) slotq_head <= (slotq_head + 1) % SLOTS;
    end
  end

  a_slot_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_pop |-> {sched_slot_count, sched_slot_last, sched_slot_j0, sched_slot_block_only} ==
                   slotq_fields[slotq_head])
  else $error("aw_sched: slot queue entry of context %0d differs from its token",
              $sampled(sched_slot_ctx));

  // ---- Errors reported this cycle, lowest rank per context ----
  // KV read errors are left out, because their rank comes from the slot
  // table rather than from a port.
  localparam int SOURCES = 5;

  logic [ SOURCES-1:0] source_valid;
  logic [   CTX_W-1:0] source_ctx      [SOURCES];
  logic [  RANK_W-1:0] source_rank     [SOURCES];
  logic [    CTXS-1:0] reported;
  logic [  RANK_W-1:0] reported_rank   [CTXS];
  logic [    CTXS-1:0] reported_s1;
  logic [  RANK_W-1:0] reported_rank_s1[CTXS];
  logic [    CTXS-1:0] reported_s2;
  logic [  RANK_W-1:0] reported_rank_s2[CTXS];

  assign source_valid   = {merge_err_valid, q_err_valid, push && ptw_pg_fault != FAULT_NONE,
                           append_err_valid, mask_err_valid};
  assign source_ctx[0]  = mask_err_ctx;
  assign source_rank[0] = mask_err_rank;
  assign source_ctx[1]  = append_err_ctx;
  assign source_rank[1] = append_err_rank;
  assign source_ctx[2]  = ptw_pg_ctx;
  assign source_rank[2] = {PH_PAGE, ptw_pg_idx, STEP_XLATE};
  assign source_ctx[3]  = q_err_ctx;
  assign source_rank[3] = {PH_Q, {IDX_W{1'b0}}, STEP_XLATE};
  assign source_ctx[4]  = merge_err_ctx;
  assign source_rank[4] = merge_err_rank;

  always_comb begin
    for (int ctx = 0; ctx < CTXS; ctx++) begin
      reported[ctx]      = 1'b0;
      reported_rank[ctx] = '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (source_valid[source] && int'(source_ctx[source]) == ctx &&
            (!reported[ctx] || source_rank[source] < reported_rank[ctx])) begin
          reported[ctx]      = 1'b1;
          reported_rank[ctx] = source_rank[source];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_s1 <= '0;
      reported_s2 <= '0;
    end else begin
      reported_s1      <= reported;
      reported_rank_s1 <= reported_rank;
      reported_s2      <= reported_s1;
      reported_rank_s2 <= reported_rank_s1;
    end
  end

  // ---- Recorded rank per context ----
  // The lowest rank is kept. It falls or holds until the next start, and two
  // cycles after a report it lies at or below the rank reported. The
  // properties read the rank straight from its port, because Verilator
  // samples a wire derived from it a cycle late.
  for (genvar ctx = 0; ctx < CTXS; ctx++) begin : g_rank
    a_err_rank_falls :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctx_err_valid[ctx] && !(csr_start_valid && csr_start_ctx == ctx) |=>
        ctx_err_valid[ctx] &&
        ctx_err_rank[ctx*RANK_W+:RANK_W] <= $past(ctx_err_rank[ctx*RANK_W+:RANK_W]))
    else $error("aw_sched: recorded error rank of context %0d rose", ctx);

    a_err_rank_lowest :
    assert property (@(posedge clk) disable iff (!rst_n)
        reported_s2[ctx] && !$past(csr_start_valid && csr_start_ctx == ctx) |->
        ctx_err_valid[ctx] && ctx_err_rank[ctx*RANK_W+:RANK_W] <= reported_rank_s2[ctx])
    else
      $error(
          "aw_sched: error rank %h of context %0d not kept, %h recorded",
          $sampled(reported_rank_s2[ctx]),
          ctx,
          $sampled(ctx_err_rank[ctx*RANK_W+:RANK_W])
      );
  end

  // ---- No slot above a recorded error ----
  a_alloc_below_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_alloc && ctx_err_valid[sched_kv_ctx] |->
      {PH_PAGE, queue_idx[sched_kv_ctx][queue_head[sched_kv_ctx]], STEP_KV} <
      ctx_err_rank[sched_kv_ctx*RANK_W+:RANK_W])
  else
    $error(
        "aw_sched: slot for page %0d of context %0d, above its recorded error rank %h",
        $sampled(queue_idx[sched_kv_ctx][queue_head[sched_kv_ctx]]),
        $sampled(sched_kv_ctx),
        $sampled(ctx_err_rank[sched_kv_ctx*RANK_W+:RANK_W])
    );

endmodule
