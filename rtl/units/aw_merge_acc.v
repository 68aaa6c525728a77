// ============================================================================
// aw_merge_acc.v : merge row and beat pipelines, accumulators
// ============================================================================

module aw_merge_acc (
    clk,
    rst_n,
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
    acc_done_ctx,
    merge_out_valid,
    out_merge_ready,
    merge_out_ctx,
    merge_out_row,
    merge_out_chunk,
    merge_out_data,
    merge_out_last,
    merge_out_m,
    merge_out_l
);

  `include "aw_params.vh"
  `include "aw_arith.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_cmd_valid;
  output wire acc_cmd_ready;
  input wire ctl_cmd_end;
  input wire ctl_cmd_ok;
  input wire [AW_CTX_W-1:0] ctl_cmd_ctx;
  input wire [AW_MERGE_BUF_W-1:0] ctl_cmd_buf;
  input wire [AW_ROW_FP_W-1:0] ctl_cmd_lse;
  output wire acc_buf_rd_en;
  output wire [AW_MERGE_BUF_W-1:0] acc_buf_rd_buf;
  output wire [AW_MERGE_BUF_ADDR_W-1:0] acc_buf_rd_addr;
  input wire [AW_DATA_W-1:0] ctl_buf_rd_data;
  input wire [AW_MERGE_BUFS-1:0] ctl_buf_computing;
  output wire acc_buf_release;
  output wire [AW_MERGE_BUF_W-1:0] acc_buf_release_buf;
  output wire acc_done;
  output wire [AW_CTX_W-1:0] acc_done_ctx;
  output wire merge_out_valid;
  input wire out_merge_ready;
  output wire [AW_CTX_W-1:0] merge_out_ctx;
  output wire [AW_ROW_W-1:0] merge_out_row;
  output wire [AW_CHUNK_W-1:0] merge_out_chunk;
  output wire [AW_ACC_W-1:0] merge_out_data;
  output wire merge_out_last;
  output wire [AW_ROW_FP_W-1:0] merge_out_m;
  output wire [AW_ROW_FP_W-1:0] merge_out_l;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam LANES = AW_ACC_W / AW_FP_W;
  localparam BEAT_W = AW_MERGE_BUF_ADDR_W;
  localparam BANK_ADDR_W = AW_MERGE_ACC_ADDR_W;
  localparam SET_W = AW_ROW_W + 1;
  localparam SETS = 2 * AW_ROWS;
  localparam HELD_W = 2;
  localparam FIFO_ADDR_W = $clog2(AW_MERGE_OUT_FIFO);
  localparam ROOM_W = FIFO_ADDR_W + 2;
  localparam FIFO_SLICES = 2;
  localparam FIFO_SLICE_W = AW_ACC_W / FIFO_SLICES;
  localparam [BEAT_W-1:0] BEAT_LAST = AW_MERGE_WORDS[BEAT_W-1:0] - 1'b1;
  localparam [AW_ROW_W-1:0] ROW_LAST = AW_ROWS[AW_ROW_W-1:0] - 1'b1;
  localparam [ROOM_W-1:0] FIFO_DEPTH = AW_MERGE_OUT_FIFO;

  // Row stages, counted from the issue of a row
  localparam RS_CLASS = AW_LAT_FMUL_SPLIT;
  localparam RS_DIFF = RS_CLASS + 1;
  localparam RS_POWER = RS_DIFF + AW_LAT_FADD_SPLIT;
  localparam RS_PARAM = RS_POWER + AW_LAT_EXP2;
  localparam RS_SUM = RS_PARAM + AW_LAT_FMUL_SPLIT;
  localparam RS_L = RS_SUM + AW_LAT_FADD_SPLIT;

  // Beat and stream stages, counted from the issue of a read
  localparam BS_DATA = AW_MERGE_ACC_RD_LAT;
  localparam BS_RELEASE = BS_DATA + 1;
  localparam BS_ADD = BS_DATA + AW_LAT_FMUL_SPLIT;
  localparam BS_WRITE = BS_ADD + AW_LAT_FADD_SPLIT;

  // Row tag fields
  localparam RT_VALID = 0;
  localparam RT_PARITY = 1;
  localparam RT_ROW = 2;
  localparam RT_FINITE = RT_ROW + AW_ROW_W;
  localparam RT_SKIP = RT_FINITE + 1;
  localparam RT_FRESH = RT_SKIP + 1;
  localparam RT_SAME = RT_FRESH + 1;
  localparam RT_W = RT_SAME + 1;

  // Beat tag fields
  localparam BT_VALID = 0;
  localparam BT_SKIP = 1;
  localparam BT_LAST = 2;
  localparam BT_PARITY = 3;
  localparam BT_BEAT = 4;
  localparam BT_BUF = BT_BEAT + BEAT_W;
  localparam BT_W = BT_BUF + AW_MERGE_BUF_W;

  // Fill of an accumulator word read
  localparam FILL_W = 2;
  localparam [FILL_W-1:0] FILL_DATA = 2'd0;
  localparam [FILL_W-1:0] FILL_ZERO = 2'd1;
  localparam [FILL_W-1:0] FILL_NAN = 2'd2;

  // Job states
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_RUN = 2'd0;
  localparam [ST_W-1:0] ST_END = 2'd1;
  localparam [ST_W-1:0] ST_STREAM = 2'd2;

  // ---- Read latency check ----
  // The buffer beat and the accumulator word meet in the multipliers, so
  // both reads must take the same number of cycles. Any other pairing
  // instantiates a module that does not exist and elaboration stops.
  generate
    if (AW_MERGE_BUF_RD_LAT != AW_MERGE_ACC_RD_LAT) begin : g_bad_latency
      aw_merge_acc_read_latencies_differ u_bad_latency ();
    end
  endgenerate

  // ==========================================================================
  // Command channel and job state
  // ==========================================================================
  reg alive_q;
  reg [ST_W-1:0] state_q;
  reg end_ok_q;
  reg [AW_CTX_W-1:0] ctx_q;
  reg [HELD_W-1:0] held_q;
  reg head_q;
  reg take_q;
  reg [AW_MERGE_BUF_W-1:0] part_buf_q[0:1];
  reg [BEAT_W-1:0] beat_q;
  reg row_busy_q;
  reg drop_release_q;
  reg [AW_MERGE_BUF_W-1:0] drop_buf_q;
  wire beat_issue;
  wire pipes_busy;
  wire stream_end;

  // The next partial is taken once the head partial has issued its first
  // beat, so at most two are held, only the last one taken can be waiting
  // for its first beat, and the row issue is always idle at a take.
  wire head_started = (beat_q != {BEAT_W{1'b0}});
  wire room = (held_q == {HELD_W{1'b0}}) || ((held_q == 2'd1) && head_started);

  // The port opens on the first edge after reset
  assign acc_cmd_ready = alive_q && (state_q == ST_RUN) && (ctl_cmd_end || room);

  wire cmd_fire = ctl_cmd_valid && acc_cmd_ready;
  wire take_part = cmd_fire && !ctl_cmd_end;
  wire take_end = cmd_fire && ctl_cmd_end;

  // ---- Drop at a failed end ----
  // The end of a failed job drops a partial whose first beat is still to
  // come. Its buffer is released unread when it is COMPUTING, and is left
  // to the control part otherwise. The release waits for a cycle without
  // the release of a read buffer.
  wire waiting = (held_q == 2'd2) || ((held_q == 2'd1) && !head_started && !beat_issue);
  wire drop = take_end && !ctl_cmd_ok && waiting;
  wire [AW_MERGE_BUF_W-1:0] waiting_buf = part_buf_q[~take_q];

  assign acc_done = (state_q == ST_END) && (held_q == {HELD_W{1'b0}}) && !row_busy_q &&
      !pipes_busy && !drop_release_q;
  assign acc_done_ctx = ctx_q;

  // Row state returns to its start values after a job
  wire row_clear = (acc_done && !end_ok_q) || stream_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q  <= 1'b0;
      state_q  <= ST_RUN;
      end_ok_q <= 1'b0;
      ctx_q    <= {AW_CTX_W{1'b0}};
    end else begin
      alive_q <= 1'b1;
      if (cmd_fire) begin
        ctx_q <= ctl_cmd_ctx;
      end
      case (state_q)
        ST_RUN: begin
          if (take_end) begin
            end_ok_q <= ctl_cmd_ok;
            state_q  <= ST_END;
          end
        end
        ST_END: begin
          if (acc_done) begin
            state_q <= end_ok_q ? ST_STREAM : ST_RUN;
          end
        end
        ST_STREAM: begin
          if (stream_end) begin
            state_q <= ST_RUN;
          end
        end
        default: state_q <= ST_RUN;
      endcase
    end
  end

  // ==========================================================================
  // Row pipeline
  // ==========================================================================
  reg [AW_ROW_W-1:0] row_q;
  reg row_parity_q;
  reg [AW_ROW_FP_W-1:0] lse_q;
  reg [RT_W-1:0] row_tag_q[1:RS_L];
  wire [RT_W-1:0] row_tag_r0;

  always @(posedge clk) begin
    if (take_part) begin
      lse_q <= ctl_cmd_lse;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_busy_q   <= 1'b0;
      row_q        <= {AW_ROW_W{1'b0}};
      row_parity_q <= 1'b0;
    end else if (take_part) begin
      row_busy_q   <= 1'b1;
      row_q        <= {AW_ROW_W{1'b0}};
      row_parity_q <= take_q;
    end else if (row_busy_q) begin
      row_q <= row_q + 1'b1;
      if (row_q == ROW_LAST) begin
        row_busy_q <= 1'b0;
      end
    end
  end

  assign row_tag_r0[RT_VALID] = row_busy_q;
  assign row_tag_r0[RT_PARITY] = row_parity_q;
  assign row_tag_r0[RT_ROW+:AW_ROW_W] = row_q;
  assign row_tag_r0[RT_W-1:RT_FINITE] = {(RT_W - RT_FINITE) {1'b0}};

  // ---- Running row state ----
  reg [AW_ROW_FP_W-1:0] m_q;
  reg [AW_ROW_FP_W-1:0] l_q;
  reg [AW_ROWS-1:0] nan_q;

  // ---- R0: y = L x log2(e) ----
  wire [AW_FP_W-1:0] y_r5;

  aw_fp_mul #(
      .SPLIT(1)
  ) u_log2e (
      .clk    (clk),
      .a      (lse_q[row_q*AW_FP_W+:AW_FP_W]),
      .b      (AW_FP_LOG2E),
      .product(y_r5)
  );

  // ---- R4: M of the row ----
  // M is selected a cycle ahead, because the row select and the maximum do
  // not fit one cycle. Only this row's own R6 writes it after R0.
  wire [AW_ROW_W-1:0] select_row = row_tag_q[RS_CLASS-1][RT_ROW+:AW_ROW_W];
  reg  [ AW_FP_W-1:0] m_r5;

  always @(posedge clk) begin
    m_r5 <= m_q[select_row*AW_FP_W+:AW_FP_W];
  end

  // ---- R5: classify, new maximum ----
  wire [RT_FINITE-1:0] class_tag = row_tag_q[RS_CLASS][RT_FINITE-1:0];
  wire [  AW_FP_W-1:0] m_new_r5;

  aw_fp_max u_max (
      .a     (m_r5),
      .b     (y_r5),
      .result(m_new_r5)
  );

  wire y_finite = ~&y_r5[AW_FP32_FRAC_W+:AW_FP32_EXP_W];
  wire y_neg_inf = (y_r5 == AW_FP32_NEG_INF);
  wire m_empty = (m_r5 == AW_FP32_NEG_INF);

  reg [AW_FP_W-1:0] y_r6;
  reg [AW_FP_W-1:0] m_r6;
  reg [AW_FP_W-1:0] m_new_r6;

  always @(posedge clk) begin
    y_r6     <= y_r5;
    m_r6     <= m_r5;
    m_new_r6 <= m_new_r5;
  end

  // ---- R6: maximum unchanged ----
  // The compare follows the maximum a cycle later, because both do not fit
  // one cycle behind the row select. A zero of either sign against a zero
  // counts as unchanged.
  wire m_same = (m_new_r6 == m_r6) ||
      (~|m_new_r6[AW_FP_W-2:AW_FP32_FRAC_W] && ~|m_r6[AW_FP_W-2:AW_FP32_FRAC_W]);

  // ---- Row tags ----
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= RS_L; stage = stage + 1) begin
        row_tag_q[stage] <= {RT_W{1'b0}};
      end
    end else begin
      row_tag_q[1] <= row_tag_r0;
      for (stage = 2; stage <= RS_L; stage = stage + 1) begin
        if (stage == RS_DIFF) begin
          row_tag_q[stage] <= {1'b0, m_empty, y_neg_inf, y_finite, class_tag};
        end else if (stage == RS_DIFF + 1) begin
          row_tag_q[stage] <= {m_same, row_tag_q[stage-1][RT_SAME-1:0]};
        end else begin
          row_tag_q[stage] <= row_tag_q[stage-1];
        end
      end
    end
  end

  // ---- R6: store M', mark NaN, differences ----
  wire [RT_W-1:0] diff_tag = row_tag_q[RS_DIFF];
  wire [AW_ROW_W-1:0] diff_row = diff_tag[RT_ROW+:AW_ROW_W];
  wire diff_finite = diff_tag[RT_VALID] && diff_tag[RT_FINITE];
  wire diff_nan = diff_tag[RT_VALID] && !diff_tag[RT_FINITE] && !diff_tag[RT_SKIP];
  wire [AW_FP_W-1:0] m_new_neg = {~m_new_r6[AW_FP_W-1], m_new_r6[AW_FP_W-2:0]};
  wire [AW_FP_W-1:0] alpha_arg_r10;
  wire [AW_FP_W-1:0] weight_arg_r10;

  aw_fp_add #(
      .SPLIT(1)
  ) u_alpha_arg (
      .clk(clk),
      .a  (m_r6),
      .b  (m_new_neg),
      .sum(alpha_arg_r10)
  );

  aw_fp_add #(
      .SPLIT(1)
  ) u_weight_arg (
      .clk(clk),
      .a  (y_r6),
      .b  (m_new_neg),
      .sum(weight_arg_r10)
  );

  // ---- R10: exp2 ----
  wire [AW_FP_W-1:0] alpha_power_r18;
  wire [AW_FP_W-1:0] weight_r18;

  aw_fp_exp2 u_alpha_exp2 (
      .clk   (clk),
      .x     (alpha_arg_r10),
      .result(alpha_power_r18)
  );

  aw_fp_exp2 u_weight_exp2 (
      .clk   (clk),
      .x     (weight_arg_r10),
      .result(weight_r18)
  );

  // ---- R18: parameter set, alpha x l ----
  reg [AW_FP_W-1:0] set_alpha_q[0:SETS-1];
  reg [AW_FP_W-1:0] set_weight_q[0:SETS-1];
  reg [SETS-1:0] set_skip_q;
  reg [SETS-1:0] set_fresh_q;
  reg [SETS-1:0] set_ready_q;

  wire [RT_W-1:0] param_tag = row_tag_q[RS_PARAM];
  wire [AW_ROW_W-1:0] param_row = param_tag[RT_ROW+:AW_ROW_W];
  wire [SET_W-1:0] param_set = {param_tag[RT_PARITY], param_row};
  wire [AW_FP_W-1:0] alpha_r18 = param_tag[RT_SAME] ? AW_FP_ONE : alpha_power_r18;
  wire [AW_FP_W-1:0] l_scaled_r23;

  always @(posedge clk) begin
    if (param_tag[RT_VALID]) begin
      set_alpha_q[param_set]  <= alpha_r18;
      set_weight_q[param_set] <= weight_r18;
      set_skip_q[param_set]   <= param_tag[RT_SKIP];
      set_fresh_q[param_set]  <= param_tag[RT_FRESH];
    end
  end

  // A set is emptied when its next partial is taken, which is only after
  // every beat of its previous partial has been issued.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_ready_q <= {SETS{1'b0}};
    end else begin
      if (take_part) begin
        set_ready_q[take_q*AW_ROWS+:AW_ROWS] <= {AW_ROWS{1'b0}};
      end
      if (param_tag[RT_VALID]) begin
        set_ready_q[param_set] <= 1'b1;
      end
    end
  end

  aw_fp_mul #(
      .SPLIT(1)
  ) u_l_scale (
      .clk    (clk),
      .a      (alpha_r18),
      .b      (l_q[param_row*AW_FP_W+:AW_FP_W]),
      .product(l_scaled_r23)
  );

  // ---- R23: + w ----
  // w is read back from the parameter set, which no later partial
  // overwrites before this row has passed.
  wire [RT_W-1:0] sum_tag = row_tag_q[RS_SUM];
  wire [SET_W-1:0] sum_set = {sum_tag[RT_PARITY], sum_tag[RT_ROW+:AW_ROW_W]};
  wire [AW_FP_W-1:0] l_new_r27;

  aw_fp_add #(
      .SPLIT(1)
  ) u_l_sum (
      .clk(clk),
      .a  (l_scaled_r23),
      .b  (set_weight_q[sum_set]),
      .sum(l_new_r27)
  );

  // ---- R6 and R27: row state writes ----
  wire [RT_W-1:0] l_tag = row_tag_q[RS_L];
  wire [AW_ROW_W-1:0] l_row = l_tag[RT_ROW+:AW_ROW_W];
  wire l_write = l_tag[RT_VALID] && l_tag[RT_FINITE];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_q   <= {AW_ROWS{AW_FP32_NEG_INF}};
      l_q   <= {AW_ROW_FP_W{1'b0}};
      nan_q <= {AW_ROWS{1'b0}};
    end else if (row_clear) begin
      m_q   <= {AW_ROWS{AW_FP32_NEG_INF}};
      l_q   <= {AW_ROW_FP_W{1'b0}};
      nan_q <= {AW_ROWS{1'b0}};
    end else begin
      if (diff_finite) begin
        m_q[diff_row*AW_FP_W+:AW_FP_W] <= m_new_r6;
      end
      if (diff_nan) begin
        nan_q[diff_row] <= 1'b1;
      end
      if (l_write) begin
        l_q[l_row*AW_FP_W+:AW_FP_W] <= l_new_r27;
      end
    end
  end

  // ==========================================================================
  // Beat pipeline
  // ==========================================================================
  reg [BT_W-1:0] beat_tag_q[1:BS_WRITE];
  wire [BT_W-1:0] beat_tag_b0;

  wire [SET_W-1:0] issue_set = {head_q, beat_q[BEAT_W-1:AW_CHUNK_W]};
  wire [BT_W-1:0] write_tag = beat_tag_q[BS_WRITE];
  wire write_now = write_tag[BT_VALID] && !write_tag[BT_SKIP];
  wire write_bank = write_tag[BT_BEAT];

  wire head_buf_computing = ctl_buf_computing[part_buf_q[head_q]];

  // A row's flags are taken from R18 in the cycle they are stored, so the
  // first beat of a partial can issue at R18 of its row 0.
  wire param_here = param_tag[RT_VALID] && (param_set == issue_set);
  wire issue_ready = set_ready_q[issue_set] || param_here;
  wire issue_skip = param_here ? param_tag[RT_SKIP] : set_skip_q[issue_set];
  wire issue_fresh = param_here ? param_tag[RT_FRESH] : set_fresh_q[issue_set];

  // A beat waits while the write of an earlier beat holds its bank, which
  // happens only after a gap in the stream.
  assign beat_issue = (held_q != {HELD_W{1'b0}}) && head_buf_computing && issue_ready &&
      !(write_now && (write_bank == beat_q[0]));
  wire beat_read = beat_issue && !issue_fresh && !issue_skip;
  wire beat_end = beat_issue && (beat_q == BEAT_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q        <= {HELD_W{1'b0}};
      head_q        <= 1'b0;
      take_q        <= 1'b0;
      beat_q        <= {BEAT_W{1'b0}};
      part_buf_q[0] <= {AW_MERGE_BUF_W{1'b0}};
      part_buf_q[1] <= {AW_MERGE_BUF_W{1'b0}};
    end else begin
      held_q <= held_q + {{(HELD_W - 1) {1'b0}}, take_part} -
          {{(HELD_W - 1) {1'b0}}, beat_end} - {{(HELD_W - 1) {1'b0}}, drop};
      if (take_part) begin
        part_buf_q[take_q] <= ctl_cmd_buf;
      end
      if (take_part || drop) begin
        take_q <= ~take_q;
      end
      if (beat_issue) begin
        beat_q <= beat_q + 1'b1;
      end
      if (beat_end) begin
        head_q <= ~head_q;
      end
    end
  end

  assign beat_tag_b0[BT_VALID] = beat_issue;
  assign beat_tag_b0[BT_SKIP] = issue_skip;
  assign beat_tag_b0[BT_LAST] = (beat_q == BEAT_LAST);
  assign beat_tag_b0[BT_PARITY] = head_q;
  assign beat_tag_b0[BT_BEAT+:BEAT_W] = beat_q;
  assign beat_tag_b0[BT_BUF+:AW_MERGE_BUF_W] = part_buf_q[head_q];

  integer beat_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (beat_stage = 1; beat_stage <= BS_WRITE; beat_stage = beat_stage + 1) begin
        beat_tag_q[beat_stage] <= {BT_W{1'b0}};
      end
    end else begin
      beat_tag_q[1] <= beat_tag_b0;
      for (beat_stage = 2; beat_stage <= BS_WRITE; beat_stage = beat_stage + 1) begin
        beat_tag_q[beat_stage] <= beat_tag_q[beat_stage-1];
      end
    end
  end

  assign acc_buf_rd_en   = beat_issue;
  assign acc_buf_rd_buf  = part_buf_q[head_q];
  assign acc_buf_rd_addr = beat_q;

  // ---- B3: buffer release ----
  wire [BT_W-1:0] release_tag = beat_tag_q[BS_RELEASE];
  wire read_release = release_tag[BT_VALID] && release_tag[BT_LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_release_q <= 1'b0;
      drop_buf_q     <= {AW_MERGE_BUF_W{1'b0}};
    end else if (drop && ctl_buf_computing[waiting_buf]) begin
      drop_release_q <= 1'b1;
      drop_buf_q     <= waiting_buf;
    end else if (!read_release) begin
      drop_release_q <= 1'b0;
    end
  end

  assign acc_buf_release = read_release || drop_release_q;
  assign acc_buf_release_buf = read_release ? release_tag[BT_BUF+:AW_MERGE_BUF_W] : drop_buf_q;

  // ---- Pipelines empty ----
  reg pipes_busy_r;
  integer busy_stage;

  always @(*) begin
    pipes_busy_r = 1'b0;
    for (busy_stage = 1; busy_stage <= RS_L; busy_stage = busy_stage + 1) begin
      pipes_busy_r = pipes_busy_r | row_tag_q[busy_stage][RT_VALID];
    end
    for (busy_stage = 1; busy_stage <= BS_WRITE; busy_stage = busy_stage + 1) begin
      pipes_busy_r = pipes_busy_r | beat_tag_q[busy_stage][BT_VALID];
    end
  end

  assign pipes_busy = pipes_busy_r;

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // Even words in bank 0, odd words in bank 1, word b at address b / 2. A
  // steady stream reads one bank while it writes the other, because a read
  // and its own write are an odd number of cycles apart.
  reg [BEAT_W:0] stream_word_q;
  wire stream_issue;
  wire [FILL_W-1:0] stream_fill;

  wire read_bank = stream_issue ? stream_word_q[0] : beat_q[0];
  wire [BANK_ADDR_W-1:0] read_addr = {
    1'b0, stream_issue ? stream_word_q[BEAT_W-1:1] : beat_q[BEAT_W-1:1]
  };
  wire [BANK_ADDR_W-1:0] write_addr = {1'b0, write_tag[BT_BEAT+1+:BEAT_W-1]};
  wire read_now = beat_read || stream_issue;
  wire [AW_ACC_W-1:0] sum_b11;
  wire [AW_ACC_W-1:0] bank_rdata[0:AW_MERGE_ACC_BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < AW_MERGE_ACC_BANKS; bank = bank + 1) begin : g_bank
      wire bank_write = write_now && (write_bank == bank);
      wire bank_read = read_now && (read_bank == bank);

      aw_lib_ram_sp #(
          .WIDTH(AW_ACC_W),
          .DEPTH(AW_MERGE_ACC_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_write ? write_addr : read_addr),
          .wdata(sum_b11),
          .rdata(bank_rdata[bank])
      );
    end
  endgenerate

  // ---- Read data ----
  // A word of a fresh row is read as +0. On the final stream a row marked
  // NaN or still empty is replaced by its output value.
  reg read_bank_q;
  reg [FILL_W-1:0] fill_q;
  reg [AW_ACC_W-1:0] word_q;

  always @(posedge clk) begin
    read_bank_q <= read_bank;
    fill_q <= stream_issue ? stream_fill : issue_fresh ? FILL_ZERO : FILL_DATA;
  end

  always @(posedge clk) begin
    case (fill_q)
      FILL_ZERO: word_q <= {AW_ACC_W{1'b0}};
      FILL_NAN:  word_q <= {LANES{AW_FP32_QNAN}};
      default:   word_q <= bank_rdata[read_bank_q];
    endcase
  end

  // ---- B1: row parameters ----
  wire [BT_W-1:0] operand_tag = beat_tag_q[1];
  wire [SET_W-1:0] operand_set = {
    operand_tag[BT_PARITY], operand_tag[BT_BEAT+AW_CHUNK_W+:AW_ROW_W]
  };
  reg [AW_FP_W-1:0] alpha_b2;
  reg [AW_FP_W-1:0] weight_b2;

  always @(posedge clk) begin
    alpha_b2  <= set_alpha_q[operand_set];
    weight_b2 <= set_weight_q[operand_set];
  end

  // ---- B2: 32 lanes of alpha x A + w x O ----
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [AW_FP_W-1:0] element = {ctl_buf_rd_data[lane*AW_BF_W+:AW_BF_W], {AW_BF_W{1'b0}}};
      wire [AW_FP_W-1:0] rescaled_b7;
      wire [AW_FP_W-1:0] weighted_b7;

      aw_fp_mul #(
          .SPLIT(1)
      ) u_rescale (
          .clk    (clk),
          .a      (alpha_b2),
          .b      (word_q[lane*AW_FP_W+:AW_FP_W]),
          .product(rescaled_b7)
      );

      aw_fp_mul #(
          .SPLIT(1)
      ) u_weight (
          .clk    (clk),
          .a      (element),
          .b      (weight_b2),
          .product(weighted_b7)
      );

      aw_fp_add #(
          .SPLIT(1)
      ) u_sum (
          .clk(clk),
          .a  (rescaled_b7),
          .b  (weighted_b7),
          .sum(sum_b11[lane*AW_FP_W+:AW_FP_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Final stream
  // ==========================================================================
  reg [BS_DATA:1] stream_valid_q;
  reg [BEAT_W-1:0] out_word_q;
  wire [FIFO_ADDR_W:0] fifo_count;
  wire out_fire = merge_out_valid && out_merge_ready;

  // A word is read only with room in the FIFO for it and every read ahead
  wire [ROOM_W-1:0] fifo_claim = {1'b0, fifo_count} + {{(ROOM_W - 1) {1'b0}}, stream_valid_q[1]} +
      {{(ROOM_W - 1) {1'b0}}, stream_valid_q[BS_DATA]};

  assign stream_issue = (state_q == ST_STREAM) && !stream_word_q[BEAT_W] && (fifo_claim < FIFO_DEPTH);
  assign stream_end = out_fire && (out_word_q == BEAT_LAST);

  wire [AW_ROW_W-1:0] stream_row = stream_word_q[BEAT_W-1:AW_CHUNK_W];

  assign stream_fill = nan_q[stream_row] ? FILL_NAN :
      (m_q[stream_row*AW_FP_W+:AW_FP_W] == AW_FP32_NEG_INF) ? FILL_ZERO : FILL_DATA;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_q <= {BS_DATA{1'b0}};
      stream_word_q  <= {(BEAT_W + 1) {1'b0}};
      out_word_q     <= {BEAT_W{1'b0}};
    end else begin
      stream_valid_q <= {stream_valid_q[BS_DATA-1:1], stream_issue};
      if (acc_done) begin
        stream_word_q <= {(BEAT_W + 1) {1'b0}};
        out_word_q    <= {BEAT_W{1'b0}};
      end else begin
        if (stream_issue) begin
          stream_word_q <= stream_word_q + 1'b1;
        end
        if (out_fire) begin
          out_word_q <= out_word_q + 1'b1;
        end
      end
    end
  end

  // ---- Output FIFO ----
  // Two slices that push and pop together, because synthesis builds no
  // single flop memory over 4,096 bits. Slice 0 gives valid and count.
  // verilator lint_off UNUSEDSIGNAL
  // The claim check keeps the FIFO from filling, so push_ready is not read
  wire [FIFO_SLICES-1:0] slice_valid;
  wire [FIFO_SLICES-1:0] slice_push_ready;
  wire [FIFO_ADDR_W:0] slice_count[0:FIFO_SLICES-1];
  // verilator lint_on UNUSEDSIGNAL

  genvar slice;
  generate
    for (slice = 0; slice < FIFO_SLICES; slice = slice + 1) begin : g_slice
      aw_lib_fifo #(
          .WIDTH(FIFO_SLICE_W),
          .DEPTH(AW_MERGE_OUT_FIFO)
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(stream_valid_q[BS_DATA]),
          .push_ready(slice_push_ready[slice]),
          .push_data (word_q[slice*FIFO_SLICE_W+:FIFO_SLICE_W]),
          .pop_valid (slice_valid[slice]),
          .pop_ready (out_fire),
          .pop_data  (merge_out_data[slice*FIFO_SLICE_W+:FIFO_SLICE_W]),
          .count     (slice_count[slice])
      );
    end
  endgenerate

  assign fifo_count = slice_count[0];

  // ---- Outputs ----
  // Row state holds still until the last word is taken
  genvar row;
  generate
    for (row = 0; row < AW_ROWS; row = row + 1) begin : g_row_out
      assign merge_out_m[row*AW_FP_W+:AW_FP_W] = nan_q[row] ? AW_FP32_QNAN : m_q[row*AW_FP_W+:AW_FP_W];
      assign merge_out_l[row*AW_FP_W+:AW_FP_W] = nan_q[row] ? AW_FP_ONE : l_q[row*AW_FP_W+:AW_FP_W];
    end
  endgenerate

  assign merge_out_valid = slice_valid[0];
  assign merge_out_ctx   = ctx_q;
  assign merge_out_row   = out_word_q[BEAT_W-1:AW_CHUNK_W];
  assign merge_out_chunk = out_word_q[AW_CHUNK_W-1:0];
  assign merge_out_last  = (out_word_q == BEAT_LAST);

endmodule
