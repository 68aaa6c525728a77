// ============================================================================
// aw_pv_merge.v : page sum snapshot and accumulator merge
// ============================================================================

module aw_pv_merge (
    clk,
    rst_n,
    merge_free,
    capture_valid,
    capture_start,
    capture_done,
    capture_chunk,
    capture_data,
    page_ctx,
    page_first,
    page_last,
    page_alpha,
    page_m,
    page_l,
    pv_acc_en,
    pv_acc_we,
    pv_acc_addr,
    pv_acc_wdata,
    sched_acc_rdata,
    pv_out_valid,
    out_pv_ready,
    pv_out_ctx,
    pv_out_row,
    pv_out_chunk,
    pv_out_data,
    pv_out_last,
    pv_out_m,
    pv_out_l
);

  `include "aw_params.vh"
  `include "aw_arith.vh"

  parameter ROWS = AW_ROWS;

  localparam LANES = 32;
  localparam CHUNK_W = 2;
  localparam WORDS = ROWS * AW_CHUNKS;
  localparam ROW_SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WORD_W = ROW_SEL_W + CHUNK_W;
  localparam ACC_WORD_W = AW_ACC_ADDR_W - AW_CTX_W;
  localparam [WORD_W:0] WORD_END = WORDS[WORD_W:0];
  localparam [WORD_W-1:0] WORD_LAST = WORDS[WORD_W-1:0] - 1'b1;
  localparam STATE_W = 2;
  localparam ROW_INFO_W = ROWS * AW_FP_W;
  localparam CAPTURE_W = ROWS * LANES * AW_FP_W;
  // Read issue to write-back: store read, operand register, multiply, add
  localparam MERGE_DEPTH = 1 + 1 + AW_LAT_FMUL_SPLIT + AW_LAT_FADD_SPLIT;

  input wire clk;
  input wire rst_n;
  output wire merge_free;
  input wire capture_valid;
  input wire capture_start;
  input wire capture_done;
  input wire [CHUNK_W-1:0] capture_chunk;
  input wire [CAPTURE_W-1:0] capture_data;
  input wire [AW_CTX_W-1:0] page_ctx;
  input wire page_first;
  input wire page_last;
  input wire [ROW_INFO_W-1:0] page_alpha;
  input wire [ROW_INFO_W-1:0] page_m;
  input wire [ROW_INFO_W-1:0] page_l;
  output wire pv_acc_en;
  output wire pv_acc_we;
  output wire [AW_ACC_ADDR_W-1:0] pv_acc_addr;
  output wire [AW_ACC_W-1:0] pv_acc_wdata;
  input wire [AW_ACC_W-1:0] sched_acc_rdata;
  output wire pv_out_valid;
  input wire out_pv_ready;
  output wire [AW_CTX_W-1:0] pv_out_ctx;
  output wire [AW_ROW_W-1:0] pv_out_row;
  output wire [CHUNK_W-1:0] pv_out_chunk;
  output wire [AW_ACC_W-1:0] pv_out_data;
  output wire pv_out_last;
  output wire [ROW_INFO_W-1:0] pv_out_m;
  output wire [ROW_INFO_W-1:0] pv_out_l;

  // ---- States ----
  localparam [STATE_W-1:0] ST_FREE = 2'd0;
  localparam [STATE_W-1:0] ST_MERGE = 2'd1;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd2;

  reg [STATE_W-1:0] state_q;

  // ==========================================================================
  // Page information
  // ==========================================================================
  reg [AW_CTX_W-1:0] info_ctx_q;
  reg info_first_q;
  reg info_last_q;
  reg [ROW_INFO_W-1:0] info_alpha_q;
  reg [ROW_INFO_W-1:0] info_m_q;
  reg [ROW_INFO_W-1:0] info_l_q;

  always @(posedge clk) begin
    if (capture_start) begin
      info_ctx_q   <= page_ctx;
      info_first_q <= page_first;
      info_last_q  <= page_last;
      info_alpha_q <= page_alpha;
      info_m_q     <= page_m;
      info_l_q     <= page_l;
    end
  end

  // ==========================================================================
  // Snapshot of the page sums
  // ==========================================================================
  // Flops, not a RAM, because a capture writes 16 words in one cycle. They
  // form one flat vector, because synthesis builds no memory over 4,096 bits.
  reg     [WORDS*AW_ACC_W-1:0] snap_q;
  reg     [      AW_ACC_W-1:0] word_q;
  wire    [        WORD_W-1:0] snap_rd_addr;
  wire    [        WORD_W-1:0] snap_rd_word;
  wire                         word_load;
  wire                         writeback;
  wire    [        WORD_W-1:0] writeback_word;
  wire    [      AW_ACC_W-1:0] merged;

  integer                      row;

  always @(posedge clk) begin
    if (capture_valid) begin
      for (row = 0; row < ROWS; row = row + 1) begin
        snap_q[{row[ROW_SEL_W-1:0], capture_chunk}*AW_ACC_W+:AW_ACC_W] <=
            capture_data[row*AW_ACC_W+:AW_ACC_W];
      end
    end
    if (writeback) begin
      snap_q[writeback_word*AW_ACC_W+:AW_ACC_W] <= merged;
    end
  end

  always @(posedge clk) begin
    if (word_load) begin
      word_q <= snap_q[snap_rd_word*AW_ACC_W+:AW_ACC_W];
    end
  end

  // ==========================================================================
  // Merge pass: O = alpha x O + page sum
  // ==========================================================================
  reg [WORD_W:0] read_count_q;
  wire read_issue = (state_q == ST_MERGE) && (read_count_q != WORD_END);

  reg [MERGE_DEPTH:1] tag_valid_q;
  reg [WORD_W-1:0] tag_word_q[1:MERGE_DEPTH];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= {MERGE_DEPTH{1'b0}};
    end else begin
      tag_valid_q <= {tag_valid_q[MERGE_DEPTH-1:1], read_issue};
    end
  end

  always @(posedge clk) begin
    tag_word_q[1] <= read_count_q[WORD_W-1:0];
    for (stage = 2; stage <= MERGE_DEPTH; stage = stage + 1) begin
      tag_word_q[stage] <= tag_word_q[stage-1];
    end
  end

  // ---- Operands ----
  reg [ AW_FP_W-1:0] alpha_s1_q;
  reg [ AW_FP_W-1:0] alpha_s2_q;
  reg [AW_ACC_W-1:0] old_s2_q;

  wire [ROW_SEL_W-1:0] alpha_row;

  always @(posedge clk) begin
    alpha_s1_q <= info_alpha_q[alpha_row*AW_FP_W+:AW_FP_W];
    alpha_s2_q <= alpha_s1_q;
    old_s2_q   <= sched_acc_rdata;
  end

  // ---- 32 lanes ----
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [AW_FP_W-1:0] scaled;

      aw_fp_mul #(
          .SPLIT(1)
      ) u_mul (
          .clk    (clk),
          .a      (alpha_s2_q),
          .b      (old_s2_q[lane*AW_FP_W+:AW_FP_W]),
          .product(scaled)
      );

      aw_fp_add #(
          .SPLIT(1)
      ) u_add (
          .clk(clk),
          .a  (scaled),
          .b  (word_q[lane*AW_FP_W+:AW_FP_W]),
          .sum(merged[lane*AW_FP_W+:AW_FP_W])
      );
    end
  endgenerate

  // The page sum is fetched one stage before the adder, when its word is
  // tagged at the multiplier output.
  localparam SUM_STAGE = 2 + AW_LAT_FMUL_SPLIT - 1;

  assign writeback      = tag_valid_q[MERGE_DEPTH];
  assign writeback_word = tag_word_q[MERGE_DEPTH];

  // ==========================================================================
  // Drain pass: to the accumulator store or to aw_out
  // ==========================================================================
  reg [WORD_W:0] drain_count_q;
  reg out_valid_q;
  reg [WORD_W-1:0] out_word_q;
  wire out_take = out_valid_q && (out_pv_ready || !info_last_q);
  wire drain_load = (state_q == ST_DRAIN) && (drain_count_q != WORD_END) && (!out_valid_q || out_take);

  assign snap_rd_addr = (state_q == ST_MERGE) ? tag_word_q[SUM_STAGE] : drain_count_q[WORD_W-1:0];
  assign word_load = (state_q == ST_MERGE) || drain_load;

  // ---- Reads kept in range ----
  // Where ROWS is not a power of two the word and row addresses can pass
  // the last entry, so they are held at it and no read returns an unknown.
  generate
    if (WORDS == (1 << WORD_W)) begin : g_exact_reads
      assign snap_rd_word = snap_rd_addr;
      assign alpha_row    = read_count_q[WORD_W-1:CHUNK_W];
    end else begin : g_held_reads
      localparam [ROW_SEL_W-1:0] ROW_LAST = ROWS[ROW_SEL_W-1:0] - 1'b1;

      wire [ROW_SEL_W-1:0] read_row = read_count_q[WORD_W-1:CHUNK_W];

      assign snap_rd_word = (snap_rd_addr > WORD_LAST) ? WORD_LAST : snap_rd_addr;
      assign alpha_row    = (read_row > ROW_LAST) ? ROW_LAST : read_row;
    end
  endgenerate

  always @(posedge clk) begin
    if (drain_load) begin
      out_word_q <= drain_count_q[WORD_W-1:0];
    end
  end

  // ==========================================================================
  // Control
  // ==========================================================================
  wire merge_end = writeback && (writeback_word == WORD_LAST);
  wire drain_end = out_take && (out_word_q == WORD_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= ST_FREE;
      read_count_q  <= {(WORD_W + 1) {1'b0}};
      drain_count_q <= {(WORD_W + 1) {1'b0}};
      out_valid_q   <= 1'b0;
    end else begin
      case (state_q)
        ST_FREE: begin
          read_count_q  <= {(WORD_W + 1) {1'b0}};
          drain_count_q <= {(WORD_W + 1) {1'b0}};
          if (capture_done) begin
            state_q <= info_first_q ? ST_DRAIN : ST_MERGE;
          end
        end
        ST_MERGE: begin
          if (read_issue) begin
            read_count_q <= read_count_q + 1'b1;
          end
          if (merge_end) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drain_load) begin
            drain_count_q <= drain_count_q + 1'b1;
          end
          if (drain_end) begin
            state_q <= ST_FREE;
          end
        end
        default: state_q <= ST_FREE;
      endcase

      if (drain_load) begin
        out_valid_q <= 1'b1;
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign merge_free = (state_q == ST_FREE);

  // ---- Word and row numbers at the full address width ----
  reg [ACC_WORD_W-1:0] acc_word;
  reg [  AW_ROW_W-1:0] out_row;

  always @(*) begin
    acc_word = {ACC_WORD_W{1'b0}};
    acc_word[WORD_W-1:0] = (state_q == ST_DRAIN) ? out_word_q : read_count_q[WORD_W-1:0];
    out_row = {AW_ROW_W{1'b0}};
    out_row[ROW_SEL_W-1:0] = out_word_q[WORD_W-1:CHUNK_W];
  end

  assign pv_acc_en = read_issue || (out_valid_q && !info_last_q);
  assign pv_acc_we = (state_q == ST_DRAIN);
  assign pv_acc_addr = {info_ctx_q, acc_word};
  assign pv_acc_wdata = word_q;

  assign pv_out_valid = out_valid_q && info_last_q;
  assign pv_out_ctx = info_ctx_q;
  assign pv_out_row = out_row;
  assign pv_out_chunk = out_word_q[CHUNK_W-1:0];
  assign pv_out_data = word_q;
  assign pv_out_last = (out_word_q == WORD_LAST);
  assign pv_out_m = info_m_q;
  assign pv_out_l = info_l_q;

endmodule
