// ============================================================================
// aw_sched_ctx.v : job contexts, error ranking and job end
// ============================================================================

module aw_sched_ctx (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_merge,
    csr_urgent_accept,
    start_scale,
    start_count,
    ctx_active,
    ctx_urgent,
    ctx_older,
    ctx_err_valid,
    ctx_err_rank,
    ctx_scale,
    q_stop,
    sched_abort,
    ptw_pg_valid,
    sched_pg_ready,
    ptw_pg_ctx,
    ptw_pg_idx,
    ptw_pg_visit,
    ptw_pg_fault,
    sched_pgq_pop,
    sched_pgq_pop_ctx,
    pop_end,
    pgq_empty,
    sched_alloc,
    alloc_ctx,
    alloc_last,
    slot_ctx,
    slot_idx,
    ctx_slot_held,
    slot_avail_any,
    mask_err_valid,
    mask_err_ctx,
    mask_err_code,
    mask_err_rank,
    append_err_valid,
    append_err_ctx,
    append_err_code,
    append_err_rank,
    q_err_valid,
    q_err_ctx,
    merge_err_valid,
    merge_err_ctx,
    merge_err_code,
    merge_err_rank,
    ctx_merge,
    merge_end_ok,
    merge_ok,
    merge_end_pop,
    fetch_qtr_done,
    fetch_qtr_slot,
    fetch_qtr_err,
    q_busy,
    mask_ctx_busy,
    ptw_ctx_busy,
    fetch_ctx_busy,
    append_ctx_busy,
    fetch_kv_issue,
    fetch_kv_issue_ctx,
    sched_bulk_pause,
    sched_end_valid,
    csr_end_ready,
    sched_end_ctx,
    sched_end_status,
    sched_end_pages,
    sched_end_mode
);

  `include "aw_params.vh"
  `include "aw_codes.vh"

  // ---- Error sources ----
  localparam SRC_MASK = 0;
  localparam SRC_APPEND = 1;
  localparam SRC_FAULT = 2;
  localparam SRC_Q = 3;
  localparam SRC_KV = 4;
  localparam SRC_MERGE = 5;
  localparam SRCS = 6;

  localparam RANK_PHASE_LSB = AW_RANK_W - AW_PHASE_W;
  localparam RANK_IDX_LSB = AW_STEP_W;
  localparam ORDER_ADDR_W = $clog2(AW_CTX_NUM);

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire csr_start_urgent;
  input wire csr_start_merge;
  input wire [AW_CTX_NUM-1:0] csr_urgent_accept;
  input wire [AW_FP_W-1:0] start_scale;
  input wire [AW_MERGE_K_W-1:0] start_count;
  output wire [AW_CTX_NUM-1:0] ctx_active;
  output wire [AW_CTX_NUM-1:0] ctx_urgent;
  output wire [AW_CTX_NUM*AW_CTX_NUM-1:0] ctx_older;
  output wire [AW_CTX_NUM-1:0] ctx_err_valid;
  output wire [AW_CTX_NUM*AW_RANK_W-1:0] ctx_err_rank;
  output wire [AW_CTX_NUM*AW_FP_W-1:0] ctx_scale;
  output wire [AW_CTX_NUM-1:0] q_stop;
  output wire [AW_CTX_NUM-1:0] sched_abort;
  input wire ptw_pg_valid;
  input wire sched_pg_ready;
  input wire [AW_CTX_W-1:0] ptw_pg_ctx;
  input wire [AW_IDX_W-1:0] ptw_pg_idx;
  input wire ptw_pg_visit;
  input wire [AW_FAULT_W-1:0] ptw_pg_fault;
  input wire sched_pgq_pop;
  input wire [AW_CTX_W-1:0] sched_pgq_pop_ctx;
  input wire pop_end;
  input wire [AW_CTX_NUM-1:0] pgq_empty;
  input wire sched_alloc;
  input wire [AW_CTX_W-1:0] alloc_ctx;
  input wire alloc_last;
  input wire [AW_SLOTS*AW_CTX_W-1:0] slot_ctx;
  input wire [AW_SLOTS*AW_IDX_W-1:0] slot_idx;
  input wire [AW_CTX_NUM-1:0] ctx_slot_held;
  input wire slot_avail_any;
  input wire mask_err_valid;
  input wire [AW_CTX_W-1:0] mask_err_ctx;
  input wire [AW_STATUS_W-1:0] mask_err_code;
  input wire [AW_RANK_W-1:0] mask_err_rank;
  input wire append_err_valid;
  input wire [AW_CTX_W-1:0] append_err_ctx;
  input wire [AW_STATUS_W-1:0] append_err_code;
  input wire [AW_RANK_W-1:0] append_err_rank;
  input wire q_err_valid;
  input wire [AW_CTX_W-1:0] q_err_ctx;
  input wire merge_err_valid;
  input wire [AW_CTX_W-1:0] merge_err_ctx;
  input wire [AW_STATUS_W-1:0] merge_err_code;
  input wire [AW_RANK_W-1:0] merge_err_rank;
  input wire [AW_CTX_NUM-1:0] ctx_merge;
  input wire [AW_CTX_NUM-1:0] merge_end_ok;
  input wire [AW_CTX_NUM-1:0] merge_ok;
  output wire merge_end_pop;
  input wire fetch_qtr_done;
  input wire [AW_SLOT_W-1:0] fetch_qtr_slot;
  input wire fetch_qtr_err;
  input wire [AW_CTX_NUM-1:0] q_busy;
  input wire [AW_CTX_NUM-1:0] mask_ctx_busy;
  input wire [AW_CTX_NUM-1:0] ptw_ctx_busy;
  input wire [AW_CTX_NUM-1:0] fetch_ctx_busy;
  input wire [AW_CTX_NUM-1:0] append_ctx_busy;
  input wire fetch_kv_issue;
  input wire [AW_CTX_W-1:0] fetch_kv_issue_ctx;
  output wire sched_bulk_pause;
  output wire sched_end_valid;
  input wire csr_end_ready;
  output wire [AW_CTX_W-1:0] sched_end_ctx;
  output wire [AW_STATUS_W-1:0] sched_end_status;
  output wire [AW_IDX_W-1:0] sched_end_pages;
  output wire [AW_MODE_W-1:0] sched_end_mode;

  // ---- Context state ----
  reg [AW_CTX_NUM-1:0] active_q;
  reg [AW_CTX_NUM-1:0] urgent_q;
  reg [AW_CTX_NUM*AW_CTX_NUM-1:0] older_q;
  reg [AW_CTX_NUM*AW_FP_W-1:0] scale_q;
  reg [AW_CTX_NUM-1:0] err_valid_q;
  reg [AW_CTX_NUM*AW_RANK_W-1:0] err_rank_q;
  reg [AW_CTX_NUM*AW_STATUS_W-1:0] err_code_q;
  reg [AW_CTX_NUM*AW_IDX_W-1:0] visits_q;
  reg [AW_CTX_NUM-1:0] end_seen_q;
  reg [AW_CTX_NUM-1:0] last_alloc_q;
  reg [AW_CTX_NUM-1:0] urgent_wait_q;

  // ---- End offer ----
  reg end_valid_q;
  reg [AW_CTX_W-1:0] end_ctx_q;
  reg [AW_STATUS_W-1:0] end_status_q;
  reg [AW_IDX_W-1:0] end_pages_q;
  reg [AW_MODE_W-1:0] end_mode_q;
  reg end_merge_q;

  wire push = ptw_pg_valid && sched_pg_ready;
  wire end_fire = end_valid_q && csr_end_ready;

  // ---- Error capture ----
  // Every source is registered first, then the lowest rank per context is
  // kept. Ties go to the lower source number.
  reg [SRCS-1:0] src_valid_s1;
  reg [SRCS*AW_CTX_W-1:0] src_ctx_s1;
  reg [SRCS*AW_STATUS_W-1:0] src_code_s1;
  reg [SRCS*AW_RANK_W-1:0] src_rank_s1;

  wire [AW_SLOT_W-1:0] kv_slot = fetch_qtr_slot;
  wire [AW_CTX_W-1:0] kv_ctx = slot_ctx[kv_slot*AW_CTX_W+:AW_CTX_W];
  wire [AW_IDX_W-1:0] kv_idx = slot_idx[kv_slot*AW_IDX_W+:AW_IDX_W];
  wire [AW_STATUS_W-1:0] fault_code = (ptw_pg_fault == AW_FAULT_PAGE) ? AW_ST_FAULT : AW_ST_BUSERR;

  wire [SRCS-1:0] src_valid;
  wire [SRCS*AW_CTX_W-1:0] src_ctx;
  wire [SRCS*AW_STATUS_W-1:0] src_code;
  wire [SRCS*AW_RANK_W-1:0] src_rank;

  assign src_valid[SRC_MASK]                           = mask_err_valid;
  assign src_ctx[SRC_MASK*AW_CTX_W+:AW_CTX_W]          = mask_err_ctx;
  assign src_code[SRC_MASK*AW_STATUS_W+:AW_STATUS_W]   = mask_err_code;
  assign src_rank[SRC_MASK*AW_RANK_W+:AW_RANK_W]       = mask_err_rank;

  assign src_valid[SRC_APPEND]                         = append_err_valid;
  assign src_ctx[SRC_APPEND*AW_CTX_W+:AW_CTX_W]        = append_err_ctx;
  assign src_code[SRC_APPEND*AW_STATUS_W+:AW_STATUS_W] = append_err_code;
  assign src_rank[SRC_APPEND*AW_RANK_W+:AW_RANK_W]     = append_err_rank;

  assign src_valid[SRC_FAULT]                          = push && (ptw_pg_fault != AW_FAULT_NONE);
  assign src_ctx[SRC_FAULT*AW_CTX_W+:AW_CTX_W]         = ptw_pg_ctx;
  assign src_code[SRC_FAULT*AW_STATUS_W+:AW_STATUS_W]  = fault_code;
  assign src_rank[SRC_FAULT*AW_RANK_W+:AW_RANK_W]      = {AW_PH_PAGE, ptw_pg_idx, AW_STEP_XLATE};

  assign src_valid[SRC_Q]                              = q_err_valid;
  assign src_ctx[SRC_Q*AW_CTX_W+:AW_CTX_W]             = q_err_ctx;
  assign src_code[SRC_Q*AW_STATUS_W+:AW_STATUS_W]      = AW_ST_BUSERR;
  assign src_rank[SRC_Q*AW_RANK_W+:AW_RANK_W]          = {AW_PH_Q, {AW_IDX_W{1'b0}}, AW_STEP_XLATE};

  assign src_valid[SRC_KV]                             = fetch_qtr_done && fetch_qtr_err;
  assign src_ctx[SRC_KV*AW_CTX_W+:AW_CTX_W]            = kv_ctx;
  assign src_code[SRC_KV*AW_STATUS_W+:AW_STATUS_W]     = AW_ST_BUSERR;
  assign src_rank[SRC_KV*AW_RANK_W+:AW_RANK_W]         = {AW_PH_PAGE, kv_idx, AW_STEP_KV};

  assign src_valid[SRC_MERGE]                          = merge_err_valid;
  assign src_ctx[SRC_MERGE*AW_CTX_W+:AW_CTX_W]         = merge_err_ctx;
  assign src_code[SRC_MERGE*AW_STATUS_W+:AW_STATUS_W]  = merge_err_code;
  assign src_rank[SRC_MERGE*AW_RANK_W+:AW_RANK_W]      = merge_err_rank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_valid_s1 <= {SRCS{1'b0}};
    end else begin
      src_valid_s1 <= src_valid;
    end
  end

  always @(posedge clk) begin
    src_ctx_s1  <= src_ctx;
    src_code_s1 <= src_code;
    src_rank_s1 <= src_rank;
  end

  // ---- Lowest rank ----
  reg [SRCS-1:0] src_win;
  integer source;
  integer other;
  always @* begin
    for (source = 0; source < SRCS; source = source + 1) begin
      src_win[source] = src_valid_s1[source] &&
          (!err_valid_q[src_ctx_s1[source*AW_CTX_W+:AW_CTX_W]] ||
           (src_rank_s1[source*AW_RANK_W+:AW_RANK_W] <
            err_rank_q[src_ctx_s1[source*AW_CTX_W+:AW_CTX_W]*AW_RANK_W+:AW_RANK_W]));
      for (other = 0; other < SRCS; other = other + 1) begin
        if ((other != source) && src_valid_s1[other] &&
            (src_ctx_s1[other*AW_CTX_W+:AW_CTX_W] == src_ctx_s1[source*AW_CTX_W+:AW_CTX_W])) begin
          if ((other < source) ? (src_rank_s1[other*AW_RANK_W+:AW_RANK_W] <=
                                  src_rank_s1[source*AW_RANK_W+:AW_RANK_W]) :
                                 (src_rank_s1[other*AW_RANK_W+:AW_RANK_W] <
                                  src_rank_s1[source*AW_RANK_W+:AW_RANK_W])) begin
            src_win[source] = 1'b0;
          end
        end
      end
    end
  end

  // ---- Per-context state ----
  genvar ctx;
  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_ctx
      wire start_hit = csr_start_valid && (csr_start_ctx == ctx);
      wire push_hit = push && (ptw_pg_ctx == ctx);
      wire pop_end_hit = sched_pgq_pop && (sched_pgq_pop_ctx == ctx) && pop_end;
      wire last_hit = sched_alloc && (alloc_ctx == ctx) && alloc_last;
      wire issue_hit = fetch_kv_issue && (fetch_kv_issue_ctx == ctx);
      wire end_hit = end_fire && (end_ctx_q == ctx);

      reg err_hit;
      reg [AW_RANK_W-1:0] err_rank;
      reg [AW_STATUS_W-1:0] err_code;
      integer err_source;
      always @* begin
        err_hit  = 1'b0;
        err_rank = {AW_RANK_W{1'b0}};
        err_code = AW_ST_OK;
        for (err_source = 0; err_source < SRCS; err_source = err_source + 1) begin
          if (src_win[err_source] && (src_ctx_s1[err_source*AW_CTX_W+:AW_CTX_W] == ctx)) begin
            err_hit  = 1'b1;
            err_rank = src_rank_s1[err_source*AW_RANK_W+:AW_RANK_W];
            err_code = src_code_s1[err_source*AW_STATUS_W+:AW_STATUS_W];
          end
        end
      end

      // A merge job takes no token, so its visit count starts at K, the
      // page count of its record.
      wire [AW_IDX_W-1:0] start_visits = csr_start_merge ?
          {{(AW_IDX_W - AW_MERGE_K_W) {1'b0}}, start_count} : {AW_IDX_W{1'b0}};

      // Job order: a starting context becomes younger than every other.
      integer peer;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (peer = 0; peer < AW_CTX_NUM; peer = peer + 1) begin
            older_q[ctx*AW_CTX_NUM+peer] <= 1'b0;
          end
        end else begin
          for (peer = 0; peer < AW_CTX_NUM; peer = peer + 1) begin
            if (start_hit) begin
              older_q[ctx*AW_CTX_NUM+peer] <= 1'b0;
            end else if (csr_start_valid && (csr_start_ctx == peer[AW_CTX_W-1:0]) && (peer != ctx)) begin
              older_q[ctx*AW_CTX_NUM+peer] <= 1'b1;
            end
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q[ctx]                            <= 1'b0;
          urgent_q[ctx]                            <= 1'b0;
          err_valid_q[ctx]                         <= 1'b0;
          err_rank_q[ctx*AW_RANK_W+:AW_RANK_W]     <= {AW_RANK_W{1'b0}};
          err_code_q[ctx*AW_STATUS_W+:AW_STATUS_W] <= AW_ST_OK;
          visits_q[ctx*AW_IDX_W+:AW_IDX_W]         <= {AW_IDX_W{1'b0}};
          end_seen_q[ctx]                          <= 1'b0;
          last_alloc_q[ctx]                        <= 1'b0;
          urgent_wait_q[ctx]                       <= 1'b0;
        end else if (start_hit) begin
          active_q[ctx]                            <= 1'b1;
          urgent_q[ctx]                            <= csr_start_urgent;
          err_valid_q[ctx]                         <= 1'b0;
          err_rank_q[ctx*AW_RANK_W+:AW_RANK_W]     <= {AW_RANK_W{1'b0}};
          err_code_q[ctx*AW_STATUS_W+:AW_STATUS_W] <= AW_ST_OK;
          visits_q[ctx*AW_IDX_W+:AW_IDX_W]         <= start_visits;
          end_seen_q[ctx]                          <= 1'b0;
          last_alloc_q[ctx]                        <= 1'b0;
          urgent_wait_q[ctx]                       <= csr_start_urgent && !csr_start_merge;
        end else begin
          if (end_hit) begin
            active_q[ctx] <= 1'b0;
          end
          if (err_hit) begin
            err_valid_q[ctx]                         <= 1'b1;
            err_rank_q[ctx*AW_RANK_W+:AW_RANK_W]     <= err_rank;
            err_code_q[ctx*AW_STATUS_W+:AW_STATUS_W] <= err_code;
          end
          if (push_hit && ptw_pg_visit) begin
            visits_q[ctx*AW_IDX_W+:AW_IDX_W] <= visits_q[ctx*AW_IDX_W+:AW_IDX_W] + 1'b1;
          end
          if (pop_end_hit) begin
            end_seen_q[ctx] <= 1'b1;
          end
          if (last_hit) begin
            last_alloc_q[ctx] <= 1'b1;
          end

          // The urgent job stops waiting at its first KV burst, at an error,
          // or once its stream is over with nothing left in a slot or in its
          // queue. A slot it holds at an error may be released only behind
          // bulk pages that the pause would hold.
          if (issue_hit || end_hit || err_hit ||
              (end_seen_q[ctx] && pgq_empty[ctx] && !ctx_slot_held[ctx])) begin
            urgent_wait_q[ctx] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (start_hit) begin
          scale_q[ctx*AW_FP_W+:AW_FP_W] <= start_scale;
        end
      end

      // Q reads stop only for an error that ranks at or before Q, because
      // pages below a later error still need the Q array. A merge job reads
      // no Q array, and its kind flag is set from the cycle after the start,
      // the first in which aw_sched_q could request.
      wire [AW_PHASE_W-1:0] err_phase = err_rank_q[ctx*AW_RANK_W+RANK_PHASE_LSB+:AW_PHASE_W];
      assign q_stop[ctx] = (err_valid_q[ctx] && (err_phase <= AW_PH_Q)) || ctx_merge[ctx];
    end
  endgenerate

  assign ctx_active       = active_q;
  assign ctx_urgent       = urgent_q;
  assign ctx_older        = older_q;
  assign ctx_err_valid    = err_valid_q;
  assign ctx_err_rank     = err_rank_q;
  assign ctx_scale        = scale_q;
  assign sched_abort      = err_valid_q;

  // ---- Bulk pause ----
  // aw_csr holds the wait of an urgent job from its acceptance to its start,
  // and the context's own flag takes over at the start. The pause is dropped
  // while every slot is taken, so partly read bulk pages keep moving and
  // free a slot for the urgent job.
  wire [AW_CTX_NUM-1:0] urgent_wait = urgent_wait_q | csr_urgent_accept;

  assign sched_bulk_pause = (|urgent_wait) && slot_avail_any;

  // ---- Ticket order ----
  // PV and DROP ends leave in the order of their last-page allocations.
  wire                  order_valid;
  wire [  AW_CTX_W-1:0] order_head;
  wire                  order_push_ready;
  wire [ORDER_ADDR_W:0] order_count;
  wire                  ordered_end = (end_mode_q == AW_MODE_PV) || (end_mode_q == AW_MODE_DROP);

  aw_lib_fifo #(
      .WIDTH(AW_CTX_W),
      .DEPTH(AW_CTX_NUM)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sched_alloc && alloc_last),
      .push_ready(order_push_ready),
      .push_data (alloc_ctx),
      .pop_valid (order_valid),
      .pop_ready (end_fire && ordered_end),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  wire                              unused_order_ready = order_push_ready;
  wire [            ORDER_ADDR_W:0] unused_order_count = order_count;
  // verilator lint_on UNUSEDSIGNAL

  // ---- Job end ----
  wire [            AW_CTX_NUM-1:0] end_ok;
  wire [AW_CTX_NUM*AW_STATUS_W-1:0] ctx_status;
  wire [   AW_CTX_NUM*AW_IDX_W-1:0] ctx_pages;
  wire [  AW_CTX_NUM*AW_MODE_W-1:0] ctx_mode;

  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_end
      // A unit may drop its busy level in the cycle of its error pulse, so
      // errors still on their way to the ranking also hold the end back.
      reg err_pending;
      integer pend_source;
      always @* begin
        err_pending = 1'b0;
        for (pend_source = 0; pend_source < SRCS; pend_source = pend_source + 1) begin
          if ((src_valid[pend_source] && (src_ctx[pend_source*AW_CTX_W+:AW_CTX_W] == ctx)) ||
              (src_valid_s1[pend_source] && (src_ctx_s1[pend_source*AW_CTX_W+:AW_CTX_W] == ctx))) begin
            err_pending = 1'b1;
          end
        end
      end

      wire page_quiet = (end_seen_q[ctx] || err_valid_q[ctx]) && pgq_empty[ctx] &&
          !ctx_slot_held[ctx] && !q_busy[ctx] && !mask_ctx_busy[ctx] && !ptw_ctx_busy[ctx] &&
          !fetch_ctx_busy[ctx] && !append_ctx_busy[ctx] && !(ptw_pg_valid && (ptw_pg_ctx == ctx));

      // A merge job is quiet once aw_merge has ended it, it is the oldest
      // merge end still waiting, and its last reads have left aw_fetch.
      wire merge_quiet = merge_end_ok[ctx] && !fetch_ctx_busy[ctx];

      wire quiet = active_q[ctx] && !err_pending && (ctx_merge[ctx] ? merge_quiet : page_quiet);

      wire [AW_PHASE_W-1:0] phase = err_rank_q[ctx*AW_RANK_W+RANK_PHASE_LSB+:AW_PHASE_W];
      wire [AW_IDX_W-1:0] err_idx = err_rank_q[ctx*AW_RANK_W+RANK_IDX_LSB+:AW_IDX_W];
      wire page_phase = (phase == AW_PH_PAGE);
      wire [AW_IDX_W-1:0] visits = visits_q[ctx*AW_IDX_W+:AW_IDX_W];
      wire [AW_MODE_W-1:0] page_mode = err_valid_q[ctx] ?
          (last_alloc_q[ctx] ? AW_MODE_DROP : AW_MODE_NONE) :
          ((visits == {AW_IDX_W{1'b0}}) ? AW_MODE_ZERO : AW_MODE_PV);
      wire [AW_MODE_W-1:0] merge_mode = merge_ok[ctx] ? AW_MODE_MERGE : AW_MODE_NONE;
      wire [AW_MODE_W-1:0] mode = ctx_merge[ctx] ? merge_mode : page_mode;
      wire ordered = !ctx_merge[ctx] &&
          (err_valid_q[ctx] ? last_alloc_q[ctx] : (visits != {AW_IDX_W{1'b0}}));

      assign ctx_mode[ctx*AW_MODE_W+:AW_MODE_W] = mode;
      assign ctx_status[ctx*AW_STATUS_W+:AW_STATUS_W] = err_valid_q[ctx] ?
          err_code_q[ctx*AW_STATUS_W+:AW_STATUS_W] : AW_ST_OK;
      assign ctx_pages[ctx*AW_IDX_W+:AW_IDX_W] = !err_valid_q[ctx] ? visits :
          (page_phase ? err_idx : {AW_IDX_W{1'b0}});
      assign end_ok[ctx] = quiet && (!ordered || (order_valid && (order_head == ctx)));
    end
  endgenerate

  wire [AW_CTX_NUM-1:0] end_pick = end_ok & ~(end_ok - 1'b1);

  reg [AW_CTX_W-1:0] end_pick_ctx;
  integer pick_index;
  always @* begin
    end_pick_ctx = {AW_CTX_W{1'b0}};
    for (pick_index = 0; pick_index < AW_CTX_NUM; pick_index = pick_index + 1) begin
      if (end_pick[pick_index]) begin
        end_pick_ctx = pick_index[AW_CTX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else if (!end_valid_q) begin
      end_valid_q <= |end_ok;
    end else if (csr_end_ready) begin
      end_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!end_valid_q) begin
      end_ctx_q    <= end_pick_ctx;
      end_status_q <= ctx_status[end_pick_ctx*AW_STATUS_W+:AW_STATUS_W];
      end_pages_q  <= ctx_pages[end_pick_ctx*AW_IDX_W+:AW_IDX_W];
      end_mode_q   <= ctx_mode[end_pick_ctx*AW_MODE_W+:AW_MODE_W];
      end_merge_q  <= ctx_merge[end_pick_ctx];
    end
  end

  assign merge_end_pop    = end_fire && end_merge_q;

  assign sched_end_valid  = end_valid_q;
  assign sched_end_ctx    = end_ctx_q;
  assign sched_end_status = end_status_q;
  assign sched_end_pages  = end_pages_q;
  assign sched_end_mode   = end_mode_q;

endmodule
