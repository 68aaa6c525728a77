// ============================================================================
// aw_ptw.v : block-table walk and translation
// ============================================================================

module aw_ptw #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_desc,
    csr_kv_base,
    csr_kv_heads,
    ptw_rd_valid,
    fetch_rd_ready,
    ptw_rd_addr,
    ptw_rd_beats,
    ptw_rd_ctx,
    ptw_rd_urgent,
    ptw_rd_user,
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
    ptw_tail_valid,
    ptw_tail_ctx,
    ptw_tail_idx,
    ptw_tail_addr,
    ptw_tail_kscale,
    ptw_tail_vscale,
    sched_abort,
    ptw_ctx_busy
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
  // verilator lint_off UNUSEDSIGNAL
  // The descriptor is broadcast whole, and this unit reads its own fields
  input wire [AW_DATA_W-1:0] csr_start_desc;
  // verilator lint_on UNUSEDSIGNAL
  input wire [AW_ADDR_W-1:0] csr_kv_base;
  input wire [AW_KV_HEADS_W-1:0] csr_kv_heads;
  output wire ptw_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] ptw_rd_addr;
  output wire [AW_BEATS_W-1:0] ptw_rd_beats;
  output wire [AW_CTX_W-1:0] ptw_rd_ctx;
  output wire ptw_rd_urgent;
  output wire [AW_USER_W-1:0] ptw_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  input wire mask_pg_valid;
  output wire ptw_pg_ready;
  input wire [AW_CTX_W-1:0] mask_pg_ctx;
  input wire [AW_PAGE_W-1:0] mask_pg_page;
  input wire [AW_IDX_W-1:0] mask_pg_idx;
  input wire [AW_COUNT_W-1:0] mask_pg_count;
  input wire mask_pg_visit;
  input wire mask_pg_last;
  input wire mask_pg_tail;
  input wire mask_pg_end;
  input wire [AW_TREE_J0_W-1:0] mask_pg_j0;
  input wire mask_pg_block_only;
  input wire [AW_CTX_NUM-1:0] mask_hint_valid;
  input wire [AW_CTX_NUM*AW_PAGE_W-1:0] mask_hint_page;
  output wire ptw_pg_valid;
  input wire sched_pg_ready;
  output wire [AW_CTX_W-1:0] ptw_pg_ctx;
  output wire [AW_PAGE_W-1:0] ptw_pg_page;
  output wire [AW_IDX_W-1:0] ptw_pg_idx;
  output wire [AW_COUNT_W-1:0] ptw_pg_count;
  output wire ptw_pg_visit;
  output wire ptw_pg_last;
  output wire ptw_pg_tail;
  output wire ptw_pg_end;
  output wire [AW_TREE_J0_W-1:0] ptw_pg_j0;
  output wire ptw_pg_block_only;
  output wire [AW_ADDR_W-1:0] ptw_pg_addr;
  output wire [AW_FP_W-1:0] ptw_pg_kscale;
  output wire [AW_FP_W-1:0] ptw_pg_vscale;
  output wire [AW_FAULT_W-1:0] ptw_pg_fault;
  output wire ptw_tail_valid;
  output wire [AW_CTX_W-1:0] ptw_tail_ctx;
  output wire [AW_IDX_W-1:0] ptw_tail_idx;
  output wire [AW_ADDR_W-1:0] ptw_tail_addr;
  output wire [AW_FP_W-1:0] ptw_tail_kscale;
  output wire [AW_FP_W-1:0] ptw_tail_vscale;
  input wire [AW_CTX_NUM-1:0] sched_abort;
  output wire [AW_CTX_NUM-1:0] ptw_ctx_busy;

  localparam CTX = AW_CTX_NUM;
  localparam IS_I8 = (VARIANT != AW_VARIANT_B16);
  localparam LINES = 16;
  localparam LINE_IDX_W = 4;
  localparam LINE_W = AW_ADDR_W - AW_BEAT_SHIFT;
  localparam PIN_W = 5;
  localparam QUEUE_DEPTH = 4;
  localparam QPTR_W = 2;
  localparam SLOT_IDX_W = 23;
  localparam SLICE_W = 3;
  localparam SLICE_PROD_W = AW_PAGE_W + SLICE_W;
  localparam RDQ_W = LINE_IDX_W + LINE_W + AW_CTX_W + 1;
  localparam RDQ_DEPTH = 4;
  localparam RDQ_COUNT_W = 3;

  // ---- Entries in one 64-byte line ----
  localparam BT_SHIFT = $clog2(AW_BEAT_BYTES / AW_BT_ENTRY_BYTES);
  localparam SC_SHIFT = $clog2(AW_BEAT_BYTES / AW_SC_ENTRY_BYTES);

  // ---- Entry states ----
  localparam EN_W = 2;
  localparam [EN_W-1:0] EN_INVALID = 2'd0;
  localparam [EN_W-1:0] EN_PENDING = 2'd1;
  localparam [EN_W-1:0] EN_READY = 2'd2;
  localparam [EN_W-1:0] EN_FAILED = 2'd3;

  integer c;
  integer i;

  // ---- Token queues, one per context ----
  reg [AW_PAGE_W-1:0] q_page[0:CTX*QUEUE_DEPTH-1];
  reg [AW_IDX_W-1:0] q_idx[0:CTX*QUEUE_DEPTH-1];
  reg [AW_COUNT_W-1:0] q_count[0:CTX*QUEUE_DEPTH-1];
  reg [AW_TOKEN_FLAGS_W-1:0] q_flags[0:CTX*QUEUE_DEPTH-1];
  reg [AW_TOKEN_TREE_W-1:0] q_tree[0:CTX*QUEUE_DEPTH-1];
  reg [LINE_IDX_W-1:0] q_bt_idx[0:CTX*QUEUE_DEPTH-1];
  reg [LINE_IDX_W-1:0] q_sc_idx[0:CTX*QUEUE_DEPTH-1];
  reg [SC_SHIFT-1:0] q_sc_slot[0:CTX*QUEUE_DEPTH-1];
  reg [QPTR_W-1:0] q_wr[0:CTX-1];
  reg [QPTR_W-1:0] q_rd[0:CTX-1];
  reg [QPTR_W:0] q_fill[0:CTX-1];

  // ============================================================================
  // ---- Job records ----
  // ============================================================================
  wire [AW_HEAD_W-1:0] start_head = csr_start_desc[AW_DESC_HEAD_LSB+:AW_HEAD_W];
  wire start_pages = |csr_start_desc[AW_DESC_LEN_LSB+:AW_CTX_LEN_W];
  wire [AW_CTX_LEN_W-2:0] start_len_less = csr_start_desc[AW_DESC_LEN_LSB+:AW_CTX_LEN_W-1] - 1'b1;
  wire [AW_PAGE_W-1:0] start_qp = start_len_less[AW_TOKEN_W+:AW_PAGE_W];

  // Tables are 64-byte aligned, so entry lines are found without the
  // address's low six bits.
  wire [LINE_W-1:0] start_bt_line = csr_start_desc[AW_DESC_BTADDR_LSB+AW_BEAT_SHIFT+:LINE_W];
  wire [LINE_W-1:0] start_sc_line = csr_start_desc[AW_DESC_SCADDR_LSB+AW_BEAT_SHIFT+:LINE_W];

  // KV_HEADS changes only while the block is idle. The local copy keeps the
  // register's fan-out out of the products below.
  reg [AW_KV_HEADS_W-1:0] kv_heads_q;

  always @(posedge clk) begin
    kv_heads_q <= csr_kv_heads;
  end

  // ---- Scale entry from three slice products ----
  function [SLOT_IDX_W-1:0] slot_sum;
    input [SLICE_PROD_W-1:0] low;
    input [SLICE_PROD_W-1:0] mid;
    input [SLICE_PROD_W-1:0] high;
    input [AW_HEAD_W-1:0] head_num;
    slot_sum = {{(SLOT_IDX_W - SLICE_PROD_W) {1'b0}}, low} +
        {{(SLOT_IDX_W - SLICE_PROD_W - SLICE_W) {1'b0}}, mid, {SLICE_W{1'b0}}} +
        {high, {(2 * SLICE_W) {1'b0}}} + {{(SLOT_IDX_W - AW_HEAD_W) {1'b0}}, head_num};
  endfunction

  reg [LINE_W-1:0] bt_base[0:CTX-1];
  reg [LINE_W-1:0] sc_base[0:CTX-1];
  reg [AW_HEAD_W-1:0] head[0:CTX-1];
  reg [LINE_W-1:0] qp_line[0:CTX-1];
  reg [CTX-1:0] urgent;
  reg [CTX-1:0] dead;
  wire [CTX-1:0] start_hit;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_start
      assign start_hit[ctx] = csr_start_valid && (csr_start_ctx == ctx);
    end
  endgenerate

  always @(posedge clk) begin
    for (c = 0; c < CTX; c = c + 1) begin
      if (start_hit[c]) begin
        bt_base[c] <= start_bt_line;
        sc_base[c] <= start_sc_line;
        head[c]    <= start_head;
      end
    end
  end

  // ---- Query page and first page hint ----
  // A hint names the first page of a job whose mask setup still waits for
  // leaf lines. It is kept until the early stages are free of a start and
  // its context has no prefetch request standing.
  reg [CTX-1:0] hint_pend;
  reg [AW_PAGE_W-1:0] hint_page[0:CTX-1];
  reg hint_pick;
  reg [AW_CTX_W-1:0] hint_ctx;

  // ---- Early stages ----
  // S1 forms the block-table line of the query page at a start, or of the
  // hinted page. The scale entry takes three partial products in S2 and
  // their sum in S3, where the scale line is formed. No token of the
  // context can reach R that early.
  reg start_s1;
  reg start_s2;
  reg start_s3;
  reg hint_s1;
  reg hint_s2;
  reg hint_s3;
  reg [AW_CTX_W-1:0] early_ctx_s1;
  reg [AW_CTX_W-1:0] early_ctx_s2;
  reg [AW_CTX_W-1:0] early_ctx_s3;
  reg start_pages_s1;
  reg start_pages_s2;
  reg start_pages_s3;
  reg [AW_PAGE_W-1:0] early_page_s1;
  reg [LINE_W-1:0] early_base_s1;
  reg [SLICE_PROD_W-1:0] early_prod_low_s2;
  reg [SLICE_PROD_W-1:0] early_prod_mid_s2;
  reg [SLICE_PROD_W-1:0] early_prod_high_s2;
  reg [AW_HEAD_W-1:0] early_head_s2;
  reg [SLOT_IDX_W-1:0] early_slot_s3;
  reg [LINE_W-1:0] early_sc_base_s3;
  wire [LINE_W-1:0] early_bt_s1 = early_base_s1 +
      {{(LINE_W - AW_PAGE_W + BT_SHIFT) {1'b0}}, early_page_s1[AW_PAGE_W-1:BT_SHIFT]};
  wire [LINE_W-1:0] early_sc_s3 = early_sc_base_s3 +
      {{(LINE_W - SLOT_IDX_W + SC_SHIFT) {1'b0}}, early_slot_s3[SLOT_IDX_W-1:SC_SHIFT]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1 <= 1'b0;
      start_s2 <= 1'b0;
      start_s3 <= 1'b0;
      hint_s1  <= 1'b0;
      hint_s2  <= 1'b0;
      hint_s3  <= 1'b0;
    end else begin
      start_s1 <= csr_start_valid;
      start_s2 <= start_s1;
      start_s3 <= start_s2;
      hint_s1  <= hint_pick;
      hint_s2  <= hint_s1;
      hint_s3  <= hint_s2;
    end
  end

  always @(posedge clk) begin
    early_ctx_s1       <= csr_start_valid ? csr_start_ctx : hint_ctx;
    start_pages_s1     <= start_pages;
    early_page_s1      <= csr_start_valid ? start_qp : hint_page[hint_ctx];
    early_base_s1      <= csr_start_valid ? start_bt_line : bt_base[hint_ctx];
    early_ctx_s2       <= early_ctx_s1;
    start_pages_s2     <= start_pages_s1;
    early_prod_low_s2  <= early_page_s1 * kv_heads_q[0+:SLICE_W];
    early_prod_mid_s2  <= early_page_s1 * kv_heads_q[SLICE_W+:SLICE_W];
    early_prod_high_s2 <= early_page_s1 * kv_heads_q[2*SLICE_W+:SLICE_W];
    early_head_s2      <= head[early_ctx_s1];
    early_ctx_s3       <= early_ctx_s2;
    start_pages_s3     <= start_pages_s2;
    early_slot_s3      <= slot_sum(early_prod_low_s2, early_prod_mid_s2, early_prod_high_s2, early_head_s2);
    early_sc_base_s3   <= sc_base[early_ctx_s2];
    if (start_s1) begin
      qp_line[early_ctx_s1] <= early_bt_s1;
    end
  end

  // ============================================================================
  // ---- Entry cache ----
  // ============================================================================
  reg [EN_W-1:0] entry_state[0:LINES-1];
  reg [AW_CTX_W-1:0] entry_ctx[0:LINES-1];
  reg [LINE_W-1:0] entry_line[0:LINES-1];
  reg [PIN_W-1:0] entry_pins[0:LINES-1];
  reg [AW_DATA_W-1:0] entry_data[0:LINES-1];
  reg [LINE_IDX_W-1:0] victim_ptr;

  // ---- Tag match ----
  // The token in R and the prefetch candidate are matched side by side, each
  // from registers, and the owner of the lookup port picks a result late.
  // This keeps the port arbitration, which waits on sched_abort, out of the
  // 16 tag compares.
  reg [AW_CTX_W-1:0] r_ctx;
  reg [LINE_W-1:0] r_line;
  reg [AW_CTX_W-1:0] pf_ctx;
  reg [LINE_W-1:0] pf_line;
  reg [LINES-1:0] r_hits;
  reg [LINES-1:0] pf_hits;
  reg r_hit;
  reg pf_hit;
  reg [LINE_IDX_W-1:0] r_hit_idx;

  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      r_hits[i] = (entry_state[i] != EN_INVALID) && (entry_ctx[i] == r_ctx) && (entry_line[i] == r_line);
      pf_hits[i] = (entry_state[i] != EN_INVALID) && (entry_ctx[i] == pf_ctx) && (entry_line[i] == pf_line);
    end
    r_hit = |r_hits;
    pf_hit = |pf_hits;
    r_hit_idx = {LINE_IDX_W{1'b0}};
    for (i = LINES - 1; i >= 0; i = i - 1) begin
      if (r_hits[i]) begin
        r_hit_idx = i[LINE_IDX_W-1:0];
      end
    end
  end

  // ---- Victim: next unpinned entry without a read in flight ----
  reg [LINES-1:0] victim_ok;
  reg victim_found;
  reg [LINE_IDX_W-1:0] victim_idx;
  reg [LINE_IDX_W-1:0] victim_try;

  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      victim_ok[i] = (entry_state[i] != EN_PENDING) && (entry_pins[i] == {PIN_W{1'b0}});
    end
    victim_found = |victim_ok;
    victim_idx   = victim_ptr;
    for (i = LINES - 1; i >= 0; i = i - 1) begin
      victim_try = victim_ptr + i[LINE_IDX_W-1:0];
      if (victim_ok[victim_try]) begin
        victim_idx = victim_try;
      end
    end
  end

  // ---- Line read queue ----
  wire rdq_ready;
  wire rdq_valid;
  wire [RDQ_W-1:0] rdq_head;
  wire [RDQ_COUNT_W-1:0] rdq_count;
  wire can_allocate = victim_found && rdq_ready;

  // ============================================================================
  // ---- Input: line addresses ----
  // ============================================================================
  reg i1_valid;
  reg [AW_CTX_W-1:0] i1_ctx;
  reg [AW_PAGE_W-1:0] i1_page;
  reg [AW_IDX_W-1:0] i1_idx;
  reg [AW_COUNT_W-1:0] i1_count;
  reg i1_visit;
  reg i1_last;
  reg i1_tail;
  reg i1_end;
  reg [AW_TOKEN_TREE_W-1:0] i1_tree;
  reg [LINE_W-1:0] i1_bt_base;
  reg [AW_HEAD_W-1:0] i1_head;

  reg i2_valid;
  reg [AW_CTX_W-1:0] i2_ctx;
  reg [AW_PAGE_W-1:0] i2_page;
  reg [AW_IDX_W-1:0] i2_idx;
  reg [AW_COUNT_W-1:0] i2_count;
  reg i2_visit;
  reg i2_last;
  reg i2_tail;
  reg i2_end;
  reg [AW_TOKEN_TREE_W-1:0] i2_tree;
  reg [LINE_W-1:0] i2_bt_line;
  reg [SLICE_PROD_W-1:0] i2_prod_low;
  reg [SLICE_PROD_W-1:0] i2_prod_mid;
  reg [SLICE_PROD_W-1:0] i2_prod_high;
  reg [AW_HEAD_W-1:0] i2_head;

  reg r_valid;
  wire r_done;
  wire i2_move = i2_valid && (!r_valid || r_done);
  wire i1_move = i1_valid && (!i2_valid || i2_move);
  // Ready leaves out the lookup in R, to keep the tag compares off this
  // port. A full front end takes its next token one cycle later.
  assign ptw_pg_ready = !(i1_valid && i2_valid && r_valid);
  wire accept = mask_pg_valid && ptw_pg_ready;

  // I1 holds the token as it came. I2 takes the block-table line and three
  // partial products of the scale entry, which is summed on the way into R.
  // The scale line is formed in R, in the cycle of the block-table lookup.
  wire [LINE_W-1:0] i1_bt_addr = i1_bt_base +
      {{(LINE_W - AW_PAGE_W + BT_SHIFT) {1'b0}}, i1_page[AW_PAGE_W-1:BT_SHIFT]};
  wire [SLOT_IDX_W-1:0] i2_slot = slot_sum(i2_prod_low, i2_prod_mid, i2_prod_high, i2_head);

  // tree fields by position
  wire [AW_TOKEN_TREE_W-1:0] token_tree;
  assign token_tree[AW_TOKEN_J0_LSB+:AW_TREE_J0_W] = mask_pg_j0;
  assign token_tree[AW_TOKEN_BLOCK_ONLY_BIT]       = mask_pg_block_only;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      i1_valid <= 1'b0;
      i2_valid <= 1'b0;
    end else begin
      if (accept) begin
        i1_valid <= 1'b1;
      end else if (i1_move) begin
        i1_valid <= 1'b0;
      end
      if (i1_move) begin
        i2_valid <= 1'b1;
      end else if (i2_move) begin
        i2_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      i1_ctx <= mask_pg_ctx;
      i1_page <= mask_pg_page;
      i1_idx <= mask_pg_idx;
      i1_count <= mask_pg_count;
      i1_visit <= mask_pg_visit;
      i1_last <= mask_pg_last;
      i1_tail <= mask_pg_tail;
      i1_end <= mask_pg_end;
      i1_tree <= token_tree;
      i1_bt_base <= bt_base[mask_pg_ctx];
      i1_head <= head[mask_pg_ctx];
    end
    if (i1_move) begin
      i2_ctx     <= i1_ctx;
      i2_page    <= i1_page;
      i2_idx     <= i1_idx;
      i2_count   <= i1_count;
      i2_visit   <= i1_visit;
      i2_last    <= i1_last;
      i2_tail    <= i1_tail;
      i2_end     <= i1_end;
      i2_tree    <= i1_tree;
      i2_bt_line <= i1_bt_addr;
      i2_prod_low  <= i1_page * kv_heads_q[0+:SLICE_W];
      i2_prod_mid  <= i1_page * kv_heads_q[SLICE_W+:SLICE_W];
      i2_prod_high <= i1_page * kv_heads_q[2*SLICE_W+:SLICE_W];
      i2_head      <= i1_head;
    end
  end

  // ============================================================================
  // ---- Resolve: find or allocate the token's lines ----
  // ============================================================================
  reg [AW_PAGE_W-1:0] r_page;
  reg [AW_IDX_W-1:0] r_idx;
  reg [AW_COUNT_W-1:0] r_count;
  reg r_visit;
  reg r_last;
  reg r_tail;
  reg r_end;
  reg [AW_TOKEN_TREE_W-1:0] r_tree;
  reg [LINE_W-1:0] r_bt_line;
  reg [LINE_W-1:0] r_sc_base;
  reg [SLOT_IDX_W-1:0] r_slot;
  wire [LINE_W-1:0] r_sc_line = r_sc_base +
      {{(LINE_W - SLOT_IDX_W + SC_SHIFT) {1'b0}}, r_slot[SLOT_IDX_W-1:SC_SHIFT]};
  wire [SC_SHIFT-1:0] r_sc_slot = r_slot[SC_SHIFT-1:0];
  reg r_second;
  reg [LINE_IDX_W-1:0] r_bt_idx;

  // Credits keep at most AW_PGQ_DEPTH tokens of a context between the
  // generator and the scheduler, so the queue is never full here. The check
  // only holds the stage if that rule is ever broken.
  wire r_space = q_fill[r_ctx] != QUEUE_DEPTH[QPTR_W:0];
  wire r_need = r_visit || r_tail;
  wire r_drop = dead[r_ctx] || sched_abort[r_ctx];
  wire r_found = r_hit || can_allocate;
  wire [LINE_IDX_W-1:0] r_entry = r_hit ? r_hit_idx : victim_idx;
  wire r_lookup = r_valid && !r_drop && r_need && (r_space || (IS_I8 && !r_second));
  wire r_last_line = !IS_I8 || r_second;
  assign r_done = r_valid && (r_drop || (r_space && (!r_need || (r_found && r_last_line))));
  wire r_push = r_valid && !r_drop && r_space && (!r_need || (r_found && r_last_line));
  wire r_first_done = r_lookup && r_found && !r_second;

  // ---- Prefetch requests ----
  reg [CTX-1:0] pf_bt_valid;
  reg [CTX-1:0] pf_sc_valid;
  reg [LINE_W-1:0] pf_bt_line[0:CTX-1];
  reg [LINE_W-1:0] pf_sc_line[0:CTX-1];
  reg pf_next;
  reg pf_next_sc;
  reg [AW_CTX_W-1:0] pf_next_ctx;
  reg pf_chosen;
  reg pf_pick_sc;
  wire pf_pick;

  // The prefetch to try is chosen a cycle ahead, block-table lines first,
  // to keep the choice off the tag compares. It is tried only while its
  // request still stands, and always with the line now registered.
  always @(*) begin
    pf_next = 1'b0;
    pf_next_sc = 1'b0;
    pf_next_ctx = {AW_CTX_W{1'b0}};
    for (c = CTX - 1; c >= 0; c = c - 1) begin
      if (pf_sc_valid[c]) begin
        pf_next = 1'b1;
        pf_next_sc = 1'b1;
        pf_next_ctx = c[AW_CTX_W-1:0];
      end
    end
    for (c = CTX - 1; c >= 0; c = c - 1) begin
      if (pf_bt_valid[c]) begin
        pf_next = 1'b1;
        pf_next_sc = 1'b0;
        pf_next_ctx = c[AW_CTX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_chosen <= 1'b0;
    end else begin
      pf_chosen <= pf_next;
    end
  end

  always @(posedge clk) begin
    pf_pick_sc <= pf_next_sc;
    pf_ctx     <= pf_next_ctx;
  end

  assign pf_pick = pf_chosen && (pf_pick_sc ? pf_sc_valid[pf_ctx] : pf_bt_valid[pf_ctx]);

  always @(*) begin
    pf_line = pf_pick_sc ? pf_sc_line[pf_ctx] : pf_bt_line[pf_ctx];
  end

  // The lookup port belongs to the resolve stage. A prefetch uses it only
  // when no token waits there.
  wire pf_lookup = !r_lookup && pf_pick;
  wire pf_allocate = pf_lookup && !pf_hit && can_allocate;
  wire [AW_CTX_W-1:0] lookup_ctx = r_lookup ? r_ctx : pf_ctx;
  wire [LINE_W-1:0] lookup_line = r_lookup ? r_line : pf_line;
  wire allocate = (r_lookup && !r_hit && can_allocate) || pf_allocate;
  wire next_line_ok = (r_bt_line < qp_line[r_ctx]);

  // ---- Next-line prefetch, staged ----
  // The request is registered before it reaches the context's prefetch
  // register, to keep the lookup result off the 42-bit line enables. An
  // end token asks for none, because its own clear would win.
  reg next_valid;
  reg [AW_CTX_W-1:0] next_ctx;
  reg [LINE_W-1:0] next_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid <= 1'b0;
    end else begin
      next_valid <= r_first_done && next_line_ok && !r_end;
    end
  end

  always @(posedge clk) begin
    next_ctx  <= r_ctx;
    next_line <= r_bt_line + 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
    end else begin
      if (i2_move) begin
        r_valid <= 1'b1;
      end else if (r_done) begin
        r_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (i2_move) begin
      r_ctx     <= i2_ctx;
      r_page    <= i2_page;
      r_idx     <= i2_idx;
      r_count   <= i2_count;
      r_visit   <= i2_visit;
      r_last    <= i2_last;
      r_tail    <= i2_tail;
      r_end     <= i2_end;
      r_tree    <= i2_tree;
      r_bt_line <= i2_bt_line;
      r_sc_base <= sc_base[i2_ctx];
      r_slot    <= i2_slot;
      r_line    <= i2_bt_line;
      r_second  <= 1'b0;
    end else if (r_first_done) begin
      r_second <= IS_I8;
      r_bt_idx <= r_entry;
      if (IS_I8) begin
        r_line <= r_sc_line;
      end
    end
  end

  // ---- Prefetch registers ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_bt_valid <= {CTX{1'b0}};
      pf_sc_valid <= {CTX{1'b0}};
    end else begin
      for (c = 0; c < CTX; c = c + 1) begin
        // The query page's lines are read at start, ahead of the mask, so
        // the first translation rarely waits on memory. Every append job
        // needs them, and for other jobs an error on them counts only when a
        // visited page uses the line.
        if (start_hit[c]) begin
          pf_bt_valid[c] <= 1'b0;
          pf_sc_valid[c] <= 1'b0;
        end else if (dead[c] || sched_abort[c] || (r_valid && r_end && (r_ctx == c[AW_CTX_W-1:0]))) begin
          pf_bt_valid[c] <= 1'b0;
          pf_sc_valid[c] <= 1'b0;
        end else begin
          if (start_s1 && (early_ctx_s1 == c[AW_CTX_W-1:0])) begin
            pf_bt_valid[c] <= start_pages_s1;
          end else if (next_valid && (next_ctx == c[AW_CTX_W-1:0])) begin
            pf_bt_valid[c] <= 1'b1;
          end else if (hint_s1 && (early_ctx_s1 == c[AW_CTX_W-1:0]) && !pf_bt_valid[c]) begin
            pf_bt_valid[c] <= 1'b1;
          end else if (pf_lookup && !pf_pick_sc && (pf_ctx == c[AW_CTX_W-1:0]) &&
                       (pf_hit || can_allocate)) begin
            pf_bt_valid[c] <= 1'b0;
          end
          if (start_s3 && (early_ctx_s3 == c[AW_CTX_W-1:0])) begin
            pf_sc_valid[c] <= start_pages_s3 && IS_I8;
          end else if (hint_s3 && (early_ctx_s3 == c[AW_CTX_W-1:0]) && !pf_sc_valid[c]) begin
            pf_sc_valid[c] <= IS_I8;
          end else if (pf_lookup && pf_pick_sc && (pf_ctx == c[AW_CTX_W-1:0]) &&
                       (pf_hit || can_allocate)) begin
            pf_sc_valid[c] <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CTX; c = c + 1) begin
      if (start_s1 && (early_ctx_s1 == c[AW_CTX_W-1:0])) begin
        pf_bt_line[c] <= early_bt_s1;
      end else if (next_valid && (next_ctx == c[AW_CTX_W-1:0])) begin
        pf_bt_line[c] <= next_line;
      end else if (hint_s1 && (early_ctx_s1 == c[AW_CTX_W-1:0]) && !pf_bt_valid[c]) begin
        pf_bt_line[c] <= early_bt_s1;
      end
      if ((start_s3 || (hint_s3 && !pf_sc_valid[c])) && (early_ctx_s3 == c[AW_CTX_W-1:0])) begin
        pf_sc_line[c] <= early_sc_s3;
      end
    end
  end

  // ---- Hints ----
  // A new hint, and a waiting one, is dropped where the context's prefetch
  // requests are, because its job has ended or failed.
  always @(*) begin
    hint_pick = 1'b0;
    hint_ctx  = {AW_CTX_W{1'b0}};
    for (c = CTX - 1; c >= 0; c = c - 1) begin
      if (hint_pend[c] && !pf_bt_valid[c] && !pf_sc_valid[c]) begin
        hint_pick = !csr_start_valid;
        hint_ctx  = c[AW_CTX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_pend <= {CTX{1'b0}};
    end else begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (start_hit[c] || dead[c] || sched_abort[c] ||
            (r_valid && r_end && (r_ctx == c[AW_CTX_W-1:0]))) begin
          hint_pend[c] <= 1'b0;
        end else if (mask_hint_valid[c]) begin
          hint_pend[c] <= 1'b1;
        end else if (hint_pick && (hint_ctx == c[AW_CTX_W-1:0])) begin
          hint_pend[c] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (c = 0; c < CTX; c = c + 1) begin
      if (mask_hint_valid[c]) begin
        hint_page[c] <= mask_hint_page[c*AW_PAGE_W+:AW_PAGE_W];
      end
    end
  end

  // ============================================================================
  // ---- Token queues ----
  // ============================================================================

  wire [LINE_IDX_W-1:0] push_bt_idx = IS_I8 ? r_bt_idx : r_entry;
  wire [LINE_IDX_W-1:0] push_sc_idx = r_entry;

  // ---- Heads ready to leave ----
  reg [CTX-1:0] head_ready;
  reg [AW_CTX_W+QPTR_W-1:0] head_slot[0:CTX-1];
  reg head_need;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      head_slot[c] = {c[AW_CTX_W-1:0], q_rd[c]};
      head_need = q_flags[head_slot[c]][AW_FLAG_VISIT] || q_flags[head_slot[c]][AW_FLAG_TAIL];
      head_ready[c] = (q_fill[c] != {(QPTR_W + 1) {1'b0}}) &&
          (dead[c] || sched_abort[c] || !head_need ||
           ((entry_state[q_bt_idx[head_slot[c]]] != EN_PENDING) &&
            (!IS_I8 || (entry_state[q_sc_idx[head_slot[c]]] != EN_PENDING))));
    end
  end

  // ---- T0: pick a context, urgent first ----
  wire advance;
  reg [AW_CTX_W-1:0] rr_next;
  reg [AW_CTX_W-1:0] rr_ctx;
  reg pick;
  reg pick_urgent;
  reg [AW_CTX_W-1:0] pick_ctx;
  integer offset;

  always @(*) begin
    pick = 1'b0;
    pick_urgent = 1'b0;
    pick_ctx = rr_next;
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (head_ready[rr_ctx]) begin
        pick = advance;
        pick_ctx = rr_ctx;
      end
    end
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (head_ready[rr_ctx] && urgent[rr_ctx]) begin
        pick_urgent = 1'b1;
        pick_ctx = rr_ctx;
      end
    end
  end

  wire [AW_CTX_W+QPTR_W-1:0] pick_slot = head_slot[pick_ctx];
  wire pick_need = q_flags[pick_slot][AW_FLAG_VISIT] || q_flags[pick_slot][AW_FLAG_TAIL];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_next <= {AW_CTX_W{1'b0}};
      for (c = 0; c < CTX; c = c + 1) begin
        q_wr[c]   <= {QPTR_W{1'b0}};
        q_rd[c]   <= {QPTR_W{1'b0}};
        q_fill[c] <= {(QPTR_W + 1) {1'b0}};
      end
    end else begin
      if (pick && !pick_urgent) begin
        rr_next <= pick_ctx + 1'b1;
      end
      for (c = 0; c < CTX; c = c + 1) begin
        if (r_push && (r_ctx == c[AW_CTX_W-1:0])) begin
          q_wr[c] <= q_wr[c] + 1'b1;
        end
        if (pick && (pick_ctx == c[AW_CTX_W-1:0])) begin
          q_rd[c] <= q_rd[c] + 1'b1;
        end
        q_fill[c] <= q_fill[c] + {{QPTR_W{1'b0}}, r_push && (r_ctx == c[AW_CTX_W-1:0])} -
            {{QPTR_W{1'b0}}, pick && (pick_ctx == c[AW_CTX_W-1:0])};
      end
    end
  end

  wire [AW_CTX_W+QPTR_W-1:0] push_slot = {r_ctx, q_wr[r_ctx]};

  always @(posedge clk) begin
    if (r_push) begin
      q_page[push_slot]    <= r_page;
      q_idx[push_slot]     <= r_idx;
      q_count[push_slot]   <= r_count;
      q_flags[push_slot]   <= {r_visit, r_last, r_tail, r_end};
      q_tree[push_slot]    <= r_tree;
      q_bt_idx[push_slot]  <= push_bt_idx;
      q_sc_idx[push_slot]  <= push_sc_idx;
      q_sc_slot[push_slot] <= r_sc_slot;
    end
  end

  // ============================================================================
  // ---- T1 register ----
  // ============================================================================
  reg t1_valid;
  reg [AW_CTX_W-1:0] t1_ctx;
  reg [AW_PAGE_W-1:0] t1_page;
  reg [AW_IDX_W-1:0] t1_idx;
  reg [AW_COUNT_W-1:0] t1_count;
  reg [AW_TOKEN_FLAGS_W-1:0] t1_flags;
  reg [AW_TOKEN_TREE_W-1:0] t1_tree;
  reg [LINE_IDX_W-1:0] t1_bt_idx;
  reg [LINE_IDX_W-1:0] t1_sc_idx;
  reg [SC_SHIFT-1:0] t1_sc_slot;
  reg t1_pinned;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else if (advance) begin
      t1_valid <= pick;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      t1_ctx       <= pick_ctx;
      t1_page      <= q_page[pick_slot];
      t1_idx       <= q_idx[pick_slot];
      t1_count     <= q_count[pick_slot];
      t1_flags     <= q_flags[pick_slot];
      t1_tree      <= q_tree[pick_slot];
      t1_bt_idx    <= q_bt_idx[pick_slot];
      t1_sc_idx    <= q_sc_idx[pick_slot];
      t1_sc_slot   <= q_sc_slot[pick_slot];
      t1_pinned    <= pick_need;
    end
  end

  // The lines stay pinned through T1, so their states hold there.
  wire t1_bt_failed = entry_state[t1_bt_idx] == EN_FAILED;
  wire t1_sc_failed = IS_I8 && (entry_state[t1_sc_idx] == EN_FAILED);

  // ============================================================================
  // ---- Entry bookkeeping ----
  // ============================================================================
  wire [LINE_IDX_W-1:0] return_idx = fetch_rd_user[LINE_IDX_W-1:0];
  // The block-table line is pinned as soon as it is found, so the scale
  // line's allocation in -I8 cannot take it. A token dropped between the
  // two lookups gives its pin back.
  wire pin_first = IS_I8 ? r_first_done : (r_push && r_need);
  wire unpin_first = IS_I8 && r_valid && r_drop && r_second;
  reg [PIN_W-1:0] pin_add[0:LINES-1];
  reg [PIN_W-1:0] pin_sub[0:LINES-1];
  // A token gives its pins back as it leaves T1, which reads its lines.
  // This also keeps the T0 pick out of the pin counters.
  wire release_pins = advance && t1_valid && t1_pinned;
  reg [AW_RD_TAG_W:0] reads[0:CTX-1];

  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      pin_add[i] = {{(PIN_W - 1) {1'b0}}, pin_first && (r_entry == i[LINE_IDX_W-1:0])} +
          {{(PIN_W - 1) {1'b0}}, r_push && r_need && IS_I8 && (push_sc_idx == i[LINE_IDX_W-1:0])};
      pin_sub[i] = {{(PIN_W - 1) {1'b0}}, release_pins && (t1_bt_idx == i[LINE_IDX_W-1:0])} +
          {{(PIN_W - 1) {1'b0}}, release_pins && IS_I8 && (t1_sc_idx == i[LINE_IDX_W-1:0])} +
          {{(PIN_W - 1) {1'b0}}, unpin_first && (r_bt_idx == i[LINE_IDX_W-1:0])};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      victim_ptr <= {LINE_IDX_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        entry_state[i] <= EN_INVALID;
        entry_pins[i]  <= {PIN_W{1'b0}};
      end
      for (c = 0; c < CTX; c = c + 1) begin
        reads[c] <= {(AW_RD_TAG_W + 1) {1'b0}};
      end
    end else begin
      if (allocate) begin
        victim_ptr <= victim_idx + 1'b1;
      end
      for (i = 0; i < LINES; i = i + 1) begin
        entry_pins[i] <= entry_pins[i] + pin_add[i] - pin_sub[i];

        // A new job's start drops its context's lines; none has a read in
        // flight, because the context was idle.
        if (allocate && (victim_idx == i[LINE_IDX_W-1:0])) begin
          entry_state[i] <= EN_PENDING;
        end else if (fetch_rd_valid && (return_idx == i[LINE_IDX_W-1:0])) begin
          entry_state[i] <= fetch_rd_err ? EN_FAILED : EN_READY;
        end else if (csr_start_valid && (entry_ctx[i] == csr_start_ctx) && (entry_state[i] != EN_PENDING)) begin
          entry_state[i] <= EN_INVALID;
        end
      end
      for (c = 0; c < CTX; c = c + 1) begin
        reads[c] <= reads[c] + {{AW_RD_TAG_W{1'b0}}, allocate && (lookup_ctx == c[AW_CTX_W-1:0])} -
            {{AW_RD_TAG_W{1'b0}}, fetch_rd_valid && (fetch_rd_ctx == c[AW_CTX_W-1:0])};
      end
    end
  end

  always @(posedge clk) begin
    if (allocate) begin
      entry_ctx[victim_idx]  <= lookup_ctx;
      entry_line[victim_idx] <= lookup_line;
    end
    // Each line has its own write decode, so synthesis builds the 8 Kbit
    // array as flops instead of taking it for a memory over its size limit.
    for (i = 0; i < LINES; i = i + 1) begin
      if (fetch_rd_valid && (return_idx == i[LINE_IDX_W-1:0])) begin
        entry_data[i] <= fetch_rd_data;
      end
    end
  end

  // ---- Line reads ----
  aw_lib_fifo #(
      .WIDTH(RDQ_W),
      .DEPTH(RDQ_DEPTH)
  ) u_rdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(allocate),
      .push_ready(rdq_ready),
      .push_data ({victim_idx, lookup_line, lookup_ctx, urgent[lookup_ctx]}),
      .pop_valid (rdq_valid),
      .pop_ready (fetch_rd_ready),
      .pop_data  (rdq_head),
      .count     (rdq_count)
  );

  assign ptw_rd_valid  = rdq_valid;
  assign ptw_rd_addr   = {rdq_head[AW_CTX_W+1+:LINE_W], {(AW_BEAT_SHIFT) {1'b0}}};
  assign ptw_rd_beats  = {{(AW_BEATS_W - 1) {1'b0}}, 1'b1};
  assign ptw_rd_ctx    = rdq_head[1+:AW_CTX_W];
  assign ptw_rd_urgent = rdq_head[0];
  assign ptw_rd_user   = {{(AW_USER_W - LINE_IDX_W) {1'b0}}, rdq_head[RDQ_W-1-:LINE_IDX_W]};

  // ============================================================================
  // ---- T1: entry words ----
  // ============================================================================
  wire [AW_DATA_W-1:0] t1_bt_line = entry_data[t1_bt_idx];
  wire [AW_DATA_W-1:0] t1_sc_line = entry_data[t1_sc_idx];
  wire [AW_BT_ENTRY_W-1:0] t1_bt_entry = t1_bt_line[t1_page[BT_SHIFT-1:0]*AW_BT_ENTRY_W+:AW_BT_ENTRY_W];
  wire [AW_SC_ENTRY_W-1:0] t1_scales = t1_sc_line[t1_sc_slot*AW_SC_ENTRY_W+:AW_SC_ENTRY_W];

  // ---- Back end ----
  wire fault_valid;
  wire [AW_CTX_W-1:0] fault_ctx;
  wire [CTX-1:0] xlate_busy;

  aw_ptw_xlate #(
      .VARIANT(VARIANT)
  ) u_xlate (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_kv_base    (csr_kv_base),
      .csr_kv_heads   (csr_kv_heads),
      .advance        (advance),
      .in_valid       (t1_valid),
      .in_ctx         (t1_ctx),
      .in_page        (t1_page),
      .in_idx         (t1_idx),
      .in_count       (t1_count),
      .in_visit       (t1_flags[AW_FLAG_VISIT]),
      .in_last        (t1_flags[AW_FLAG_LAST]),
      .in_tail        (t1_flags[AW_FLAG_TAIL]),
      .in_end         (t1_flags[AW_FLAG_END]),
      .in_tree        (t1_tree),
      .in_need        (t1_flags[AW_FLAG_VISIT] || t1_flags[AW_FLAG_TAIL]),
      .in_head        (head[t1_ctx]),
      .in_bt_entry    (t1_bt_entry),
      .in_bt_failed   (t1_bt_failed),
      .in_scales      (t1_scales),
      .in_sc_failed   (t1_sc_failed),
      .fault_valid    (fault_valid),
      .fault_ctx      (fault_ctx),
      .dead           (dead),
      .kill           (sched_abort),
      .ptw_pg_valid   (ptw_pg_valid),
      .sched_pg_ready (sched_pg_ready),
      .ptw_pg_ctx     (ptw_pg_ctx),
      .ptw_pg_page    (ptw_pg_page),
      .ptw_pg_idx     (ptw_pg_idx),
      .ptw_pg_count   (ptw_pg_count),
      .ptw_pg_visit   (ptw_pg_visit),
      .ptw_pg_last    (ptw_pg_last),
      .ptw_pg_tail    (ptw_pg_tail),
      .ptw_pg_end     (ptw_pg_end),
      .ptw_pg_j0      (ptw_pg_j0),
      .ptw_pg_block_only(ptw_pg_block_only),
      .ptw_pg_addr    (ptw_pg_addr),
      .ptw_pg_kscale  (ptw_pg_kscale),
      .ptw_pg_vscale  (ptw_pg_vscale),
      .ptw_pg_fault   (ptw_pg_fault),
      .ptw_tail_valid (ptw_tail_valid),
      .ptw_tail_ctx   (ptw_tail_ctx),
      .ptw_tail_idx   (ptw_tail_idx),
      .ptw_tail_addr  (ptw_tail_addr),
      .ptw_tail_kscale(ptw_tail_kscale),
      .ptw_tail_vscale(ptw_tail_vscale),
      .stage_ctx_busy (xlate_busy)
  );

  // ---- Faulted contexts ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead   <= {CTX{1'b0}};
      urgent <= {CTX{1'b0}};
    end else begin
      for (c = 0; c < CTX; c = c + 1) begin
        if (start_hit[c]) begin
          dead[c]   <= 1'b0;
          urgent[c] <= csr_start_urgent;
        end else if (fault_valid && (fault_ctx == c[AW_CTX_W-1:0])) begin
          dead[c] <= 1'b1;
        end
      end
    end
  end

  // ---- Busy ----
  reg [CTX-1:0] busy;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      busy[c] = (reads[c] != {(AW_RD_TAG_W + 1) {1'b0}}) || pf_bt_valid[c] || pf_sc_valid[c] ||
          (i1_valid && (i1_ctx == c[AW_CTX_W-1:0])) || (i2_valid && (i2_ctx == c[AW_CTX_W-1:0])) ||
          (r_valid && (r_ctx == c[AW_CTX_W-1:0])) || (q_fill[c] != {(QPTR_W + 1) {1'b0}}) ||
          ((start_s1 || hint_s1) && (early_ctx_s1 == c[AW_CTX_W-1:0])) ||
          ((start_s2 || hint_s2) && (early_ctx_s2 == c[AW_CTX_W-1:0])) ||
          ((start_s3 || hint_s3) && (early_ctx_s3 == c[AW_CTX_W-1:0])) ||
          (next_valid && (next_ctx == c[AW_CTX_W-1:0])) || hint_pend[c] ||
          (t1_valid && (t1_ctx == c[AW_CTX_W-1:0])) || xlate_busy[c];
    end
  end

  assign ptw_ctx_busy = busy;

  // Every line read is one beat, so the beat number and last flag carry
  // nothing here. The read queue depth is checked by the bound checker.
  wire ignored_unused = &{1'b0, fetch_rd_last, fetch_rd_beat, fetch_rd_user[AW_USER_W-1:LINE_IDX_W],
      rdq_count, start_len_less[AW_TOKEN_W-1:0], early_slot_s3[SC_SHIFT-1:0]};

endmodule
