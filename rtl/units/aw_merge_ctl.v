// ============================================================================
// aw_merge_ctl.v : merge job queue, partial reads and buffers
// ============================================================================

module aw_merge_ctl (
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
    ctl_cmd_valid,
    acc_cmd_ready,
    ctl_cmd_end,
    ctl_cmd_ok,
    ctl_cmd_ctx,
    ctl_cmd_buf,
    ctl_cmd_lse,
    acc_buf_rd_en,
    acc_buf_rd_buf,
    acc_buf_rd_addr,
    ctl_buf_rd_data,
    ctl_buf_computing,
    acc_buf_release,
    acc_buf_release_buf,
    acc_done,
    acc_done_ctx
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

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
  output wire ctl_cmd_valid;
  input wire acc_cmd_ready;
  output wire ctl_cmd_end;
  output wire ctl_cmd_ok;
  output wire [AW_CTX_W-1:0] ctl_cmd_ctx;
  output wire [AW_MERGE_BUF_W-1:0] ctl_cmd_buf;
  output wire [AW_ROW_FP_W-1:0] ctl_cmd_lse;
  input wire acc_buf_rd_en;
  input wire [AW_MERGE_BUF_W-1:0] acc_buf_rd_buf;
  input wire [AW_MERGE_BUF_ADDR_W-1:0] acc_buf_rd_addr;
  output wire [AW_DATA_W-1:0] ctl_buf_rd_data;
  output wire [AW_MERGE_BUFS-1:0] ctl_buf_computing;
  input wire acc_buf_release;
  input wire [AW_MERGE_BUF_W-1:0] acc_buf_release_buf;
  input wire acc_done;
  input wire [AW_CTX_W-1:0] acc_done_ctx;

  // ---- Shapes ----
  localparam BUFS = AW_MERGE_BUFS;
  localparam BUF_W = AW_MERGE_BUF_W;
  localparam WORD_W = AW_MERGE_BUF_ADDR_W;
  localparam COUNT_W = WORD_W + 1;
  localparam INDEX_W = AW_MERGE_INDEX_W;
  localparam K_W = AW_MERGE_K_W;
  localparam LINE_ADDR_W = AW_ADDR_W - AW_BEAT_SHIFT;
  localparam PAGE_LINE_W = AW_BOUNDARY_SHIFT - AW_BEAT_SHIFT;
  localparam PAGE_NUM_W = AW_ADDR_W - AW_BOUNDARY_SHIFT;
  localparam LIST_LINE_W = AW_MERGE_LIST_LINE_W;
  localparam LIST_COUNT_W = LIST_LINE_W + 1;
  localparam ENTRIES = AW_MERGE_K_MAX;
  localparam LINE_ENTRIES = AW_MERGE_LINE_ENTRIES;
  localparam ENTRY_W = AW_LIST_ENTRY_W;
  localparam ENTRY_SEL_W = INDEX_W - LIST_LINE_W;
  localparam LSE_BIT = AW_MERGE_USER_LSE_BIT;

  localparam [COUNT_W-1:0] WORDS = AW_PART_RESULT_BEATS;
  localparam [COUNT_W-1:0] PAGE_LINES = 1 << PAGE_LINE_W;
  localparam [AW_BEATS_W-1:0] BURST_BEATS = AW_BURST_BEATS;
  localparam [AW_BEATS_W-1:0] ONE_BEAT = 1;
  localparam [AW_BEAT_SHIFT-1:0] LINE_ZERO = {AW_BEAT_SHIFT{1'b0}};
  localparam [PAGE_LINE_W-1:0] PAGE_ZERO = {PAGE_LINE_W{1'b0}};

  // ---- Job states ----
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_LIST = 3'd1;
  localparam [ST_W-1:0] ST_PARTS = 3'd2;
  localparam [ST_W-1:0] ST_DRAIN = 3'd3;
  localparam [ST_W-1:0] ST_END = 3'd4;

  // ---- List request steps ----
  localparam STEP_W = 2;
  localparam [STEP_W-1:0] STEP_FIRST = 2'd0;
  localparam [STEP_W-1:0] STEP_SECOND = 2'd1;
  localparam [STEP_W-1:0] STEP_WAIT = 2'd2;

  // ---- Buffer owner states, coded as the page quarters ----
  localparam OWN_W = AW_QTR_ST_W;
  localparam [OWN_W-1:0] BUF_FREE = AW_QTR_FREE;
  localparam [OWN_W-1:0] BUF_FILLING = AW_QTR_FILLING;
  localparam [OWN_W-1:0] BUF_COMPUTING = AW_QTR_COMPUTING;

  // ---- Error ranks ----
  localparam [AW_RANK_W-1:0] RANK_LIST_READ = {AW_PH_LIST, {AW_IDX_W{1'b0}}, AW_STEP_LIST_READ};
  localparam [AW_RANK_W-1:0] RANK_LIST_CHECK = {AW_PH_LIST, {AW_IDX_W{1'b0}}, AW_STEP_LIST_CHECK};

  integer i;
  integer j;

  // ==========================================================================
  // ---- Job queue ----
  // ==========================================================================
  // One entry per context. Bit j of an entry's age row is set when entry j
  // arrived before it.
  reg [AW_CTX_NUM-1:0] queue_valid_q;
  reg [AW_CTX_NUM-1:0] queue_urgent_q;
  reg [AW_CTX_NUM-1:0] queue_older_q[0:AW_CTX_NUM-1];
  reg [K_W-1:0] queue_count_q[0:AW_CTX_NUM-1];
  reg [LINE_ADDR_W-1:0] queue_list_q[0:AW_CTX_NUM-1];

  reg [ST_W-1:0] state_q;

  // ---- Oldest urgent entry, else oldest bulk entry ----
  wire [AW_CTX_NUM-1:0] queue_urgent = queue_valid_q & queue_urgent_q;
  wire [AW_CTX_NUM-1:0] queue_want = (|queue_urgent) ? queue_urgent : queue_valid_q;

  reg [AW_CTX_W-1:0] pick_ctx;

  always @(*) begin
    pick_ctx = {AW_CTX_W{1'b0}};
    for (i = AW_CTX_NUM - 1; i >= 0; i = i - 1) begin
      if (queue_want[i] && !(|(queue_want & queue_older_q[i]))) begin
        pick_ctx = i[AW_CTX_W-1:0];
      end
    end
  end

  wire take = (state_q == ST_IDLE) && (|queue_want);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid_q  <= {AW_CTX_NUM{1'b0}};
      queue_urgent_q <= {AW_CTX_NUM{1'b0}};
      for (i = 0; i < AW_CTX_NUM; i = i + 1) begin
        queue_older_q[i] <= {AW_CTX_NUM{1'b0}};
      end
    end else begin
      if (take) begin
        queue_valid_q[pick_ctx] <= 1'b0;
      end
      if (sched_merge_valid) begin
        queue_valid_q[sched_merge_ctx]  <= 1'b1;
        queue_urgent_q[sched_merge_ctx] <= sched_merge_urgent;
        for (i = 0; i < AW_CTX_NUM; i = i + 1) begin
          queue_older_q[i][sched_merge_ctx] <= 1'b0;
        end
        for (i = 0; i < AW_CTX_NUM; i = i + 1) begin
          queue_older_q[sched_merge_ctx][i] <= queue_valid_q[i] && !(take && (pick_ctx == i[AW_CTX_W-1:0]));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (sched_merge_valid) begin
      queue_count_q[sched_merge_ctx] <= sched_merge_count;
      queue_list_q[sched_merge_ctx]  <= sched_merge_list[AW_ADDR_W-1:AW_BEAT_SHIFT];
    end
  end

  wire unused_list_low = &{1'b0, sched_merge_list[AW_BEAT_SHIFT-1:0]};

  // ---- Running job ----
  reg [AW_CTX_W-1:0] job_ctx_q;
  reg job_urgent_q;
  reg [K_W-1:0] job_count_q;
  reg [LINE_ADDR_W-1:0] job_list_q;
  reg job_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_ctx_q    <= {AW_CTX_W{1'b0}};
      job_urgent_q <= 1'b0;
      job_count_q  <= {K_W{1'b0}};
    end else if (take) begin
      job_ctx_q    <= pick_ctx;
      job_urgent_q <= queue_urgent_q[pick_ctx];
      job_count_q  <= queue_count_q[pick_ctx];
    end
  end

  always @(posedge clk) begin
    if (take) begin
      job_list_q <= queue_list_q[pick_ctx];
    end
  end

  // ==========================================================================
  // ---- Beats from aw_fetch ----
  // ==========================================================================
  // aw_fetch returns at most one beat a cycle, on the client bus or on the
  // buffer write port, so at most one error is met per cycle.
  wire lse_beat = fetch_rd_valid && fetch_rd_user[LSE_BIT];
  wire list_beat = fetch_rd_valid && !fetch_rd_user[LSE_BIT];
  wire [BUF_W-1:0] lse_beat_buf = fetch_rd_user[BUF_W-1:0];

  wire beat_err = (lse_beat && fetch_rd_err) || (fetch_mbuf_wr_en && fetch_mbuf_wr_err);
  wire [BUF_W-1:0] err_buf = fetch_mbuf_wr_en ? fetch_mbuf_wr_buf : lse_beat_buf;

  wire unused_fetch = &{1'b0, fetch_rd_last, fetch_rd_ctx, fetch_rd_beat[AW_BEAT_IDX_W-1:LIST_LINE_W], acc_done_ctx};

  // ==========================================================================
  // ---- List read and check ----
  // ==========================================================================
  // K entries take ceil(K / 8) lines. The read is split where it meets a
  // 4 KiB boundary, and the second burst carries its first line number.
  reg [STEP_W-1:0] list_step_q;
  reg [LIST_COUNT_W-1:0] list_got_q;
  reg list_err_q;
  reg list_bad_q;
  reg [LINE_ADDR_W-1:0] list_q[0:ENTRIES-1];

  wire [LIST_COUNT_W-1:0] list_lines = job_count_q[K_W-1:LIST_LINE_W] + {{(LIST_COUNT_W - 1) {1'b0}}, |job_count_q[LIST_LINE_W-1:0]};
  wire [COUNT_W-1:0] list_room = PAGE_LINES - {1'b0, job_list_q[PAGE_LINE_W-1:0]};
  wire list_split = ({{(COUNT_W - LIST_COUNT_W) {1'b0}}, list_lines} > list_room);
  wire [AW_BEATS_W-1:0] list_first_beats = list_split ? list_room[AW_BEATS_W-1:0] : {1'b0, list_lines};
  wire [AW_BEATS_W-1:0] list_second_beats = {1'b0, list_lines} - list_room[AW_BEATS_W-1:0];
  wire [PAGE_NUM_W-1:0] list_next_page = job_list_q[LINE_ADDR_W-1:PAGE_LINE_W] + 1'b1;

  // ---- Returned list lines ----
  wire [LIST_LINE_W-1:0] list_line = fetch_rd_user[LIST_LINE_W-1:0] + fetch_rd_beat[LIST_LINE_W-1:0];

  reg list_beat_bad;

  always @(*) begin
    list_beat_bad = 1'b0;
    for (j = 0; j < LINE_ENTRIES; j = j + 1) begin
      if (({1'b0, list_line, j[ENTRY_SEL_W-1:0]} < job_count_q) &&
          ((|fetch_rd_data[j*ENTRY_W+AW_ADDR_W+:ENTRY_W-AW_ADDR_W]) ||
           (|fetch_rd_data[j*ENTRY_W+:AW_BEAT_SHIFT]))) begin
        list_beat_bad = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (list_beat) begin
      for (j = 0; j < LINE_ENTRIES; j = j + 1) begin
        list_q[{
          list_line, j[ENTRY_SEL_W-1:0]
        }] <= fetch_rd_data[j*ENTRY_W+AW_BEAT_SHIFT+:LINE_ADDR_W];
      end
    end
  end

  wire list_all_in = (state_q == ST_LIST) && (list_step_q == STEP_WAIT) && (list_got_q == list_lines);
  wire list_fail = list_all_in && (list_err_q || list_bad_q);
  wire list_pass = list_all_in && !list_err_q && !list_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_got_q <= {LIST_COUNT_W{1'b0}};
      list_err_q <= 1'b0;
      list_bad_q <= 1'b0;
    end else if (take) begin
      list_got_q <= {LIST_COUNT_W{1'b0}};
      list_err_q <= 1'b0;
      list_bad_q <= 1'b0;
    end else if (list_beat) begin
      list_got_q <= list_got_q + 1'b1;
      list_err_q <= list_err_q || fetch_rd_err;
      list_bad_q <= list_bad_q || list_beat_bad;
    end
  end

  // ==========================================================================
  // ---- Partial allocation ----
  // ==========================================================================
  reg [K_W-1:0] alloc_index_q;
  reg [K_W-1:0] hand_index_q;
  reg [BUF_W-1:0] alloc_ptr_q;
  reg [BUF_W-1:0] hand_ptr_q;

  reg [BUFS*OWN_W-1:0] buf_state_q;
  reg [BUFS-1:0] buf_err_q;
  reg [BUFS-1:0] buf_handed_q;
  reg [BUFS-1:0] buf_lse_issued_q;
  reg [BUFS-1:0] buf_lse_got_q;
  reg [COUNT_W-1:0] buf_issued_q[0:BUFS-1];
  reg [COUNT_W-1:0] buf_got_q[0:BUFS-1];
  reg [INDEX_W-1:0] buf_part_q[0:BUFS-1];
  reg [AW_ROW_FP_W-1:0] buf_lse_q[0:BUFS-1];

  wire [OWN_W-1:0] alloc_state = buf_state_q[alloc_ptr_q*OWN_W+:OWN_W];

  // ---- Next partial's address ----
  // The list entry is read one cycle and its next 4 KiB page formed the
  // next, ahead of the allocation. Both stages are valid once the index has
  // held for two cycles in PARTS.
  reg [LINE_ADDR_W-1:0] next_line_q;
  reg [PAGE_NUM_W-1:0] next_page_q;
  reg prep_s1_q;
  reg prep_s2_q;

  // ---- Read issue registers ----
  reg rd_valid_q;
  reg rd_lse_q;
  reg [AW_ADDR_W-1:0] rd_addr_q;
  reg [AW_BEATS_W-1:0] rd_beats_q;
  reg [AW_USER_W-1:0] rd_user_q;

  reg dr_valid_q;
  reg [AW_ADDR_W-1:0] dr_addr_q;
  reg [AW_BEATS_W-1:0] dr_beats_q;
  reg [BUF_W-1:0] dr_buf_q;
  reg [WORD_W-1:0] dr_offset_q;

  reg [BUF_W-1:0] cur_buf_q;
  reg [LINE_ADDR_W-1:0] cur_line_q;
  reg [PAGE_NUM_W-1:0] cur_page_q;
  reg [COUNT_W-1:0] cur_next_q;

  wire issue_idle = (cur_next_q == WORDS) && !rd_valid_q && !dr_valid_q;

  // A new partial takes the next buffer in rotation once every read of the
  // previous one has been issued.
  wire alloc = (state_q == ST_PARTS) && !job_err_q && !beat_err && (alloc_index_q != job_count_q) &&
      (alloc_state == BUF_FREE) && issue_idle && prep_s2_q;

  always @(posedge clk) begin
    if (state_q == ST_PARTS) begin
      next_line_q <= list_q[alloc_index_q[INDEX_W-1:0]];
      next_page_q <= next_line_q[LINE_ADDR_W-1:PAGE_LINE_W] + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_s1_q <= 1'b0;
      prep_s2_q <= 1'b0;
    end else begin
      prep_s1_q <= (state_q == ST_PARTS) && !alloc;
      prep_s2_q <= prep_s1_q && (state_q == ST_PARTS) && !alloc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_index_q <= {K_W{1'b0}};
      alloc_ptr_q   <= {BUF_W{1'b0}};
    end else if (take) begin
      alloc_index_q <= {K_W{1'b0}};
    end else if (alloc) begin
      alloc_index_q <= alloc_index_q + 1'b1;
      alloc_ptr_q   <= alloc_ptr_q + 1'b1;
    end
  end

  // ==========================================================================
  // ---- Control read requests ----
  // ==========================================================================
  // One register carries the list bursts and then one log-sum-exp line per
  // partial. The log-sum-exp line sits 4,096 bytes above the partial, which
  // is the partial's own line in the next 4 KiB page.
  wire rd_free = !rd_valid_q || fetch_rd_ready;
  wire list_first_load = (state_q == ST_LIST) && (list_step_q == STEP_FIRST) && rd_free;
  wire list_second_load = (state_q == ST_LIST) && (list_step_q == STEP_SECOND) && rd_free;
  wire rd_fire = rd_valid_q && fetch_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_lse_q    <= 1'b0;
      list_step_q <= STEP_WAIT;
    end else begin
      if (list_first_load || list_second_load || alloc) begin
        rd_valid_q <= 1'b1;
        rd_lse_q   <= alloc;
      end else if (fetch_rd_ready) begin
        rd_valid_q <= 1'b0;
      end
      if (take) begin
        list_step_q <= STEP_FIRST;
      end else if (list_first_load) begin
        list_step_q <= list_split ? STEP_SECOND : STEP_WAIT;
      end else if (list_second_load) begin
        list_step_q <= STEP_WAIT;
      end
    end
  end

  always @(posedge clk) begin
    if (list_first_load) begin
      rd_addr_q  <= {job_list_q, LINE_ZERO};
      rd_beats_q <= list_first_beats;
      rd_user_q  <= {AW_USER_W{1'b0}};
    end else if (list_second_load) begin
      rd_addr_q  <= {list_next_page, PAGE_ZERO, LINE_ZERO};
      rd_beats_q <= list_second_beats;
      rd_user_q  <= {{(AW_USER_W - LIST_LINE_W) {1'b0}}, list_room[LIST_LINE_W-1:0]};
    end else if (alloc) begin
      rd_addr_q  <= {next_page_q, next_line_q[PAGE_LINE_W-1:0], LINE_ZERO};
      rd_beats_q <= ONE_BEAT;
      rd_user_q  <= {1'b1, {(AW_USER_W - 1 - BUF_W) {1'b0}}, alloc_ptr_q};
    end
  end

  assign merge_rd_valid  = rd_valid_q;
  assign merge_rd_addr   = rd_addr_q;
  assign merge_rd_beats  = rd_beats_q;
  assign merge_rd_ctx    = job_ctx_q;
  assign merge_rd_urgent = job_urgent_q;
  assign merge_rd_user   = rd_user_q;

  // ==========================================================================
  // ---- Result bursts ----
  // ==========================================================================
  // Bursts of 16 beats at offsets 0, 16, 32 and 48. The one that holds the
  // 4 KiB boundary stops there, and the rest of it follows as its own burst
  // in the next page.
  wire [COUNT_W-1:0] dr_line = {1'b0, cur_line_q[PAGE_LINE_W-1:0]} + cur_next_q;
  wire dr_next_page = dr_line[PAGE_LINE_W];
  wire [AW_BEATS_W-1:0] dr_run = BURST_BEATS - {1'b0, cur_next_q[AW_BEAT_IDX_W-1:0]};
  wire [COUNT_W-1:0] dr_gap = PAGE_LINES - dr_line;
  wire dr_cut = !dr_next_page && (dr_gap < {{(COUNT_W - AW_BEATS_W) {1'b0}}, dr_run});
  wire [AW_BEATS_W-1:0] dr_beats = dr_cut ? dr_gap[AW_BEATS_W-1:0] : dr_run;
  wire [PAGE_NUM_W-1:0] dr_page = dr_next_page ? cur_page_q : cur_line_q[LINE_ADDR_W-1:PAGE_LINE_W];

  // The first burst is loaded in the cycle in which the partial's
  // log-sum-exp request is granted, the only request that the control
  // register holds in PARTS.
  wire dr_load = (state_q == ST_PARTS) && !job_err_q && !beat_err && (cur_next_q != WORDS) && rd_free &&
      (!dr_valid_q || fetch_dr_ready);
  wire dr_fire = dr_valid_q && fetch_dr_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_valid_q <= 1'b0;
      cur_next_q <= WORDS;
      cur_buf_q  <= {BUF_W{1'b0}};
    end else begin
      if (dr_load) begin
        dr_valid_q <= 1'b1;
      end else if (fetch_dr_ready) begin
        dr_valid_q <= 1'b0;
      end
      if (take) begin
        cur_next_q <= WORDS;
      end else if (alloc) begin
        cur_next_q <= {COUNT_W{1'b0}};
        cur_buf_q  <= alloc_ptr_q;
      end else if (dr_load) begin
        cur_next_q <= cur_next_q + {{(COUNT_W - AW_BEATS_W) {1'b0}}, dr_beats};
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      cur_line_q <= next_line_q;
      cur_page_q <= next_page_q;
    end
    if (dr_load) begin
      dr_addr_q   <= {dr_page, dr_line[PAGE_LINE_W-1:0], LINE_ZERO};
      dr_beats_q  <= dr_beats;
      dr_buf_q    <= cur_buf_q;
      dr_offset_q <= cur_next_q[WORD_W-1:0];
    end
  end

  assign merge_dr_valid  = dr_valid_q;
  assign merge_dr_addr   = dr_addr_q;
  assign merge_dr_beats  = dr_beats_q;
  assign merge_dr_ctx    = job_ctx_q;
  assign merge_dr_urgent = job_urgent_q;
  assign merge_dr_buf    = dr_buf_q;
  assign merge_dr_offset = dr_offset_q;

  // ==========================================================================
  // ---- Hand-off to the accumulator ----
  // ==========================================================================
  // A partial is handed over once its log-sum-exp line is in, while its
  // results may still be on the way. The command is offered only while
  // aw_merge_acc is ready, whose ready depends on ctl_cmd_end alone, so
  // every offer is taken in its cycle.
  wire [OWN_W-1:0] hand_state = buf_state_q[hand_ptr_q*OWN_W+:OWN_W];
  wire hand_lse_in = (hand_state == BUF_FILLING) && buf_lse_got_q[hand_ptr_q] && !buf_err_q[hand_ptr_q] &&
      !buf_handed_q[hand_ptr_q];
  wire [BUFS-1:0] buf_filling;

  wire parts_clean = (state_q == ST_PARTS) && !job_err_q && !beat_err;
  wire hand_want = parts_clean && (hand_index_q != alloc_index_q) && hand_lse_in;
  wire end_want = (parts_clean && (hand_index_q == job_count_q) && !(|buf_filling)) || (state_q == ST_DRAIN);

  wire hand_fire = acc_cmd_ready && hand_want;
  wire end_fire = acc_cmd_ready && end_want && !hand_want;

  assign ctl_cmd_valid = acc_cmd_ready && (hand_want || end_want);
  assign ctl_cmd_end   = !hand_want;
  assign ctl_cmd_ok    = (state_q == ST_PARTS);
  assign ctl_cmd_ctx   = job_ctx_q;
  assign ctl_cmd_buf   = hand_ptr_q;
  assign ctl_cmd_lse   = buf_lse_q[hand_ptr_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hand_index_q <= {K_W{1'b0}};
      hand_ptr_q   <= {BUF_W{1'b0}};
    end else if (take) begin
      hand_index_q <= {K_W{1'b0}};
      hand_ptr_q   <= alloc_ptr_q;
    end else if (hand_fire) begin
      hand_index_q <= hand_index_q + 1'b1;
      hand_ptr_q   <= hand_ptr_q + 1'b1;
    end
  end

  // ==========================================================================
  // ---- Partial buffers ----
  // ==========================================================================
  wire [BUFS*AW_DATA_W-1:0] ram_rdata;
  wire [BUFS-1:0] buf_free;

  genvar b;
  generate
    for (b = 0; b < BUFS; b = b + 1) begin : g_buf

      // ---- Events ----
      wire alloc_hit = alloc && (alloc_ptr_q == b);
      wire hand_hit = hand_fire && (hand_ptr_q == b);
      wire release_hit = acc_buf_release && (acc_buf_release_buf == b);
      wire lse_issue_hit = rd_fire && rd_lse_q && (rd_user_q[BUF_W-1:0] == b);
      wire dr_issue_hit = dr_fire && (dr_buf_q == b);
      wire lse_hit = lse_beat && (lse_beat_buf == b);
      wire wr_hit = fetch_mbuf_wr_en && (fetch_mbuf_wr_buf == b);

      // ---- Quiet: every issued read back, none still offered ----
      wire offered = (rd_valid_q && rd_lse_q && (rd_user_q[BUF_W-1:0] == b)) || (dr_valid_q && (dr_buf_q == b));
      wire quiet = (buf_got_q[b] == buf_issued_q[b]) && (buf_lse_got_q[b] == buf_lse_issued_q[b]) && !offered;

      // ---- Owner state ----
      // A handed buffer closes to COMPUTING at the edge that writes its last
      // result beat. A buffer of a failed job is left FILLING until its
      // issued reads are all back, so no late beat can reach the partial
      // allocated next.
      wire [OWN_W-1:0] state = buf_state_q[b*OWN_W+:OWN_W];
      wire results_in = (buf_got_q[b] == WORDS) || ((buf_got_q[b] == WORDS - 1'b1) && wr_hit);
      wire close = buf_handed_q[b] && results_in && !buf_err_q[b] && parts_clean;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_state_q[b*OWN_W+:OWN_W] <= BUF_FREE;
        end else begin
          case (state)
            BUF_FILLING: begin
              if (close) begin
                buf_state_q[b*OWN_W+:OWN_W] <= BUF_COMPUTING;
              end else if ((buf_err_q[b] || job_err_q) && quiet) begin
                buf_state_q[b*OWN_W+:OWN_W] <= BUF_FREE;
              end
            end
            BUF_COMPUTING: begin
              if (release_hit) begin
                buf_state_q[b*OWN_W+:OWN_W] <= BUF_FREE;
              end
            end
            default: begin
              if (alloc_hit) begin
                buf_state_q[b*OWN_W+:OWN_W] <= BUF_FILLING;
              end
            end
          endcase
        end
      end

      // ---- Read and beat counts ----
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          buf_err_q[b]        <= 1'b0;
          buf_handed_q[b]     <= 1'b0;
          buf_lse_issued_q[b] <= 1'b0;
          buf_lse_got_q[b]    <= 1'b0;
          buf_issued_q[b]     <= {COUNT_W{1'b0}};
          buf_got_q[b]        <= {COUNT_W{1'b0}};
          buf_part_q[b]       <= {INDEX_W{1'b0}};
        end else if (alloc_hit) begin
          buf_err_q[b]        <= 1'b0;
          buf_handed_q[b]     <= 1'b0;
          buf_lse_issued_q[b] <= 1'b0;
          buf_lse_got_q[b]    <= 1'b0;
          buf_issued_q[b]     <= {COUNT_W{1'b0}};
          buf_got_q[b]        <= {COUNT_W{1'b0}};
          buf_part_q[b]       <= alloc_index_q[INDEX_W-1:0];
        end else begin
          if (hand_hit) begin
            buf_handed_q[b] <= 1'b1;
          end
          if (lse_issue_hit) begin
            buf_lse_issued_q[b] <= 1'b1;
          end
          if (dr_issue_hit) begin
            buf_issued_q[b] <= buf_issued_q[b] + {{(COUNT_W - AW_BEATS_W) {1'b0}}, dr_beats_q};
          end
          if (lse_hit) begin
            buf_lse_got_q[b] <= 1'b1;
            buf_err_q[b]     <= buf_err_q[b] || fetch_rd_err;
          end
          if (wr_hit) begin
            buf_got_q[b] <= buf_got_q[b] + 1'b1;
            buf_err_q[b] <= buf_err_q[b] || fetch_mbuf_wr_err;
          end
        end
      end

      always @(posedge clk) begin
        if (lse_hit) begin
          buf_lse_q[b] <= fetch_rd_data;
        end
      end

      assign buf_free[b]          = (state == BUF_FREE);
      assign buf_filling[b]       = (state == BUF_FILLING);
      assign ctl_buf_computing[b] = (state == BUF_COMPUTING);

      // ---- Buffer RAM ----
      // The owner state keeps the fetch writes and the accumulator reads of
      // one buffer apart, so the write takes the port whenever it comes.
      wire rd_hit = acc_buf_rd_en && (acc_buf_rd_buf == b);

      aw_lib_ram_sp #(
          .WIDTH(AW_DATA_W),
          .DEPTH(AW_MERGE_BUF_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (wr_hit || rd_hit),
          .we   (wr_hit),
          .addr (wr_hit ? fetch_mbuf_wr_addr : acc_buf_rd_addr),
          .wdata(fetch_mbuf_wr_data),
          .rdata(ram_rdata[b*AW_DATA_W+:AW_DATA_W])
      );

    end
  endgenerate

  // ---- Read data select and register ----
  reg rd_s1;
  reg [BUF_W-1:0] rd_buf_s1;
  reg [AW_DATA_W-1:0] rd_data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1 <= 1'b0;
    end else begin
      rd_s1 <= acc_buf_rd_en;
    end
  end

  always @(posedge clk) begin
    if (acc_buf_rd_en) begin
      rd_buf_s1 <= acc_buf_rd_buf;
    end
    if (rd_s1) begin
      rd_data_s2 <= ram_rdata[rd_buf_s1*AW_DATA_W+:AW_DATA_W];
    end
  end

  assign ctl_buf_rd_data = rd_data_s2;

  // ==========================================================================
  // ---- Job state ----
  // ==========================================================================
  reg  acc_done_seen_q;

  wire done_now = (state_q == ST_END) && (acc_done_seen_q || acc_done) && (&buf_free);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      job_err_q       <= 1'b0;
      acc_done_seen_q <= 1'b0;
    end else begin
      case (state_q)
        ST_LIST: begin
          if (list_fail) begin
            state_q <= ST_DRAIN;
          end else if (list_pass) begin
            state_q <= ST_PARTS;
          end
        end
        ST_PARTS: begin
          if (beat_err) begin
            state_q <= ST_DRAIN;
          end else if (end_fire) begin
            state_q <= ST_END;
          end
        end
        ST_DRAIN: begin
          if (end_fire) begin
            state_q <= ST_END;
          end
        end
        ST_END: begin
          if (done_now) begin
            state_q <= ST_IDLE;
          end
        end
        default: begin
          if (take) begin
            state_q <= ST_LIST;
          end
        end
      endcase

      if (take) begin
        job_err_q       <= 1'b0;
        acc_done_seen_q <= 1'b0;
      end else begin
        if (beat_err || list_fail) begin
          job_err_q <= 1'b1;
        end
        if (acc_done) begin
          acc_done_seen_q <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // ---- Error reports and job end ----
  // ==========================================================================
  reg err_valid_q;
  reg [AW_CTX_W-1:0] err_ctx_q;
  reg [AW_STATUS_W-1:0] err_code_q;
  reg [AW_RANK_W-1:0] err_rank_q;
  reg done_q;
  reg [AW_CTX_W-1:0] done_ctx_q;
  reg done_ok_q;

  wire [AW_IDX_W-1:0] err_part = {{(AW_IDX_W - INDEX_W) {1'b0}}, buf_part_q[err_buf]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_ctx_q   <= {AW_CTX_W{1'b0}};
      err_code_q  <= AW_ST_OK;
      err_rank_q  <= {AW_RANK_W{1'b0}};
      done_q      <= 1'b0;
      done_ctx_q  <= {AW_CTX_W{1'b0}};
      done_ok_q   <= 1'b0;
    end else begin
      err_valid_q <= beat_err || list_fail;
      if (beat_err) begin
        err_ctx_q  <= job_ctx_q;
        err_code_q <= AW_ST_BUSERR;
        err_rank_q <= {AW_PH_PARTIAL, err_part, AW_STEP_PARTIAL};
      end else if (list_fail) begin
        err_ctx_q  <= job_ctx_q;
        err_code_q <= list_err_q ? AW_ST_BUSERR : AW_ST_BADDESC;
        err_rank_q <= list_err_q ? RANK_LIST_READ : RANK_LIST_CHECK;
      end
      done_q <= done_now;
      if (done_now) begin
        done_ctx_q <= job_ctx_q;
        done_ok_q  <= !job_err_q;
      end
    end
  end

  assign merge_err_valid = err_valid_q;
  assign merge_err_ctx   = err_ctx_q;
  assign merge_err_code  = err_code_q;
  assign merge_err_rank  = err_rank_q;
  assign merge_done      = done_q;
  assign merge_done_ctx  = done_ctx_q;
  assign merge_done_ok   = done_ok_q;

endmodule
