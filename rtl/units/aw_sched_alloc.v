// ============================================================================
// aw_sched_alloc.v : page queues, slot allocation and slot queue
// ============================================================================

module aw_sched_alloc (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    ctx_active,
    ctx_urgent,
    ctx_older,
    ctx_setup_ok,
    ctx_err_valid,
    ctx_err_rank,
    ctx_scale,
    ptw_pg_valid,
    sched_pg_ready,
    ptw_pg_ctx,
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
    pop_end,
    pgq_empty,
    kvbuf_slot_free,
    sched_alloc,
    sched_alloc_slot,
    alloc_last,
    sched_kv_valid,
    fetch_kv_ready,
    sched_kv_slot,
    sched_kv_ctx,
    sched_kv_addr,
    sched_kv_urgent,
    sched_kv_hold,
    slot_ctx,
    slot_idx,
    ctx_slot_held,
    slot_avail_any,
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
    sched_slot_vscale
);

  `include "aw_params.vh"
  `include "aw_codes.vh"

  // ---- Page queue entry ----
  localparam TK_IDX_LSB = 0;
  localparam TK_COUNT_LSB = TK_IDX_LSB + AW_IDX_W;
  localparam TK_VISIT_BIT = TK_COUNT_LSB + AW_COUNT_W;
  localparam TK_LAST_BIT = TK_VISIT_BIT + 1;
  localparam TK_TAIL_BIT = TK_LAST_BIT + 1;
  localparam TK_END_BIT = TK_TAIL_BIT + 1;
  localparam TK_FAULT_LSB = TK_END_BIT + 1;
  localparam TK_ADDR_LSB = TK_FAULT_LSB + AW_FAULT_W;
  localparam TK_KSCALE_LSB = TK_ADDR_LSB + AW_ADDR_W;
  localparam TK_VSCALE_LSB = TK_KSCALE_LSB + AW_FP_W;
  localparam TK_TREE_LSB = TK_VSCALE_LSB + AW_FP_W;
  localparam TK_W = TK_TREE_LSB + AW_TOKEN_TREE_W;

  // ---- Slot queue entry ----
  localparam SQ_SLOT_LSB = 0;
  localparam SQ_CTX_LSB = SQ_SLOT_LSB + AW_SLOT_W;
  localparam SQ_FIRST_BIT = SQ_CTX_LSB + AW_CTX_W;
  localparam SQ_LAST_BIT = SQ_FIRST_BIT + 1;
  localparam SQ_COUNT_LSB = SQ_LAST_BIT + 1;
  localparam SQ_SCALE_LSB = SQ_COUNT_LSB + AW_COUNT_W;
  localparam SQ_KSCALE_LSB = SQ_SCALE_LSB + AW_FP_W;
  localparam SQ_VSCALE_LSB = SQ_KSCALE_LSB + AW_FP_W;
  localparam SQ_TREE_LSB = SQ_VSCALE_LSB + AW_FP_W;
  localparam SQ_W = SQ_TREE_LSB + AW_TOKEN_TREE_W;

  localparam PGQ_ADDR_W = $clog2(AW_PGQ_DEPTH);
  localparam SQ_DEPTH = AW_SLOTS;
  localparam SQ_ADDR_W = $clog2(SQ_DEPTH);

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire [AW_CTX_NUM-1:0] ctx_active;
  input wire [AW_CTX_NUM-1:0] ctx_urgent;
  input wire [AW_CTX_NUM*AW_CTX_NUM-1:0] ctx_older;
  input wire [AW_CTX_NUM-1:0] ctx_setup_ok;
  input wire [AW_CTX_NUM-1:0] ctx_err_valid;
  input wire [AW_CTX_NUM*AW_RANK_W-1:0] ctx_err_rank;
  input wire [AW_CTX_NUM*AW_FP_W-1:0] ctx_scale;
  input wire ptw_pg_valid;
  output wire sched_pg_ready;
  input wire [AW_CTX_W-1:0] ptw_pg_ctx;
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
  output wire pop_end;
  output wire [AW_CTX_NUM-1:0] pgq_empty;
  input wire [AW_SLOTS-1:0] kvbuf_slot_free;
  output wire sched_alloc;
  output wire [AW_SLOT_W-1:0] sched_alloc_slot;
  output wire alloc_last;
  output wire sched_kv_valid;
  input wire fetch_kv_ready;
  output wire [AW_SLOT_W-1:0] sched_kv_slot;
  output wire [AW_CTX_W-1:0] sched_kv_ctx;
  output wire [AW_ADDR_W-1:0] sched_kv_addr;
  output wire sched_kv_urgent;
  output wire sched_kv_hold;
  output wire [AW_SLOTS*AW_CTX_W-1:0] slot_ctx;
  output wire [AW_SLOTS*AW_IDX_W-1:0] slot_idx;
  output wire [AW_CTX_NUM-1:0] ctx_slot_held;
  output wire slot_avail_any;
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

  // ---- Token input ----
  // Credits in aw_mask guarantee room, so the port stays open outside reset.
  reg pg_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_ready_q <= 1'b0;
    end else begin
      pg_ready_q <= 1'b1;
    end
  end

  assign sched_pg_ready = pg_ready_q;

  wire push = ptw_pg_valid && pg_ready_q;
  wire [TK_W-1:0] push_token;

  assign push_token[TK_IDX_LSB+:AW_IDX_W]                      = ptw_pg_idx;
  assign push_token[TK_COUNT_LSB+:AW_COUNT_W]                  = ptw_pg_count;
  assign push_token[TK_VISIT_BIT]                              = ptw_pg_visit;
  assign push_token[TK_LAST_BIT]                               = ptw_pg_last;
  assign push_token[TK_TAIL_BIT]                               = ptw_pg_tail;
  assign push_token[TK_END_BIT]                                = ptw_pg_end;
  assign push_token[TK_FAULT_LSB+:AW_FAULT_W]                  = ptw_pg_fault;
  assign push_token[TK_ADDR_LSB+:AW_ADDR_W]                    = ptw_pg_addr;
  assign push_token[TK_KSCALE_LSB+:AW_FP_W]                    = ptw_pg_kscale;
  assign push_token[TK_VSCALE_LSB+:AW_FP_W]                    = ptw_pg_vscale;
  assign push_token[TK_TREE_LSB+AW_TOKEN_J0_LSB+:AW_TREE_J0_W] = ptw_pg_j0;
  assign push_token[TK_TREE_LSB+AW_TOKEN_BLOCK_ONLY_BIT]       = ptw_pg_block_only;

  // ---- Page queues ----
  wire [AW_CTX_NUM-1:0] head_valid;
  wire [AW_CTX_NUM*TK_W-1:0] head_token;
  wire [AW_CTX_NUM-1:0] pop_hit;
  wire [AW_CTX_NUM-1:0] need_slot;

  genvar ctx;
  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_pgq
      wire [PGQ_ADDR_W:0] count;
      wire push_ready;
      wire [TK_W-1:0] head = head_token[ctx*TK_W+:TK_W];

      // The queue's own ready is not used: an overflow is a credit fault
      // and is caught by the checker.
      aw_lib_fifo #(
          .WIDTH(TK_W),
          .DEPTH(AW_PGQ_DEPTH)
      ) u_queue (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push && (ptw_pg_ctx == ctx)),
          .push_ready(push_ready),
          .push_data (push_token),
          .pop_valid (head_valid[ctx]),
          .pop_ready (pop_hit[ctx]),
          .pop_data  (head_token[ctx*TK_W+:TK_W]),
          .count     (count)
      );

      assign pgq_empty[ctx] = (count == {(PGQ_ADDR_W + 1) {1'b0}});

      // A page is read only while its KV read ranks below the recorded
      // error, so an earlier error can still take its place.
      wire [AW_RANK_W-1:0] page_rank = {AW_PH_PAGE, head[TK_IDX_LSB+:AW_IDX_W], AW_STEP_KV};
      wire rank_ok = !ctx_err_valid[ctx] || (page_rank < ctx_err_rank[ctx*AW_RANK_W+:AW_RANK_W]);

      assign need_slot[ctx] = head[TK_VISIT_BIT] && (head[TK_FAULT_LSB+:AW_FAULT_W] == AW_FAULT_NONE) &&
          rank_ok;

      // verilator lint_off UNUSEDSIGNAL
      wire unused_push_ready = push_ready;
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  // ---- Slot state ----
  reg [AW_SLOTS-1:0] held_q;
  reg [AW_SLOTS-1:0] fresh_q;
  reg [AW_SLOTS-1:0] bulk_q;
  reg [AW_SLOTS*AW_CTX_W-1:0] slot_ctx_q;
  reg [AW_SLOTS*AW_IDX_W-1:0] slot_idx_q;
  reg [AW_CTX_NUM-1:0] first_q;

  wire [AW_SLOTS-1:0] avail = kvbuf_slot_free & ~held_q;
  wire [AW_SLOTS-1:0] bulk_held = held_q & bulk_q;

  // Bulk pages may hold three slots, so one is always left for urgent work.
  wire bulk_full = (bulk_held[0] && bulk_held[1] && bulk_held[2]) ||
      (bulk_held[0] && bulk_held[1] && bulk_held[3]) ||
      (bulk_held[0] && bulk_held[2] && bulk_held[3]) ||
      (bulk_held[1] && bulk_held[2] && bulk_held[3]);

  // ---- Allocation pick ----
  // The oldest urgent job with a page that needs a slot goes first,
  // otherwise the oldest bulk job.
  wire slotq_push_ready;
  wire [AW_CTX_NUM-1:0] candidate = ctx_active & head_valid & need_slot & ctx_setup_ok &
      (ctx_urgent | {AW_CTX_NUM{!bulk_full}});
  wire [AW_CTX_NUM-1:0] urgent_candidate = candidate & ctx_urgent;
  wire [AW_CTX_NUM-1:0] pick_set = (|urgent_candidate) ? urgent_candidate : candidate;
  wire go = (|avail) && fetch_kv_ready && slotq_push_ready;

  reg [AW_CTX_NUM-1:0] oldest;
  integer this_ctx;
  integer other_ctx;
  always @* begin
    for (this_ctx = 0; this_ctx < AW_CTX_NUM; this_ctx = this_ctx + 1) begin
      oldest[this_ctx] = pick_set[this_ctx];
      for (other_ctx = 0; other_ctx < AW_CTX_NUM; other_ctx = other_ctx + 1) begin
        if ((other_ctx != this_ctx) && pick_set[other_ctx] &&
            ctx_older[other_ctx*AW_CTX_NUM+this_ctx]) begin
          oldest[this_ctx] = 1'b0;
        end
      end
    end
  end

  // ---- Oldest candidate ----
  reg [AW_CTX_W-1:0] alloc_ctx;
  integer alloc_index;
  always @* begin
    alloc_ctx = {AW_CTX_W{1'b0}};
    for (alloc_index = 0; alloc_index < AW_CTX_NUM; alloc_index = alloc_index + 1) begin
      if (oldest[alloc_index]) begin
        alloc_ctx = alloc_index[AW_CTX_W-1:0];
      end
    end
  end

  wire [      TK_W-1:0] alloc_token = head_token[alloc_ctx*TK_W+:TK_W];

  // The enable is the OR of the candidates behind go, so the oldest pick
  // stays off the path to the KV command enable in aw_fetch. Every started
  // context is ordered against every other, so a nonempty candidate set has
  // exactly one oldest, whose token gives the command fields.
  wire [AW_CTX_NUM-1:0] alloc_hit = oldest & {AW_CTX_NUM{go}};
  wire                  alloc_any = go && (|candidate);

  // ---- Pop without a slot ----
  // Tokens that need no slot leave in cycles without an allocation.
  wire [AW_CTX_NUM-1:0] discard = head_valid & ~need_slot;
  wire [AW_CTX_NUM-1:0] discard_hit = (discard & ~(discard - 1'b1)) & {AW_CTX_NUM{!alloc_any}};

  assign pop_hit = alloc_hit | discard_hit;

  reg [AW_CTX_W-1:0] pop_ctx;
  integer pop_index;
  always @* begin
    pop_ctx = {AW_CTX_W{1'b0}};
    for (pop_index = 0; pop_index < AW_CTX_NUM; pop_index = pop_index + 1) begin
      if (pop_hit[pop_index]) begin
        pop_ctx = pop_index[AW_CTX_W-1:0];
      end
    end
  end

  wire [TK_W-1:0] pop_token = head_token[pop_ctx*TK_W+:TK_W];

  assign sched_pgq_pop     = |pop_hit;
  assign sched_pgq_pop_ctx = pop_ctx;
  assign pop_end           = pop_token[TK_END_BIT];

  // ---- Free slot pick ----
  wire [AW_SLOTS-1:0] slot_hit = avail & ~(avail - 1'b1);
  reg [AW_SLOT_W-1:0] slot;
  integer slot_index;
  always @* begin
    slot = {AW_SLOT_W{1'b0}};
    for (slot_index = 0; slot_index < AW_SLOTS; slot_index = slot_index + 1) begin
      if (slot_hit[slot_index]) begin
        slot = slot_index[AW_SLOT_W-1:0];
      end
    end
  end

  // ---- First page per job ----
  integer first_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= {AW_CTX_NUM{1'b0}};
    end else begin
      for (first_index = 0; first_index < AW_CTX_NUM; first_index = first_index + 1) begin
        if (csr_start_valid && (csr_start_ctx == first_index[AW_CTX_W-1:0])) begin
          first_q[first_index] <= 1'b1;
        end else if (alloc_hit[first_index]) begin
          first_q[first_index] <= 1'b0;
        end
      end
    end
  end

  // ---- Slot table ----
  // A slot stays held from its allocation until kvbuf_slot_free shows it
  // free again. The cycle after the allocation is skipped, because the
  // owner state only leaves FREE at that edge.
  integer table_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q  <= {AW_SLOTS{1'b0}};
      fresh_q <= {AW_SLOTS{1'b0}};
      bulk_q  <= {AW_SLOTS{1'b0}};
    end else begin
      for (table_index = 0; table_index < AW_SLOTS; table_index = table_index + 1) begin
        fresh_q[table_index] <= alloc_any && slot_hit[table_index];
        if (alloc_any && slot_hit[table_index]) begin
          held_q[table_index] <= 1'b1;
          bulk_q[table_index] <= !ctx_urgent[alloc_ctx];
        end else if (held_q[table_index] && !fresh_q[table_index] && kvbuf_slot_free[table_index]) begin
          held_q[table_index] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (alloc_any) begin
      slot_ctx_q[slot*AW_CTX_W+:AW_CTX_W] <= alloc_ctx;
      slot_idx_q[slot*AW_IDX_W+:AW_IDX_W] <= alloc_token[TK_IDX_LSB+:AW_IDX_W];
    end
  end

  assign slot_ctx       = slot_ctx_q;
  assign slot_idx       = slot_idx_q;
  assign slot_avail_any = |avail;

  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_held
      reg held;
      integer held_index;
      always @* begin
        held = 1'b0;
        for (held_index = 0; held_index < AW_SLOTS; held_index = held_index + 1) begin
          if (held_q[held_index] && (slot_ctx_q[held_index*AW_CTX_W+:AW_CTX_W] == ctx)) begin
            held = 1'b1;
          end
        end
      end
      assign ctx_slot_held[ctx] = held;
    end
  endgenerate

  // ---- KV command ----
  assign sched_alloc      = alloc_any;
  assign sched_alloc_slot = slot;
  assign alloc_last       = alloc_token[TK_LAST_BIT];
  assign sched_kv_valid   = alloc_any;
  assign sched_kv_slot    = slot;
  assign sched_kv_ctx     = alloc_ctx;
  assign sched_kv_addr    = alloc_token[TK_ADDR_LSB+:AW_ADDR_W];
  assign sched_kv_urgent  = ctx_urgent[alloc_ctx];
  assign sched_kv_hold    = alloc_token[TK_TAIL_BIT];

  // ---- Slot queue ----
  wire [SQ_W-1:0] slotq_push;
  wire [SQ_W-1:0] slotq_head;
  wire [SQ_ADDR_W:0] slotq_count;

  assign slotq_push[SQ_SLOT_LSB+:AW_SLOT_W]       = slot;
  assign slotq_push[SQ_CTX_LSB+:AW_CTX_W]         = alloc_ctx;
  assign slotq_push[SQ_FIRST_BIT]                 = first_q[alloc_ctx];
  assign slotq_push[SQ_LAST_BIT]                  = alloc_token[TK_LAST_BIT];
  assign slotq_push[SQ_COUNT_LSB+:AW_COUNT_W]     = alloc_token[TK_COUNT_LSB+:AW_COUNT_W];
  assign slotq_push[SQ_SCALE_LSB+:AW_FP_W]        = ctx_scale[alloc_ctx*AW_FP_W+:AW_FP_W];
  assign slotq_push[SQ_KSCALE_LSB+:AW_FP_W]       = alloc_token[TK_KSCALE_LSB+:AW_FP_W];
  assign slotq_push[SQ_VSCALE_LSB+:AW_FP_W]       = alloc_token[TK_VSCALE_LSB+:AW_FP_W];
  assign slotq_push[SQ_TREE_LSB+:AW_TOKEN_TREE_W] = alloc_token[TK_TREE_LSB+:AW_TOKEN_TREE_W];

  aw_lib_fifo #(
      .WIDTH(SQ_W),
      .DEPTH(SQ_DEPTH)
  ) u_slot_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(alloc_any),
      .push_ready(slotq_push_ready),
      .push_data (slotq_push),
      .pop_valid (sched_slot_valid),
      .pop_ready (qk_slot_ready),
      .pop_data  (slotq_head),
      .count     (slotq_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  wire [SQ_ADDR_W:0] unused_slotq_count = slotq_count;
  // verilator lint_on UNUSEDSIGNAL

  assign sched_slot_id         = slotq_head[SQ_SLOT_LSB+:AW_SLOT_W];
  assign sched_slot_ctx        = slotq_head[SQ_CTX_LSB+:AW_CTX_W];
  assign sched_slot_first      = slotq_head[SQ_FIRST_BIT];
  assign sched_slot_last       = slotq_head[SQ_LAST_BIT];
  assign sched_slot_count      = slotq_head[SQ_COUNT_LSB+:AW_COUNT_W];
  assign sched_slot_scale      = slotq_head[SQ_SCALE_LSB+:AW_FP_W];
  assign sched_slot_kscale     = slotq_head[SQ_KSCALE_LSB+:AW_FP_W];
  assign sched_slot_vscale     = slotq_head[SQ_VSCALE_LSB+:AW_FP_W];
  assign sched_slot_j0         = slotq_head[SQ_TREE_LSB+AW_TOKEN_J0_LSB+:AW_TREE_J0_W];
  assign sched_slot_block_only = slotq_head[SQ_TREE_LSB+AW_TOKEN_BLOCK_ONLY_BIT];

endmodule
