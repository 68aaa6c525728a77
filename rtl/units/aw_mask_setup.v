// ============================================================================
// aw_mask_setup.v : mask descriptor reads, header check and leaf intake
// ============================================================================

module aw_mask_setup (
    clk,
    rst_n,
    start_valid,
    start_ctx,
    start_urgent,
    start_q_first,
    start_len_zero,
    start_qp,
    start_addr,
    start_tree,
    start_tree_limit,
    cancel,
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
    mask_err_valid,
    mask_err_ctx,
    mask_err_code,
    mask_err_rank,
    cfg_valid,
    cfg_win_en,
    cfg_window,
    cfg_dil_n,
    cfg_dil_d,
    cfg_globals_n,
    cfg_globals,
    cfg_tree_t,
    load_valid,
    load_ctx,
    load_summary,
    flag_valid,
    flag_ctx,
    flag_line,
    flag_any,
    flag_masked,
    scan_valid,
    scan_ctx,
    scan_leaves,
    scan_qbit,
    scan_done,
    store_valid,
    store_ctx,
    store_line,
    store_data,
    mask_tree_valid,
    mask_tree_ctx,
    mask_tree_rows,
    setup_done,
    busy
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  localparam CTX = AW_CTX_NUM;
  localparam GLOBALS = AW_MH_GLOBALS;
  localparam LINE_W = AW_MASK_LINE_W;
  localparam SLOT_W = AW_MASK_SLOT_W;
  localparam SLOTS = AW_MASK_LEAF_LINES;
  localparam LEAVES_W = AW_MASK_LEAVES_W;
  localparam GROUP_W = AW_MASK_GROUP_W;
  localparam GROUP_SHIFT = AW_MASK_GROUP_SHIFT;
  localparam BYTES = AW_MASK_BYTES;
  localparam BYTE_BITS = AW_MASK_BYTE_BITS;
  localparam COUNT_W = AW_MASK_BYTE_COUNT_W;
  localparam PART_BYTES = 8;
  localparam PARTS = BYTES / PART_BYTES;
  localparam PART_COUNT_W = COUNT_W + 3;
  localparam LEAF_SLOTS = AW_MH_LEAVES_PER_BEAT;
  localparam LEAF_SLOT_W = AW_MASK_LEAF_SEL_W;
  localparam BURSTS_W = AW_MASK_BURSTS_W;
  localparam BOUNDARY_BEATS = 1 << (AW_BOUNDARY_SHIFT - AW_BEAT_SHIFT);
  localparam HIGH_W = AW_ADDR_W - AW_BOUNDARY_SHIFT;
  localparam [AW_RANK_W-1:0] RANK_HEADER = {AW_PH_MASK, {(AW_IDX_W) {1'b0}}, AW_STEP_XLATE};
  localparam [AW_RANK_W-1:0] RANK_LEAVES = {
    AW_PH_MASK, {{(AW_IDX_W - 1) {1'b0}}, 1'b1}, AW_STEP_XLATE
  };

  // ---- Setup states ----
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_HEADER = 3'd1;
  localparam [ST_W-1:0] ST_LEAVES = 3'd2;
  localparam [ST_W-1:0] ST_SCAN = 3'd3;
  localparam [ST_W-1:0] ST_DONE = 3'd4;
  localparam [ST_W-1:0] ST_FAIL = 3'd5;
  localparam [ST_W-1:0] ST_ROWS = 3'd6;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire [AW_CTX_W-1:0] start_ctx;
  input wire start_urgent;
  input wire start_q_first;
  input wire start_len_zero;
  input wire [AW_PAGE_W-1:0] start_qp;
  input wire [AW_ADDR_W-1:0] start_addr;
  input wire start_tree;
  input wire [AW_TREE_T_W-1:0] start_tree_limit;
  input wire [CTX-1:0] cancel;
  output reg mask_rd_valid;
  input wire fetch_rd_ready;
  output reg [AW_ADDR_W-1:0] mask_rd_addr;
  output reg [AW_BEATS_W-1:0] mask_rd_beats;
  output reg [AW_CTX_W-1:0] mask_rd_ctx;
  output reg mask_rd_urgent;
  output reg [AW_USER_W-1:0] mask_rd_user;
  output reg mask_rd_ahead;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  output reg mask_err_valid;
  output reg [AW_CTX_W-1:0] mask_err_ctx;
  output reg [AW_STATUS_W-1:0] mask_err_code;
  output reg [AW_RANK_W-1:0] mask_err_rank;
  output wire [CTX-1:0] cfg_valid;
  output wire cfg_win_en;
  output wire [AW_MH_W_W-1:0] cfg_window;
  output wire [AW_MASK_DIL_W-1:0] cfg_dil_n;
  output wire [AW_MASK_DIL_W-1:0] cfg_dil_d;
  output wire [AW_MH_G_W-1:0] cfg_globals_n;
  output wire [GLOBALS*AW_PAGE_W-1:0] cfg_globals;
  output wire [AW_TREE_T_W-1:0] cfg_tree_t;
  output wire load_valid;
  output wire [AW_CTX_W-1:0] load_ctx;
  output wire [AW_MH_SUMMARY_W-1:0] load_summary;
  output wire flag_valid;
  output wire [AW_CTX_W-1:0] flag_ctx;
  output wire [SLOT_W-1:0] flag_line;
  output reg [LEAF_SLOTS-1:0] flag_any;
  output reg [LEAF_SLOTS-1:0] flag_masked;
  output reg scan_valid;
  output reg [AW_CTX_W-1:0] scan_ctx;
  output reg [LEAVES_W-1:0] scan_leaves;
  output reg scan_qbit;
  input wire [CTX-1:0] scan_done;
  output wire store_valid;
  output wire [AW_CTX_W-1:0] store_ctx;
  output wire [SLOT_W-1:0] store_line;
  output wire [AW_DATA_W-1:0] store_data;
  output wire mask_tree_valid;
  output wire [AW_CTX_W-1:0] mask_tree_ctx;
  output wire [AW_TREE_ROWS_W-1:0] mask_tree_rows;
  output wire [CTX-1:0] setup_done;
  output wire [CTX-1:0] busy;

  // ---- Context records ----
  reg [ST_W-1:0] state[0:CTX-1];
  reg [AW_ADDR_W-1:0] base[0:CTX-1];
  reg [HIGH_W-1:0] base_high_next[0:CTX-1];
  reg [CTX-1:0] urgent;
  reg [CTX-1:0] q_first;
  reg [CTX-1:0] tree;
  reg [AW_TREE_T_W-1:0] tree_limit[0:CTX-1];
  reg [CTX-1:0] header_err;
  reg [CTX-1:0] header_fail;
  reg [GROUP_W-1:0] query_group[0:CTX-1];
  reg [AW_LEAF_W-1:0] query_mask[0:CTX-1];
  reg [CTX-1:0] query_bit;
  reg [LEAVES_W-1:0] leaves[0:CTX-1];
  reg [LINE_W-1:0] lines[0:CTX-1];
  reg [LINE_W-1:0] next_line[0:CTX-1];
  reg [LINE_W-1:0] final_line[0:CTX-1];
  reg [CTX-1:0] reads_open;
  reg [SLOTS-1:0] line_ok[0:CTX-1];
  reg [CTX-1:0] early_err;
  reg [SLOT_W-1:0] early_slot[0:CTX-1];
  reg [BURSTS_W-1:0] bursts[0:CTX-1];
  integer c;

  // ============================================================================
  // ---- Read requests ----
  // ============================================================================
  // Lines 0 to 1 + qp / 512, or 2 + qp / 512 in a tree job, are read from
  // the start, before the header is known, so the leaf lines do not wait a
  // round trip behind the header.
  // Every line is read even after an error or an abort, because each line
  // of the extent is read exactly once per job.
  // The later bursts of an urgent append job started beside other jobs do
  // not pass its Q read, because its append write, and so its first KV read,
  // waits for Q, and its urgent start must hold while bulk jobs stream.
  reg [CTX-1:0] want_read;
  reg [AW_CTX_W-1:0] rr_next;
  reg [AW_CTX_W-1:0] rr_ctx;
  reg pick;
  reg pick_urgent;
  reg [AW_CTX_W-1:0] pick_ctx;
  integer offset;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      want_read[c] = reads_open[c];
    end
    pick = 1'b0;
    pick_urgent = 1'b0;
    pick_ctx = rr_next;
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (want_read[rr_ctx]) begin
        pick = 1'b1;
        pick_ctx = rr_ctx;
      end
    end
    for (offset = CTX - 1; offset >= 0; offset = offset - 1) begin
      rr_ctx = rr_next + offset[AW_CTX_W-1:0];
      if (want_read[rr_ctx] && urgent[rr_ctx]) begin
        pick_urgent = 1'b1;
        pick_ctx = rr_ctx;
      end
    end
  end

  // ---- Burst of the picked context ----
  // Every context's next burst is worked out ahead of the pick, which then
  // only selects one of them. A line offset stays under 4 KiB, so it carries
  // at most one into the base above the boundary bits, and that part plus
  // one is kept per context.
  reg [AW_ADDR_W-1:0] burst_addr[0:CTX-1];
  reg [AW_BEATS_W-1:0] burst_beats[0:CTX-1];
  reg [LINE_W:0] burst_after[0:CTX-1];
  reg [CTX-1:0] burst_final;
  reg [AW_BOUNDARY_SHIFT:0] burst_low;
  reg [LINE_W:0] lines_left;
  reg [LINE_W:0] boundary_left;
  reg [LINE_W:0] beats_fit;

  always @(*) begin
    for (c = 0; c < CTX; c = c + 1) begin
      burst_low = {1'b0, base[c][AW_BOUNDARY_SHIFT-1:0]} +
          {{(AW_BOUNDARY_SHIFT + 1 - LINE_W - AW_BEAT_SHIFT) {1'b0}}, next_line[c], {AW_BEAT_SHIFT{1'b0}}};
      burst_addr[c] = {
        burst_low[AW_BOUNDARY_SHIFT] ? base_high_next[c] : base[c][AW_ADDR_W-1:AW_BOUNDARY_SHIFT],
        burst_low[AW_BOUNDARY_SHIFT-1:0]
      };
      lines_left = {1'b0, final_line[c]} - {1'b0, next_line[c]} + 1'b1;
      boundary_left = BOUNDARY_BEATS[LINE_W:0] -
          {1'b0, burst_low[AW_BOUNDARY_SHIFT-1:AW_BEAT_SHIFT]};
      beats_fit = (lines_left < boundary_left) ? lines_left : boundary_left;
      burst_beats[c] = (beats_fit < AW_BURST_BEATS[LINE_W:0]) ?
          beats_fit[AW_BEATS_W-1:0] : AW_BURST_BEATS[AW_BEATS_W-1:0];
      burst_after[c] = {1'b0, next_line[c]} + {{(LINE_W + 1 - AW_BEATS_W) {1'b0}}, burst_beats[c]};
      burst_final[c] = burst_after[c] > {1'b0, final_line[c]};
    end
  end

  wire [LINE_W-1:0] pick_line = next_line[pick_ctx];
  wire [AW_ADDR_W-1:0] pick_addr = burst_addr[pick_ctx];
  wire [AW_BEATS_W-1:0] pick_beats = burst_beats[pick_ctx];
  wire load_request = pick && (!mask_rd_valid || fetch_rd_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_rd_valid <= 1'b0;
      rr_next       <= {AW_CTX_W{1'b0}};
    end else begin
      if (load_request) begin
        mask_rd_valid <= 1'b1;
        if (!pick_urgent) begin
          rr_next <= pick_ctx + 1'b1;
        end
      end else if (fetch_rd_ready) begin
        mask_rd_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load_request) begin
      mask_rd_addr   <= pick_addr;
      mask_rd_beats  <= pick_beats;
      mask_rd_ctx    <= pick_ctx;
      mask_rd_urgent <= urgent[pick_ctx];
      mask_rd_user   <= {{(AW_USER_W - LINE_W) {1'b0}}, pick_line};
      mask_rd_ahead  <= !q_first[pick_ctx];
    end
  end

  // ============================================================================
  // ---- Returned beats (stage 1) ----
  // ============================================================================
  reg b1_valid;
  reg [AW_CTX_W-1:0] b1_ctx;
  reg b1_tree;
  reg [AW_TREE_T_W-1:0] b1_tree_limit;
  reg [GROUP_W-1:0] b1_query_group;
  reg [AW_USER_W-1:0] b1_line;
  reg b1_err;
  reg b1_last;
  reg [AW_DATA_W-1:0] b1_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
    end else begin
      b1_valid <= fetch_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (fetch_rd_valid) begin
      b1_ctx <= fetch_rd_ctx;
      b1_tree <= tree[fetch_rd_ctx];
      b1_tree_limit <= tree_limit[fetch_rd_ctx];
      b1_query_group <= query_group[fetch_rd_ctx];
      b1_line <= fetch_rd_user + {{(AW_USER_W - AW_BEAT_IDX_W) {1'b0}}, fetch_rd_beat};
      b1_err <= fetch_rd_err;
      b1_last <= fetch_rd_last;
      b1_data <= fetch_rd_data;
    end
  end

  wire b1_live = b1_valid && ((state[b1_ctx] == ST_HEADER) || (state[b1_ctx] == ST_ROWS) ||
      (state[b1_ctx] == ST_LEAVES));
  wire b1_header = b1_line == AW_MD_HEADER_LINE[AW_USER_W-1:0];
  wire b1_rows = b1_tree && (b1_line == AW_MD_ROWS_LINE[AW_USER_W-1:0]);
  wire [SLOT_W-1:0] b1_slot = b1_line[SLOT_W-1:0] -
      (b1_tree ? AW_MD_TREE_LEAF_LINE[SLOT_W-1:0] : AW_MD_LEAF_LINE[SLOT_W-1:0]);

  // ---- Row words of a tree job ----
  assign mask_tree_valid = b1_valid && b1_rows && !b1_err;
  assign mask_tree_ctx = b1_ctx;
  assign mask_tree_rows = b1_data[AW_MD_ROW_WORD_LSB+:AW_MD_ROW_WORDS_W];

  // ---- Leaf line into the store ----
  assign store_valid = b1_live && !b1_header && !b1_rows && !b1_err;
  assign store_ctx = b1_ctx;
  assign store_line = b1_slot;
  assign store_data = b1_data;

  // ---- Leaf flags ----
  // Only the query page's leaf, the last one, is limited to pages up to qp.
  // A line that arrives before the header has its flags taken unlimited,
  // and the scan replaces the last leaf's flag when it starts.
  wire b1_known = state[b1_ctx] == ST_LEAVES;
  wire [LEAVES_W-1:0] b1_last_rank = leaves[b1_ctx] - 1'b1;
  reg [AW_MASK_RANK_W-1:0] b1_rank;
  reg [AW_LEAF_W-1:0] b1_word;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < LEAF_SLOTS; slot = slot + 1) begin
      b1_word = b1_data[slot*AW_LEAF_W+:AW_LEAF_W];
      b1_rank = {b1_slot, slot[LEAF_SLOT_W-1:0]};
      flag_masked[slot] = |(b1_word & query_mask[b1_ctx]);
      if (b1_known && query_bit[b1_ctx] && ({1'b0, b1_rank} == b1_last_rank)) begin
        flag_any[slot] = flag_masked[slot];
      end else begin
        flag_any[slot] = |b1_word;
      end
    end
  end

  assign flag_valid = store_valid;
  assign flag_ctx   = b1_ctx;
  assign flag_line  = b1_slot;

  // ---- Header check ----
  wire [AW_DATA_W-1:0] header = b1_data;
  wire [AW_MH_G_W-1:0] header_g = header[AW_MH_G_LSB+:AW_MH_G_W];
  wire [AW_MH_N_W-1:0] header_n = header[AW_MH_N_LSB+:AW_MH_N_W];
  wire [AW_MH_D_W-1:0] header_d = header[AW_MH_D_LSB+:AW_MH_D_W];
  wire header_bitmap = header[AW_MH_BITMAP_BIT];
  wire [AW_TREE_T_W-1:0] header_t = header[AW_MH_T_LSB+:AW_MH_T_W];
  reg globals_ok;
  reg [GLOBALS*AW_PAGE_W-1:0] header_globals;
  integer g;

  always @(*) begin
    globals_ok = 1'b1;
    for (g = 0; g < GLOBALS; g = g + 1) begin
      header_globals[g*AW_PAGE_W+:AW_PAGE_W] = header[AW_MH_GLOBAL_LSB+g*AW_MH_GLOBAL_W+:AW_PAGE_W];
      if ((g < header_g) &&
          (|header[AW_MH_GLOBAL_LSB+g*AW_MH_GLOBAL_W+AW_PAGE_W+:AW_MH_GLOBAL_W-AW_PAGE_W])) begin
        globals_ok = 1'b0;
      end
    end
  end

  // T takes bits that are reserved without TREE. Its limit is min(LEN, 16).
  wire tree_ok = (header[AW_MH_TREE_RSVD_LSB+:AW_MH_TREE_RSVD_W] == {AW_MH_TREE_RSVD_W{1'b0}}) &&
      (header_t != {AW_TREE_T_W{1'b0}}) && (header_t <= b1_tree_limit);
  wire plain_ok = header[AW_MH_RSVD1_LSB+:AW_MH_RSVD1_W] == {AW_MH_RSVD1_W{1'b0}};

  wire header_ok = (header[AW_MH_RSVD0_LSB+:AW_MH_RSVD0_W] == {AW_MH_RSVD0_W{1'b0}}) &&
      (b1_tree ? tree_ok : plain_ok) &&
      (header[AW_MH_RSVD2_LSB+:AW_MH_RSVD2_W] == {AW_MH_RSVD2_W{1'b0}}) &&
      (header_n <= AW_MH_N_MAX[AW_MH_N_W-1:0]) &&
      ((header_n == {AW_MH_N_W{1'b0}}) ||
       ((header_d != {AW_MH_D_W{1'b0}}) && (header_d <= AW_MH_D_MAX[AW_MH_D_W-1:0]))) &&
      (header_g <= AW_MH_G_MAX[AW_MH_G_W-1:0]) && globals_ok;

  // ---- Summary bits up to the query page and their byte counts ----
  wire [AW_MH_SUMMARY_W-1:0] summary_limit = {AW_MH_SUMMARY_W{1'b1}} >>
      ({GROUP_W{1'b1}} - b1_query_group);
  wire [AW_MH_SUMMARY_W-1:0] header_summary = header_bitmap ?
      (header[AW_MH_SUMMARY_LSB+:AW_MH_SUMMARY_W] & summary_limit) : {AW_MH_SUMMARY_W{1'b0}};
  reg [BYTES*COUNT_W-1:0] byte_counts;
  integer byte_pos;
  integer bit_pos;

  always @(*) begin
    for (byte_pos = 0; byte_pos < BYTES; byte_pos = byte_pos + 1) begin
      byte_counts[byte_pos*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      for (bit_pos = 0; bit_pos < BYTE_BITS; bit_pos = bit_pos + 1) begin
        byte_counts[byte_pos*COUNT_W+:COUNT_W] = byte_counts[byte_pos*COUNT_W+:COUNT_W] +
            {{(COUNT_W - 1) {1'b0}}, header_summary[byte_pos*BYTE_BITS+bit_pos]};
      end
    end
  end

  // ---- Part sums of the byte counts ----
  // The leaf count is summed over two stages, because its full sum in
  // stage 2 sat ahead of the header check that loads every context.
  reg [PARTS*PART_COUNT_W-1:0] part_counts;
  integer part;

  always @(*) begin
    for (part = 0; part < PARTS; part = part + 1) begin
      part_counts[part*PART_COUNT_W+:PART_COUNT_W] = {PART_COUNT_W{1'b0}};
      for (
          byte_pos = part * PART_BYTES; byte_pos < (part + 1) * PART_BYTES; byte_pos = byte_pos + 1
      ) begin
        part_counts[part*PART_COUNT_W+:PART_COUNT_W] = part_counts[part*PART_COUNT_W+:PART_COUNT_W] +
            {{(PART_COUNT_W - COUNT_W) {1'b0}}, byte_counts[byte_pos*COUNT_W+:COUNT_W]};
      end
    end
  end

  // ============================================================================
  // ---- Stage 2: bookkeeping and errors ----
  // ============================================================================
  reg h2_valid;
  reg [AW_CTX_W-1:0] h2_ctx;
  reg [AW_USER_W-1:0] h2_line;
  reg h2_tree;
  reg h2_rows;
  reg [SLOT_W-1:0] h2_slot;
  reg h2_err;
  reg h2_last;
  reg h2_ok;
  reg [AW_TREE_T_W-1:0] h2_tree_t;
  reg h2_win_en;
  reg [AW_MH_W_W-1:0] h2_window;
  reg [AW_MASK_DIL_W-1:0] h2_dil_n;
  reg [AW_MASK_DIL_W-1:0] h2_dil_d;
  reg [AW_MH_G_W-1:0] h2_globals_n;
  reg [GLOBALS*AW_PAGE_W-1:0] h2_globals;
  reg [AW_MH_SUMMARY_W-1:0] h2_summary;
  reg [PARTS*PART_COUNT_W-1:0] h2_counts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h2_valid <= 1'b0;
    end else begin
      h2_valid <= b1_valid;
    end
  end

  always @(posedge clk) begin
    if (b1_valid) begin
      h2_ctx  <= b1_ctx;
      h2_line <= b1_line;
      h2_tree <= b1_tree;
      h2_rows <= b1_rows;
      h2_slot <= b1_slot;
      h2_err  <= b1_err;
      h2_last <= b1_last;
    end
    if (b1_valid && b1_header) begin
      h2_ok        <= header_ok;
      h2_win_en    <= header[AW_MH_WIN_EN_BIT];
      h2_window    <= header[AW_MH_W_LSB+:AW_MH_W_W];
      h2_dil_n     <= header_n[AW_MASK_DIL_W-1:0];
      h2_dil_d     <= header_d[AW_MASK_DIL_W-1:0];
      h2_globals_n <= header_g;
      h2_globals   <= header_globals;
      h2_summary   <= header_summary;
      h2_counts    <= part_counts;
      h2_tree_t    <= header_t;
    end
  end

  reg [LEAVES_W-1:0] h2_leaves;

  always @(*) begin
    h2_leaves = {LEAVES_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      h2_leaves = h2_leaves +
          {{(LEAVES_W - PART_COUNT_W) {1'b0}}, h2_counts[part*PART_COUNT_W+:PART_COUNT_W]};
    end
  end

  // ---- Line classes ----
  // A leaf line is needed when it holds a leaf of rank below the leaf count.
  // An error on a line that arrived before the header is kept as the lowest
  // erring line, because the needed lines are always the first ones.
  wire [LINE_W-1:0] h2_lines = h2_leaves[LEAVES_W-1:LEAF_SLOT_W] +
      {{(LINE_W - 1) {1'b0}}, |h2_leaves[LEAF_SLOT_W-1:0]};
  wire h2_live = h2_valid && ((state[h2_ctx] == ST_HEADER) || (state[h2_ctx] == ST_ROWS) ||
      (state[h2_ctx] == ST_LEAVES));
  wire h2_known = state[h2_ctx] == ST_LEAVES;
  wire h2_header = h2_line == AW_MD_HEADER_LINE[AW_USER_W-1:0];
  wire h2_leaf = !h2_header && !h2_rows;
  wire h2_header_pass = h2_live && h2_header && !h2_err && h2_ok;
  wire h2_header_bad = h2_live && h2_header && (h2_err || !h2_ok);
  wire h2_early_bad = h2_header_pass && !h2_tree && early_err[h2_ctx] &&
      ({1'b0, early_slot[h2_ctx]} < h2_lines);
  wire h2_late_bad = h2_live && h2_known && h2_leaf && h2_err && ({1'b0, h2_slot} < lines[h2_ctx]);
  wire h2_early_err = h2_live && !h2_known && h2_leaf && h2_err;

  // ---- Header outcome of a tree job ----
  // The outcome waits for line 1, whose read error outranks a failed check.
  // Line 1 always follows the header in the first burst, so the state is
  // ST_ROWS when it arrives. Leaf errors seen before it are kept as early
  // errors and judged here.
  wire h2_rows_live = h2_valid && h2_rows && (state[h2_ctx] == ST_ROWS);
  wire h2_rows_err = h2_rows_live && (h2_err || header_err[h2_ctx]);
  wire h2_rows_fail = h2_rows_live && !h2_err && !header_err[h2_ctx] && header_fail[h2_ctx];
  wire h2_rows_pass = h2_rows_live && !h2_err && !header_err[h2_ctx] && !header_fail[h2_ctx];
  wire h2_rows_early_bad = h2_rows_pass && early_err[h2_ctx] &&
      ({1'b0, early_slot[h2_ctx]} < lines[h2_ctx]);
  wire h2_rows_good = h2_rows_pass && !h2_rows_early_bad;

  wire h2_plain_bad = h2_header_bad && !h2_tree;
  wire h2_header_error = h2_plain_bad || h2_rows_err || h2_rows_fail;
  wire h2_leaf_bad = h2_early_bad || h2_late_bad || h2_rows_early_bad;
  wire h2_header_good = h2_header_pass && !h2_early_bad;

  assign cfg_win_en    = h2_win_en;
  assign cfg_window    = h2_window;
  assign cfg_dil_n     = h2_dil_n;
  assign cfg_dil_d     = h2_dil_d;
  assign cfg_globals_n = h2_globals_n;
  assign cfg_globals   = h2_globals;
  assign cfg_tree_t    = h2_tree_t;
  assign load_valid    = h2_header_good;
  assign load_ctx      = h2_ctx;
  assign load_summary  = h2_summary;

  genvar ctx;
  generate
    for (ctx = 0; ctx < CTX; ctx = ctx + 1) begin : g_cfg
      assign cfg_valid[ctx] = h2_header_good && (h2_ctx == ctx);
      assign setup_done[ctx] = state[ctx] == ST_DONE;
      assign busy[ctx] = (state[ctx] == ST_HEADER) || (state[ctx] == ST_ROWS) ||
          (state[ctx] == ST_LEAVES) ||
          (state[ctx] == ST_SCAN) || (bursts[ctx] != {BURSTS_W{1'b0}}) || reads_open[ctx];
    end
  endgenerate

  // ---- Errors ----
  // The header outcome is judged and reported also after an abort, because
  // a Q or append source error can be recorded first and the header ranks
  // ahead of it. Leaf errors give bus error like those, so they are dropped.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_err_valid <= 1'b0;
    end else begin
      mask_err_valid <= h2_header_error || (h2_leaf_bad && !cancel[h2_ctx]);
    end
  end

  always @(posedge clk) begin
    mask_err_ctx  <= h2_ctx;
    mask_err_code <= ((h2_plain_bad && !h2_err) || h2_rows_fail) ? AW_ST_BADDESC : AW_ST_BUSERR;
    mask_err_rank <= h2_header_error ? RANK_HEADER : RANK_LEAVES;
  end

  // ============================================================================
  // ---- Context state ----
  // ============================================================================
  // The scan starts once line 1 is in and follows the leaf lines as they
  // arrive, so it ends a few cycles after the last needed one.
  reg [SLOTS-1:0] line_needed;
  reg [CTX-1:0] leaves_in;
  reg [CTX-1:0] scan_ready;
  reg [CTX-1:0] scan_sent;
  reg scan_pick;
  reg [AW_CTX_W-1:0] scan_pick_ctx;
  integer needed;

  always @(*) begin
    scan_pick = 1'b0;
    scan_pick_ctx = {AW_CTX_W{1'b0}};
    for (c = CTX - 1; c >= 0; c = c - 1) begin
      for (needed = 0; needed < SLOTS; needed = needed + 1) begin
        line_needed[needed] = needed[LINE_W-1:0] < lines[c];
      end
      leaves_in[c] = (state[c] == ST_LEAVES) && !cancel[c] && (&(line_ok[c] | ~line_needed));
      scan_ready[c] = (state[c] == ST_LEAVES) && !cancel[c] && !scan_sent[c] &&
          ((lines[c] == {LINE_W{1'b0}}) || line_ok[c][0]);
      if (scan_ready[c]) begin
        scan_pick = 1'b1;
        scan_pick_ctx = c[AW_CTX_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= 1'b0;
      for (c = 0; c < CTX; c = c + 1) begin
        state[c]   <= ST_IDLE;
        bursts[c]  <= {BURSTS_W{1'b0}};
        line_ok[c] <= {SLOTS{1'b0}};
      end
      reads_open  <= {CTX{1'b0}};
      early_err   <= {CTX{1'b0}};
      scan_sent   <= {CTX{1'b0}};
      urgent      <= {CTX{1'b0}};
      q_first     <= {CTX{1'b0}};
      query_bit   <= {CTX{1'b0}};
      tree        <= {CTX{1'b0}};
      header_err  <= {CTX{1'b0}};
      header_fail <= {CTX{1'b0}};
    end else begin
      scan_valid <= scan_pick;
      for (c = 0; c < CTX; c = c + 1) begin

        // burst count
        bursts[c] <= bursts[c] +
            {{(BURSTS_W - 1) {1'b0}}, load_request && (pick_ctx == c[AW_CTX_W-1:0])} -
            {{(BURSTS_W - 1) {1'b0}}, h2_valid && h2_last && (h2_ctx == c[AW_CTX_W-1:0])};

        // extent reads
        if (start_valid && (start_ctx == c[AW_CTX_W-1:0])) begin
          reads_open[c] <= !start_len_zero;
        end else if (load_request && (pick_ctx == c[AW_CTX_W-1:0]) && burst_final[c]) begin
          reads_open[c] <= 1'b0;
        end

        if (start_valid && (start_ctx == c[AW_CTX_W-1:0])) begin
          state[c]     <= start_len_zero ? ST_DONE : ST_HEADER;
          urgent[c]    <= start_urgent;
          q_first[c]   <= start_q_first;
          tree[c]      <= start_tree;
          early_err[c] <= 1'b0;
          line_ok[c]   <= {SLOTS{1'b0}};
          scan_sent[c] <= 1'b0;
        end else if (cancel[c] && (state[c] != ST_DONE) && (state[c] != ST_IDLE) &&
                     (state[c] != ST_HEADER) && (state[c] != ST_ROWS)) begin
          state[c] <= ST_FAIL;
        end else begin
          if (h2_live && (h2_ctx == c[AW_CTX_W-1:0]) && h2_leaf && !h2_err) begin
            line_ok[c][h2_slot] <= 1'b1;
          end
          if (h2_early_err && (h2_ctx == c[AW_CTX_W-1:0])) begin
            early_err[c] <= 1'b1;
          end
          if (scan_pick && (scan_pick_ctx == c[AW_CTX_W-1:0])) begin
            scan_sent[c] <= 1'b1;
          end
          if ((h2_header_error || h2_leaf_bad) && (h2_ctx == c[AW_CTX_W-1:0])) begin
            state[c] <= ST_FAIL;
          end else if (h2_live && h2_header && h2_tree && (h2_ctx == c[AW_CTX_W-1:0])) begin
            state[c]       <= ST_ROWS;
            header_err[c]  <= h2_err;
            header_fail[c] <= !h2_ok;
            query_bit[c]   <= h2_summary[query_group[c]];
          end else if (h2_header_good && (h2_ctx == c[AW_CTX_W-1:0])) begin
            state[c]     <= cancel[c] ? ST_FAIL : ST_LEAVES;
            query_bit[c] <= h2_summary[query_group[c]];
          end else if (h2_rows_good && (h2_ctx == c[AW_CTX_W-1:0])) begin
            state[c] <= cancel[c] ? ST_FAIL : ST_LEAVES;
          end else if (leaves_in[c] && scan_sent[c]) begin
            state[c] <= scan_done[c] ? ST_DONE : ST_SCAN;
          end else if ((state[c] == ST_SCAN) && scan_done[c]) begin
            state[c] <= ST_DONE;
          end
        end
      end
    end
  end

  // ---- Context datapath ----
  always @(posedge clk) begin
    if (scan_pick) begin
      scan_ctx    <= scan_pick_ctx;
      scan_leaves <= leaves[scan_pick_ctx];
      scan_qbit   <= query_bit[scan_pick_ctx];
    end
    for (c = 0; c < CTX; c = c + 1) begin
      if (start_valid && (start_ctx == c[AW_CTX_W-1:0])) begin
        base[c] <= start_addr;
        base_high_next[c] <= start_addr[AW_ADDR_W-1:AW_BOUNDARY_SHIFT] + 1'b1;
        query_group[c] <= start_qp[AW_PAGE_W-1:GROUP_SHIFT];
        query_mask[c] <= {AW_LEAF_W{1'b1}} >> ({GROUP_SHIFT{1'b1}} - start_qp[GROUP_SHIFT-1:0]);
        leaves[c] <= {LEAVES_W{1'b0}};
        lines[c] <= {LINE_W{1'b0}};
        next_line[c] <= {LINE_W{1'b0}};
        tree_limit[c] <= start_tree_limit;
        final_line[c] <= {{(LINE_W + AW_MASK_LINE_SHIFT - AW_PAGE_W) {1'b0}},
                          start_qp[AW_PAGE_W-1:AW_MASK_LINE_SHIFT]} +
            (start_tree ? AW_MD_TREE_LEAF_LINE[LINE_W-1:0] : AW_MD_LEAF_LINE[LINE_W-1:0]);
      end else begin
        if (h2_header_good && (h2_ctx == c[AW_CTX_W-1:0])) begin
          leaves[c] <= h2_leaves;
          lines[c]  <= h2_lines;
        end
        if (load_request && (pick_ctx == c[AW_CTX_W-1:0])) begin
          next_line[c] <= burst_after[c][LINE_W-1:0];
        end
        if (h2_early_err && (h2_ctx == c[AW_CTX_W-1:0]) &&
            (!early_err[c] || (h2_slot < early_slot[c]))) begin
          early_slot[c] <= h2_slot;
        end
      end
    end
  end

endmodule
