// ============================================================================
// aw_pv.v : value array and accumulator merge
// ============================================================================

module aw_pv (
    clk,
    rst_n,
    smax_pg_valid,
    pv_pg_ready,
    smax_pg_skip,
    smax_pg_slot,
    smax_pg_ctx,
    smax_pg_first,
    smax_pg_last,
    smax_pg_count,
    smax_pg_alpha,
    smax_pg_m,
    smax_p_valid,
    pv_p_ready,
    smax_p_data,
    smax_p_visible,
    smax_p_token,
    smax_p_l,
    kvbuf_v_ready,
    kvbuf_v_err,
    sched_ctx_err,
    pv_buf_rd_en,
    pv_buf_rd_slot,
    pv_buf_rd_addr,
    kvbuf_v_rdata,
    pv_v_release,
    pv_v_release_slot,
    pv_v_release_part,
    pv_v_release_drop,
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
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Parameters ----
  // ROWS below AW_ROWS is for layout at a reduced size
  parameter VARIANT = 0;
  parameter ROWS = AW_ROWS;

  localparam ROW_INFO_W = ROWS * AW_FP_W;
  localparam WEIGHTS_W = ROWS * AW_BF_W;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire smax_pg_valid;
  output wire pv_pg_ready;
  input wire smax_pg_skip;
  input wire [AW_SLOT_W-1:0] smax_pg_slot;
  input wire [AW_CTX_W-1:0] smax_pg_ctx;
  input wire smax_pg_first;
  input wire smax_pg_last;
  input wire [AW_COUNT_W-1:0] smax_pg_count;
  input wire [ROW_INFO_W-1:0] smax_pg_alpha;
  input wire [ROW_INFO_W-1:0] smax_pg_m;
  input wire smax_p_valid;
  output wire pv_p_ready;
  input wire [WEIGHTS_W-1:0] smax_p_data;
  input wire [ROWS-1:0] smax_p_visible;
  input wire [AW_TOKEN_W-1:0] smax_p_token;
  input wire [ROW_INFO_W-1:0] smax_p_l;
  input wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_ready;
  input wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_err;
  input wire [AW_CTX_NUM-1:0] sched_ctx_err;
  output wire pv_buf_rd_en;
  output wire [AW_SLOT_W-1:0] pv_buf_rd_slot;
  output wire [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  input wire [AW_DATA_W-1:0] kvbuf_v_rdata;
  output wire pv_v_release;
  output wire [AW_SLOT_W-1:0] pv_v_release_slot;
  output wire [AW_PARTS-1:0] pv_v_release_part;
  output wire pv_v_release_drop;
  output wire pv_acc_en;
  output wire pv_acc_we;
  output wire [AW_ACC_ADDR_W-1:0] pv_acc_addr;
  output wire [AW_ACC_W-1:0] pv_acc_wdata;
  input wire [AW_ACC_W-1:0] sched_acc_rdata;
  output wire pv_out_valid;
  input wire out_pv_ready;
  output wire [AW_CTX_W-1:0] pv_out_ctx;
  output wire [AW_ROW_W-1:0] pv_out_row;
  output wire [AW_CHUNK_W-1:0] pv_out_chunk;
  output wire [AW_ACC_W-1:0] pv_out_data;
  output wire pv_out_last;
  output wire [ROW_INFO_W-1:0] pv_out_m;
  output wire [ROW_INFO_W-1:0] pv_out_l;

  `include "aw_arith.vh"

  localparam LANES = 32;
  localparam ACCUM_W = ROWS * LANES * AW_FP_W;
  localparam IS_I8 = (VARIANT != AW_VARIANT_B16);
  localparam ELEM_FORMAT = (VARIANT == AW_VARIANT_F8) ? AW_ELEM_E4M3 : AW_ELEM_INT8;
  localparam [AW_TOKEN_W-1:0] TOKEN_LAST = {AW_TOKEN_W{1'b1}};
  localparam [AW_TOKEN_W-1:0] TOKEN_PART_LAST = AW_QTR_TOKENS - 1;
  localparam [AW_PARTS-1:0] PART_V1 = 2'b10;
  localparam [AW_PARTS-1:0] PART_BOTH = 2'b11;

  // ==========================================================================
  // Page control
  // ==========================================================================
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_WAIT = 3'd1;
  localparam [ST_W-1:0] ST_RUN = 3'd2;
  localparam [ST_W-1:0] ST_DRAIN = 3'd3;
  localparam [ST_W-1:0] ST_FULL = 3'd4;
  localparam [ST_W-1:0] ST_SKIP = 3'd5;
  localparam [AW_CHUNK_W-1:0] FIRST_CHUNK = {AW_CHUNK_W{1'b0}};
  localparam [AW_CHUNK_W-1:0] LAST_CHUNK = {AW_CHUNK_W{1'b1}};
  localparam [AW_BF_W-1:0] BF16_NEG_ZERO = {1'b1, {(AW_BF_W - 1) {1'b0}}};

  reg  [      ST_W-1:0] state_q;
  reg  [AW_CHUNK_W-1:0] phase_q;
  reg  [AW_CHUNK_W-1:0] capture_count_q;
  wire                  merge_free;

  // ---- Page header ----
  reg  [ AW_SLOT_W-1:0] page_slot_q;
  reg  [  AW_CTX_W-1:0] page_ctx_q;
  reg                   page_first_q;
  reg                   page_last_q;
  reg  [AW_COUNT_W-1:0] page_count_q;
  reg  [ROW_INFO_W-1:0] page_alpha_q;
  reg  [ROW_INFO_W-1:0] page_m_q;
  reg  [ROW_INFO_W-1:0] page_l_q;
  reg                   page_bare_q;
  reg                   page_skip_q;

  reg                   open_q;
  wire                  header_take = smax_pg_valid && open_q && (state_q == ST_IDLE);

  always @(posedge clk) begin
    if (header_take) begin
      page_slot_q  <= smax_pg_slot;
      page_ctx_q   <= smax_pg_ctx;
      page_first_q <= smax_pg_first;
      page_last_q  <= smax_pg_last;
      page_count_q <= smax_pg_count;
      page_alpha_q <= smax_pg_alpha;
      page_m_q     <= smax_pg_skip ? {ROW_INFO_W{1'b0}} : smax_pg_m;
    end
  end

  // ---- V quarters of the page ----
  wire [AW_SLOT_W:0] v0_index = {page_slot_q, 1'b0};
  wire [AW_SLOT_W:0] v1_index = {page_slot_q, 1'b1};
  wire job_err = sched_ctx_err[page_ctx_q];
  wire v0_ready = kvbuf_v_ready[v0_index];
  wire v0_err = kvbuf_v_err[v0_index];
  wire v1_ready = kvbuf_v_ready[v1_index];
  wire v1_err = kvbuf_v_err[v1_index];

  // ---- Start and drop while waiting for V0 ----
  // A drop needs neither quarter closed. A FILLING quarter named in the drop
  // release is freed by aw_kvbuf when aw_fetch closes it.
  wire wait_drop = (state_q == ST_WAIT) && (page_bare_q || job_err || v0_err || v1_err);
  wire wait_start = (state_q == ST_WAIT) && v0_ready;

  // ---- Hold at token 32 ----
  // The V1 check is registered, so the weight handshake does not depend on
  // aw_kvbuf and aw_sched in the same cycle. V1 cannot gain its error flag
  // once COMPUTING, so the one-cycle delay never lets a read reach it.
  reg part_wait_q;
  reg part_ready_q;
  reg part_fail_q;
  wire part_hold = part_wait_q && !part_ready_q;
  wire part_drop = part_wait_q && part_fail_q;

  // ---- Token issue ----
  // A token starts only in phase 0 and takes the four phases in turn, so a
  // chunk always meets its own accumulator in the ring. A bare header (a
  // page that aw_smax skipped) brings no weights, so one masked token of its
  // own clears the ring.
  wire weight_take = smax_p_valid && (state_q == ST_RUN) && (phase_q == FIRST_CHUNK) && !part_hold;
  wire bare_take = (state_q == ST_SKIP) && (phase_q == FIRST_CHUNK);
  reg token_busy_q;
  reg [AW_TOKEN_W-1:0] token_q;
  reg [WEIGHTS_W-1:0] weight_q;
  reg [ROWS-1:0] visible_q;

  wire issue = (phase_q == FIRST_CHUNK) ? (weight_take || bare_take) : token_busy_q;
  wire [AW_TOKEN_W-1:0] issue_token = weight_take ? smax_p_token : bare_take ? TOKEN_LAST : token_q;
  wire token_end = issue && (phase_q == LAST_CHUNK) && (token_q == TOKEN_LAST);

  always @(posedge clk) begin
    if (weight_take) begin
      token_q   <= smax_p_token;
      weight_q  <= smax_p_data;
      visible_q <= smax_p_visible;
    end
    if (bare_take) begin
      token_q <= TOKEN_LAST;
    end
    if (header_take && smax_pg_skip) begin
      page_l_q <= {ROW_INFO_W{1'b0}};
    end
    if (weight_take && (smax_p_token == TOKEN_LAST)) begin
      page_l_q <= smax_p_l;
    end
  end

  // ---- V half reads ----
  // -I8 holds 64 dimensions in a beat, so odd chunks take the upper half of
  // the beat read for the even chunk before them.
  wire [AW_BUF_ADDR_W-1:0] read_addr_b16 = {issue_token, phase_q};
  wire [AW_BUF_ADDR_W-1:0] read_addr_i8 = {1'b0, issue_token, phase_q[1]};

  // A skipped page reads no V, and its products are those of masked tokens
  assign pv_buf_rd_en   = issue && !page_skip_q && (!IS_I8 || !phase_q[0]);
  assign pv_buf_rd_slot = page_slot_q;
  assign pv_buf_rd_addr = IS_I8 ? read_addr_i8 : read_addr_b16;

  // ---- Plain release points ----
  wire                  token_read_end = issue && !page_skip_q && (phase_q == LAST_CHUNK);
  wire                  release_v0 = token_read_end && (issue_token == TOKEN_PART_LAST);
  wire                  release_v1 = token_read_end && (issue_token == TOKEN_LAST);

  // ==========================================================================
  // Operand pipeline: issue, read, data, operand register
  // ==========================================================================
  wire                  issue_masked = ({1'b0, issue_token} >= page_count_q);

  reg                   valid_s1;
  reg                   valid_s2;
  reg                   valid_s3;
  reg                   valid_s4;
  reg  [AW_CHUNK_W-1:0] chunk_s1;
  reg  [AW_CHUNK_W-1:0] chunk_s2;
  reg  [AW_CHUNK_W-1:0] chunk_s3;
  reg  [AW_CHUNK_W-1:0] chunk_s4;
  reg                   first_s1;
  reg                   first_s2;
  reg                   first_s3;
  reg                   last_s1;
  reg                   last_s2;
  reg                   last_s3;
  reg                   last_s4;
  reg                   masked_s1;
  reg                   masked_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  always @(posedge clk) begin
    chunk_s1  <= phase_q;
    chunk_s2  <= chunk_s1;
    chunk_s3  <= chunk_s2;
    chunk_s4  <= chunk_s3;
    first_s1  <= (issue_token == {AW_TOKEN_W{1'b0}}) || page_skip_q;
    first_s2  <= first_s1;
    first_s3  <= first_s2 && valid_s2;
    last_s1   <= (issue_token == TOKEN_LAST);
    last_s2   <= last_s1;
    last_s3   <= last_s2;
    last_s4   <= last_s3;
    masked_s1 <= issue_masked || page_skip_q;
    masked_s2 <= masked_s1;
  end

  // ---- Weights aligned with the V data ----
  reg [WEIGHTS_W-1:0] weight_s2;
  reg [ROWS-1:0] visible_s2;

  always @(posedge clk) begin
    weight_s2  <= weight_q;
    visible_s2 <= visible_q;
  end

  // ---- V data to BF16 ----
  reg [AW_DATA_W/2-1:0] upper_q;
  wire [LANES*AW_BF_W-1:0] value_b16 = kvbuf_v_rdata;
  wire [LANES*AW_INT8_W-1:0] value_int8 = chunk_s2[0] ? upper_q : kvbuf_v_rdata[AW_DATA_W/2-1:0];
  wire [LANES*AW_BF_W-1:0] value_i8;

  integer row;
  genvar lane;

  always @(posedge clk) begin
    if (!chunk_s2[0]) begin
      upper_q <= kvbuf_v_rdata[AW_DATA_W-1:AW_DATA_W/2];
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_convert
      aw_fp_kv8_to_bf16 #(
          .FORMAT(ELEM_FORMAT)
      ) u_convert (
          .code  (value_int8[lane*AW_INT8_W+:AW_INT8_W]),
          .result(value_i8[lane*AW_BF_W+:AW_BF_W])
      );
    end
  endgenerate

  // ---- Operand register ----
  // Masked tokens multiply +0 by +0, because stale V may hold Inf or NaN.
  // Idle cycles multiply -0 by +0, and the -0 product leaves the sum alone.
  // The V of a token is shared by all rows, so a row that does not see it
  // has its products forced to +0 in the array instead.
  reg [    WEIGHTS_W-1:0] weight_s3;
  reg [LANES*AW_BF_W-1:0] value_s3;
  reg [         ROWS-1:0] hide_s3;

  always @(posedge clk) begin
    for (row = 0; row < ROWS; row = row + 1) begin
      weight_s3[row*AW_BF_W+:AW_BF_W] <= !valid_s2  ? BF16_NEG_ZERO :
                                         masked_s2 ? {AW_BF_W{1'b0}} :
                                                     weight_s2[row*AW_BF_W+:AW_BF_W];
    end
    hide_s3 <= (!valid_s2 || masked_s2) ? {ROWS{1'b0}} : ~visible_s2;
    value_s3 <= (!valid_s2 || masked_s2) ? {(LANES * AW_BF_W) {1'b0}} :
                IS_I8                    ? value_i8 :
                                           value_b16[LANES*AW_BF_W-1:0];
  end

  // ==========================================================================
  // Array
  // ==========================================================================
  wire [ACCUM_W-1:0] accum;

  aw_pv_array #(
      .ROWS(ROWS)
  ) u_array (
      .clk   (clk),
      .weight(weight_s3),
      .value (value_s3),
      .hide  (hide_s3),
      .clear (first_s3),
      .accum (accum)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  // The split multipliers of the array take two cycles, so the last chunk
  // enters the adders in stage 5. From the next cycle the adder outputs show
  // final sums, chunk phase_q - 1 in each cycle.
  // A skipped page goes to the merge only when it is the job's last, because
  // aw_out then waits for a final stream, which it drops.
  reg ring_final_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_final_q <= 1'b0;
    end else begin
      ring_final_q <= valid_s4 && last_s4 && (chunk_s4 == LAST_CHUNK);
    end
  end

  wire skip_sums = page_skip_q && !page_last_q;
  wire capture = (state_q == ST_FULL) && merge_free && !skip_sums;
  wire capture_start = capture && (capture_count_q == FIRST_CHUNK);
  wire capture_done = capture && (capture_count_q == LAST_CHUNK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q          <= 1'b0;
      state_q         <= ST_IDLE;
      phase_q         <= FIRST_CHUNK;
      capture_count_q <= FIRST_CHUNK;
      token_busy_q    <= 1'b0;
      page_bare_q     <= 1'b0;
      page_skip_q     <= 1'b0;
      part_wait_q     <= 1'b0;
      part_ready_q    <= 1'b0;
      part_fail_q     <= 1'b0;
    end else begin
      open_q  <= 1'b1;
      phase_q <= phase_q + 1'b1;

      if (phase_q == FIRST_CHUNK) begin
        token_busy_q <= weight_take || bare_take;
      end else if (phase_q == LAST_CHUNK) begin
        token_busy_q <= 1'b0;
      end

      // A dropped page reads no more V but still takes its weights
      if (header_take) begin
        page_bare_q <= smax_pg_skip;
      end
      if (wait_drop || part_drop) begin
        page_skip_q <= 1'b1;
      end else if (wait_start) begin
        page_skip_q <= 1'b0;
      end

      part_ready_q <= v1_ready && !v1_err && !job_err;
      part_fail_q  <= v1_err || job_err;
      if (release_v0) begin
        part_wait_q <= 1'b1;
      end else if (weight_take || part_drop) begin
        part_wait_q <= 1'b0;
      end

      if (capture) begin
        capture_count_q <= capture_count_q + 1'b1;
      end

      case (state_q)
        ST_IDLE:  if (header_take) state_q <= ST_WAIT;
        ST_WAIT:  if (wait_drop || wait_start) state_q <= page_bare_q ? ST_SKIP : ST_RUN;
        ST_RUN:   if (token_end) state_q <= ST_DRAIN;
        ST_SKIP:  if (token_end) state_q <= ST_DRAIN;
        ST_DRAIN: if (ring_final_q) state_q <= ST_FULL;
        ST_FULL:  if (capture_done || skip_sums) state_q <= ST_IDLE;
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // ---- V release ----
  // A plain release rides the read pipeline and leaves after the quarter's
  // last beat has returned. Drop releases take the same pipeline, so that no
  // two releases meet in one cycle.
  reg [AW_PARTS-1:0] release_part_s1;
  reg [AW_PARTS-1:0] release_part_s2;
  reg [AW_PARTS-1:0] release_part_q;
  reg                release_drop_s1;
  reg                release_drop_s2;
  reg                release_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_part_s1 <= {AW_PARTS{1'b0}};
      release_part_s2 <= {AW_PARTS{1'b0}};
      release_part_q  <= {AW_PARTS{1'b0}};
      release_drop_s1 <= 1'b0;
      release_drop_s2 <= 1'b0;
      release_drop_q  <= 1'b0;
    end else begin
      release_part_s1 <= wait_drop ? PART_BOTH : part_drop ? PART_V1 : {release_v1, release_v0};
      release_drop_s1 <= wait_drop || part_drop;
      release_part_s2 <= release_part_s1;
      release_drop_s2 <= release_drop_s1;
      release_part_q  <= release_part_s2;
      release_drop_q  <= release_drop_s2;
    end
  end

  assign pv_v_release      = |release_part_q;
  assign pv_v_release_slot = page_slot_q;
  assign pv_v_release_part = release_part_q;
  assign pv_v_release_drop = release_drop_q;

  assign pv_pg_ready       = open_q && (state_q == ST_IDLE);
  assign pv_p_ready        = (state_q == ST_RUN) && (phase_q == FIRST_CHUNK) && !part_hold;

  // ==========================================================================
  // Merge
  // ==========================================================================
  aw_pv_merge #(
      .ROWS(ROWS)
  ) u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_free     (merge_free),
      .capture_valid  (capture),
      .capture_start  (capture_start),
      .capture_done   (capture_done),
      .capture_chunk  (phase_q - 1'b1),
      .capture_data   (accum),
      .page_ctx       (page_ctx_q),
      .page_first     (page_first_q || page_skip_q),
      .page_last      (page_last_q),
      .page_alpha     (page_alpha_q),
      .page_m         (page_m_q),
      .page_l         (page_l_q),
      .pv_acc_en      (pv_acc_en),
      .pv_acc_we      (pv_acc_we),
      .pv_acc_addr    (pv_acc_addr),
      .pv_acc_wdata   (pv_acc_wdata),
      .sched_acc_rdata(sched_acc_rdata),
      .pv_out_valid   (pv_out_valid),
      .out_pv_ready   (out_pv_ready),
      .pv_out_ctx     (pv_out_ctx),
      .pv_out_row     (pv_out_row),
      .pv_out_chunk   (pv_out_chunk),
      .pv_out_data    (pv_out_data),
      .pv_out_last    (pv_out_last),
      .pv_out_m       (pv_out_m),
      .pv_out_l       (pv_out_l)
  );

endmodule
