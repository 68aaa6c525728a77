// ============================================================================
// aw_smax.v : online softmax and exp2 lanes
// ============================================================================

module aw_smax #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    qk_sc_wr_en,
    qk_sc_wr_bank,
    qk_sc_wr_addr,
    qk_sc_wr_data,
    qk_page_valid,
    smax_page_ready,
    qk_page_bank,
    qk_page_skip,
    qk_page_slot,
    qk_page_ctx,
    qk_page_first,
    qk_page_last,
    qk_page_count,
    qk_page_vscale,
    qk_page_max,
    qk_page_tree_rows,
    qk_page_j0,
    qk_page_block_only,
    sched_ctx_err,
    smax_bank_free,
    smax_bank_free_id,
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
    smax_p_l
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"
  `include "aw_arith.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire qk_sc_wr_en;
  input wire [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank;
  input wire [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  input wire [AW_ROW_FP_W-1:0] qk_sc_wr_data;
  input wire qk_page_valid;
  output wire smax_page_ready;
  input wire [AW_SCORE_BANK_W-1:0] qk_page_bank;
  input wire qk_page_skip;
  input wire [AW_SLOT_W-1:0] qk_page_slot;
  input wire [AW_CTX_W-1:0] qk_page_ctx;
  input wire qk_page_first;
  input wire qk_page_last;
  input wire [AW_COUNT_W-1:0] qk_page_count;
  input wire [AW_FP_W-1:0] qk_page_vscale;
  input wire [AW_ROW_FP_W-1:0] qk_page_max;
  input wire [AW_TREE_ROWS_W-1:0] qk_page_tree_rows;
  input wire [AW_TREE_J0_W-1:0] qk_page_j0;
  input wire qk_page_block_only;
  input wire [AW_CTX_NUM-1:0] sched_ctx_err;
  output wire smax_bank_free;
  output wire [AW_SCORE_BANK_W-1:0] smax_bank_free_id;
  output wire smax_pg_valid;
  input wire pv_pg_ready;
  output wire smax_pg_skip;
  output wire [AW_SLOT_W-1:0] smax_pg_slot;
  output wire [AW_CTX_W-1:0] smax_pg_ctx;
  output wire smax_pg_first;
  output wire smax_pg_last;
  output wire [AW_COUNT_W-1:0] smax_pg_count;
  output wire [AW_ROW_FP_W-1:0] smax_pg_alpha;
  output wire [AW_ROW_FP_W-1:0] smax_pg_m;
  output wire smax_p_valid;
  input wire pv_p_ready;
  output wire [AW_ROW_BF_W-1:0] smax_p_data;
  output wire [AW_ROWS-1:0] smax_p_visible;
  output wire [AW_TOKEN_W-1:0] smax_p_token;
  output wire [AW_ROW_FP_W-1:0] smax_p_l;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam I8 = (VARIANT != AW_VARIANT_B16);
  localparam LANES = 4;
  localparam LANE_W = 2;
  localparam PHASES = AW_ROWS / LANES;
  localparam PHASE_W = AW_ROW_W - LANE_W;
  localparam BANK_CODES = 1 << AW_SCORE_BANK_W;
  localparam OUT_DEPTH = 8;
  localparam OUT_COUNT_W = 4;
  localparam OUT_W = AW_ROW_BF_W + AW_ROWS + AW_TOKEN_W;
  localparam NODE_W = AW_TREE_J0_W + 1;
  localparam [AW_TOKEN_W-1:0] LAST_TOKEN = {AW_TOKEN_W{1'b1}};
  localparam [PHASE_W-1:0] LAST_PHASE = {PHASE_W{1'b1}};

  // Stage of each step, counted from the issue of a phase
  localparam ST_WORD = 1;
  localparam ST_SELECT = ST_WORD + 1;
  localparam ST_DIFF = ST_SELECT + 1;
  localparam ST_POWER = ST_DIFF + AW_LAT_FADD_SPLIT + AW_LAT_EXP2;
  localparam ST_RECIP = ST_POWER + AW_LAT_FMUL_SPLIT + 1;
  localparam ST_WEIGHT = I8 ? ST_RECIP : ST_POWER + 1;
  localparam ST_TERM = I8 ? ST_RECIP + AW_LAT_FMUL_SPLIT : ST_WEIGHT;
  localparam ST_MERGE = ST_TERM + AW_LAT_FADD_SPLIT;
  localparam ST_RESCALE = ST_MERGE - AW_LAT_FMUL_SPLIT;
  localparam ST_LNEW = ST_MERGE + AW_LAT_FADD_SPLIT;
  localparam RECIP_WAIT = AW_LAT_RECIP_SPLIT + 1;

  // Issue states
  localparam IS_W = 2;
  localparam [IS_W-1:0] IS_IDLE = 2'd0;
  localparam [IS_W-1:0] IS_HEADER = 2'd1;
  localparam [IS_W-1:0] IS_TOKEN = 2'd2;

  // Tag fields
  localparam TAG_VALID = 0;
  localparam TAG_HEADER = 1;
  localparam TAG_BANK = 2;
  localparam TAG_PHASE = TAG_BANK + AW_SCORE_BANK_W;
  localparam TAG_TOKEN = TAG_PHASE + PHASE_W;
  localparam TAG_W = TAG_TOKEN + AW_TOKEN_W;

  // ==========================================================================
  // Score banks
  // ==========================================================================
  reg  [           IS_W-1:0] is_state_q;
  reg  [        PHASE_W-1:0] phase_q;
  reg  [     AW_TOKEN_W-1:0] token_q;
  reg  [AW_SCORE_BANK_W-1:0] cur_bank_q;
  wire                       read_now;
  wire [          TAG_W-1:0] tag_s0;
  reg  [          TAG_W-1:0] tag_q      [         1:ST_LNEW];
  wire [      AW_DATA_W-1:0] ram_rdata  [0:AW_SCORE_BANKS-1];
  wire [      AW_DATA_W-1:0] bank_rdata [    0:BANK_CODES-1];

  genvar bank;
  generate
    for (bank = 0; bank < AW_SCORE_BANKS; bank = bank + 1) begin : g_bank
      wire write = qk_sc_wr_en & (qk_sc_wr_bank == bank);
      wire read = read_now & (cur_bank_q == bank);

      aw_lib_ram_sp #(
          .WIDTH(AW_ROW_FP_W),
          .DEPTH(AW_PAGE_TOKENS)
      ) u_ram (
          .clk  (clk),
          .en   (write | read),
          .we   (write),
          .addr (write ? qk_sc_wr_addr : token_q),
          .wdata(qk_sc_wr_data),
          .rdata(ram_rdata[bank])
      );
    end
  endgenerate

  // ==========================================================================
  // Page fields and running state
  // ==========================================================================
  reg alive_q;
  reg hdr_busy_q;
  reg hdr_done_q;
  reg [AW_SCORE_BANK_W-1:0] hdr_bank_q;
  reg skip_free_q;
  reg [AW_SCORE_BANK_W-1:0] skip_bank_q;
  reg stream_q;
  reg l_ready_q;
  reg [OUT_COUNT_W-1:0] inflight_q;
  reg [RECIP_WAIT:0] recip_wait_q;

  // One set per score bank
  reg [AW_SLOT_W-1:0] info_slot_q[0:AW_SCORE_BANKS-1];
  reg [AW_CTX_W-1:0] info_ctx_q[0:AW_SCORE_BANKS-1];
  reg info_first_q[0:AW_SCORE_BANKS-1];
  reg info_last_q[0:AW_SCORE_BANKS-1];
  reg [AW_COUNT_W-1:0] info_count_q[0:AW_SCORE_BANKS-1];
  reg [AW_FP_W-1:0] info_vscale_q[0:AW_SCORE_BANKS-1];
  reg [AW_ROW_FP_W-1:0] info_m_q[0:AW_SCORE_BANKS-1];
  reg [AW_ROW_FP_W-1:0] info_alpha_q[0:AW_SCORE_BANKS-1];
  reg [AW_ROWS-1:0] info_same_q[0:AW_SCORE_BANKS-1];
  reg info_skip_q[0:AW_SCORE_BANKS-1];
  reg [AW_TREE_ROWS_W-1:0] info_rows_q[0:AW_SCORE_BANKS-1];
  reg [AW_TREE_J0_W-1:0] info_j0_q[0:AW_SCORE_BANKS-1];
  reg info_block_only_q[0:AW_SCORE_BANKS-1];

  // Read views over every bank number
  wire [AW_SLOT_W-1:0] info_slot[0:BANK_CODES-1];
  wire [AW_CTX_W-1:0] info_ctx[0:BANK_CODES-1];
  wire info_first[0:BANK_CODES-1];
  wire info_last[0:BANK_CODES-1];
  wire [AW_COUNT_W-1:0] info_count[0:BANK_CODES-1];
  wire [AW_FP_W-1:0] info_vscale[0:BANK_CODES-1];
  wire [AW_ROW_FP_W-1:0] info_m[0:BANK_CODES-1];
  wire [AW_ROW_FP_W-1:0] info_alpha[0:BANK_CODES-1];
  wire [AW_ROWS-1:0] info_same[0:BANK_CODES-1];
  wire info_skip[0:BANK_CODES-1];
  wire [AW_TREE_ROWS_W-1:0] info_rows[0:BANK_CODES-1];
  wire [AW_TREE_J0_W-1:0] info_j0[0:BANK_CODES-1];
  wire info_block_only[0:BANK_CODES-1];

  // Bank numbers past the last bank read the last bank, because a read past
  // the end of an array is unknown to the equivalence checker and left open
  // to synthesis. No bank number goes there in use.
  genvar code;
  generate
    for (code = 0; code < BANK_CODES; code = code + 1) begin : g_bank_view
      localparam SOURCE = (code < AW_SCORE_BANKS) ? code : AW_SCORE_BANKS - 1;

      assign bank_rdata[code]      = ram_rdata[SOURCE];
      assign info_slot[code]       = info_slot_q[SOURCE];
      assign info_ctx[code]        = info_ctx_q[SOURCE];
      assign info_first[code]      = info_first_q[SOURCE];
      assign info_last[code]       = info_last_q[SOURCE];
      assign info_count[code]      = info_count_q[SOURCE];
      assign info_vscale[code]     = info_vscale_q[SOURCE];
      assign info_m[code]          = info_m_q[SOURCE];
      assign info_alpha[code]      = info_alpha_q[SOURCE];
      assign info_same[code]       = info_same_q[SOURCE];
      assign info_skip[code]       = info_skip_q[SOURCE];
      assign info_rows[code]       = info_rows_q[SOURCE];
      assign info_j0[code]         = info_j0_q[SOURCE];
      assign info_block_only[code] = info_block_only_q[SOURCE];
    end
  endgenerate

  // Per context
  reg [AW_ROW_FP_W-1:0] m_state_q[0:AW_CTX_NUM-1];
  reg [AW_ROW_FP_W-1:0] l_state_q[0:AW_CTX_NUM-1];

  reg [AW_ROW_FP_W-1:0] m_old_q;
  reg [AW_ROW_FP_W-1:0] page_max_q;
  reg [AW_ROW_FP_W-1:0] m_new_q;
  reg max_wait_q;
  reg same_wait_q;
  reg [AW_SCORE_BANK_W-1:0] max_bank_q;
  reg [AW_CTX_W-1:0] max_ctx_q;
  reg [AW_FP_W-1:0] vscale_q;
  reg [AW_ROW_FP_W-1:0] l_out_q;

  wire page_take = smax_page_ready & qk_page_valid;

  // A page that aw_qk skipped, or whose job is now in error, passes as a
  // bare header. Its bank is returned at once and no running state changes.
  wire page_skip = qk_page_skip | sched_ctx_err[qk_page_ctx];
  wire take_skip = page_take & page_skip;
  wire take_run = page_take & ~page_skip;

  // A subnormal V scale is read as a zero of its sign
  wire vscale_subnormal = ~|qk_page_vscale[AW_FP32_FRAC_W+:AW_FP32_EXP_W];
  wire [AW_FP_W-1:0] vscale_read = vscale_subnormal ?
      {qk_page_vscale[AW_FP_W-1], {(AW_FP_W - 1) {1'b0}}} : qk_page_vscale;
  wire [AW_ROW_FP_W-1:0] m_old = qk_page_first ? {AW_ROWS{AW_FP_NEG_INF}} : m_state_q[qk_page_ctx];
  wire [AW_ROW_FP_W-1:0] m_new;
  wire [AW_ROWS-1:0] m_same;

  assign smax_page_ready = alive_q & (is_state_q == IS_IDLE) & ~hdr_busy_q;

  // ---- New row maxima ----
  // The maxima are formed in the cycle after the take from registered
  // copies of the page fields, and registered again before they are stored
  // and compared with the old ones, because the maximum and its fan-out to
  // every bank and context do not fit one cycle. They are stored at the end
  // of the second cycle after the take, and the header selects them in the
  // third, so there is no cycle to spare.

  genvar row;
  generate
    for (row = 0; row < AW_ROWS; row = row + 1) begin : g_row_max
      wire [AW_FP_W-1:0] old_value = m_old_q[row*AW_FP_W+:AW_FP_W];
      wire [AW_FP_W-1:0] kept_value = m_new_q[row*AW_FP_W+:AW_FP_W];

      aw_fp_max u_max (
          .a     (old_value),
          .b     (page_max_q[row*AW_FP_W+:AW_FP_W]),
          .result(m_new[row*AW_FP_W+:AW_FP_W])
      );

      // A zero of either sign against a zero counts as unchanged
      assign m_same[row] = (kept_value == old_value) |
          (~|kept_value[AW_FP_W-2:AW_FP32_FRAC_W] & ~|old_value[AW_FP_W-2:AW_FP32_FRAC_W]);
    end
  endgenerate

  always @(posedge clk) begin
    if (page_take) begin
      info_slot_q[qk_page_bank]       <= qk_page_slot;
      info_ctx_q[qk_page_bank]        <= qk_page_ctx;
      info_first_q[qk_page_bank]      <= qk_page_first;
      info_last_q[qk_page_bank]       <= qk_page_last;
      info_count_q[qk_page_bank]      <= qk_page_count;
      info_vscale_q[qk_page_bank]     <= vscale_read;
      info_rows_q[qk_page_bank]       <= qk_page_tree_rows;
      info_j0_q[qk_page_bank]         <= qk_page_j0;
      info_block_only_q[qk_page_bank] <= qk_page_block_only;
    end
    if (take_run) begin
      m_old_q    <= m_old;
      page_max_q <= qk_page_max;
      max_bank_q <= qk_page_bank;
      max_ctx_q  <= qk_page_ctx;
      vscale_q   <= vscale_read;
    end
    if (max_wait_q) begin
      m_new_q <= m_new;
    end
    if (same_wait_q) begin
      info_same_q[max_bank_q] <= m_same;
      info_m_q[max_bank_q]    <= m_new_q;
      m_state_q[max_ctx_q]    <= m_new_q;
    end
  end

  // ---- V scale reciprocal ----
  wire [AW_FP_W-1:0] lane_recip;
  wire [AW_SCORE_BANK_W-1:0] recip_bank = tag_q[ST_RECIP][TAG_BANK+:AW_SCORE_BANK_W];

  generate
    if (I8) begin : g_recip
      wire [AW_FP_W-1:0] recip;
      reg  [AW_FP_W-1:0] info_recip_q[0:AW_SCORE_BANKS-1];
      wire [AW_FP_W-1:0] info_recip  [    0:BANK_CODES-1];
      genvar recip_code;

      aw_fp_recip #(
          .SPLIT(1)
      ) u_recip (
          .clk   (clk),
          .x     (vscale_q),
          .result(recip)
      );

      always @(posedge clk) begin
        if (recip_wait_q[RECIP_WAIT]) begin
          info_recip_q[cur_bank_q] <= recip;
        end
      end

      for (recip_code = 0; recip_code < BANK_CODES; recip_code = recip_code + 1) begin : g_view
        localparam SOURCE = (recip_code < AW_SCORE_BANKS) ? recip_code : AW_SCORE_BANKS - 1;

        assign info_recip[recip_code] = info_recip_q[SOURCE];
      end

      assign lane_recip = info_recip[recip_bank];
    end else begin : g_no_recip
      assign lane_recip = AW_FP_ONE;
      wire unused_vscale = ^{vscale_q, recip_wait_q[RECIP_WAIT], recip_bank};
    end
  endgenerate

  // ==========================================================================
  // Issue
  // ==========================================================================
  wire [OUT_COUNT_W-1:0] out_count;
  wire credit = (inflight_q + out_count) < OUT_DEPTH;
  wire token_start = (is_state_q == IS_TOKEN) & (phase_q == {PHASE_W{1'b0}});
  wire advance = (is_state_q == IS_HEADER) | ((is_state_q == IS_TOKEN) & (~token_start | credit));
  wire phase_end = advance & (phase_q == LAST_PHASE);

  assign read_now = token_start & credit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q      <= 1'b0;
      is_state_q   <= IS_IDLE;
      phase_q      <= {PHASE_W{1'b0}};
      token_q      <= {AW_TOKEN_W{1'b0}};
      cur_bank_q   <= {AW_SCORE_BANK_W{1'b0}};
      recip_wait_q <= {(RECIP_WAIT + 1) {1'b0}};
      max_wait_q   <= 1'b0;
      same_wait_q  <= 1'b0;
    end else begin
      alive_q      <= 1'b1;
      max_wait_q   <= take_run;
      same_wait_q  <= max_wait_q;
      recip_wait_q <= {recip_wait_q[RECIP_WAIT-1:0], take_run};
      if (advance) begin
        phase_q <= phase_q + 1'b1;
      end
      case (is_state_q)
        IS_IDLE: begin
          if (take_run) begin
            cur_bank_q <= qk_page_bank;
            is_state_q <= IS_HEADER;
          end
        end
        IS_HEADER: begin
          if (phase_end) begin
            token_q    <= {AW_TOKEN_W{1'b0}};
            is_state_q <= IS_TOKEN;
          end
        end
        default: begin
          if (phase_end) begin
            token_q <= token_q + 1'b1;
            if (token_q == LAST_TOKEN) begin
              is_state_q <= IS_IDLE;
            end
          end
        end
      endcase
    end
  end

  // ---- Tag pipeline ----
  integer stage;

  assign tag_s0[TAG_VALID] = advance;
  assign tag_s0[TAG_HEADER] = (is_state_q == IS_HEADER);
  assign tag_s0[TAG_BANK+:AW_SCORE_BANK_W] = cur_bank_q;
  assign tag_s0[TAG_PHASE+:PHASE_W] = phase_q;
  assign tag_s0[TAG_TOKEN+:AW_TOKEN_W] = token_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= ST_LNEW; stage = stage + 1) begin
        tag_q[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      tag_q[1] <= tag_s0;
      for (stage = 2; stage <= ST_LNEW; stage = stage + 1) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // ---- Token visibility ----
  // A row sees a token below count when t + j0 is a node of the block that
  // its row word sets, or lies before the block on a page that the mask
  // selects. The vector rides beside the tags up to the weight stage.
  wire [AW_TREE_J0_W-1:0] issue_j0 = info_j0[cur_bank_q];
  wire [NODE_W-1:0] issue_node = {{(NODE_W - AW_TOKEN_W) {1'b0}}, token_q} +
      {issue_j0[AW_TREE_J0_W-1], issue_j0};
  wire issue_in_block = ~issue_node[NODE_W-1];
  wire issue_below_count = {1'b0, token_q} < info_count[cur_bank_q];
  wire issue_before_seen = ~info_block_only[cur_bank_q];
  wire [AW_TREE_ROWS_W-1:0] issue_rows = info_rows[cur_bank_q];
  wire [AW_ROWS-1:0] issue_visible;
  reg [AW_ROWS-1:0] visible_q[1:ST_WEIGHT];

  generate
    for (row = 0; row < AW_ROWS; row = row + 1) begin : g_visible
      wire [AW_TREE_ROW_WORD_W-1:0] word = issue_rows[row*AW_TREE_ROW_WORD_W+:AW_TREE_ROW_WORD_W];

      assign issue_visible[row] = issue_below_count &
          (issue_in_block ? word[issue_node[AW_TREE_NODE_W-1:0]] : issue_before_seen);
    end
  endgenerate

  always @(posedge clk) begin
    visible_q[1] <= issue_visible;
    for (stage = 2; stage <= ST_WEIGHT; stage = stage + 1) begin
      visible_q[stage] <= visible_q[stage-1];
    end
  end

  // ---- Bank return ----
  wire [TAG_W-1:0] word_tag = tag_q[ST_WORD];
  wire word_read = word_tag[TAG_VALID] & ~word_tag[TAG_HEADER] & (word_tag[TAG_PHASE+:PHASE_W] == {PHASE_W{1'b0}});

  // A skipped bank is returned in the cycle after its take. No bank of a
  // computed page can be returned then, because its last read comes before
  // the issue goes idle.
  wire last_read = word_read & (word_tag[TAG_TOKEN+:AW_TOKEN_W] == LAST_TOKEN);

  assign smax_bank_free    = last_read | skip_free_q;
  assign smax_bank_free_id = skip_free_q ? skip_bank_q : word_tag[TAG_BANK+:AW_SCORE_BANK_W];

  reg [AW_ROW_FP_W-1:0] word_q;

  always @(posedge clk) begin
    if (word_read) begin
      word_q <= bank_rdata[word_tag[TAG_BANK+:AW_SCORE_BANK_W]];
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================
  // Lane k serves row 4 x phase + k.
  wire [TAG_W-1:0] select_tag = tag_q[ST_SELECT];
  wire [TAG_W-1:0] power_tag = tag_q[ST_POWER];
  wire [TAG_W-1:0] weight_tag = tag_q[ST_WEIGHT];
  wire [TAG_W-1:0] term_tag = tag_q[ST_TERM];
  wire [TAG_W-1:0] lnew_tag = tag_q[ST_LNEW];

  wire [AW_ROW_FP_W-1:0] diff_source = select_tag[TAG_HEADER] ? m_old_q : word_q;
  wire [AW_ROW_FP_W-1:0] diff_m = info_m[select_tag[TAG_BANK+:AW_SCORE_BANK_W]];
  wire [PHASE_W-1:0] diff_phase = select_tag[TAG_PHASE+:PHASE_W];

  wire [AW_SCORE_BANK_W-1:0] power_bank = power_tag[TAG_BANK+:AW_SCORE_BANK_W];
  wire [PHASE_W-1:0] power_phase = power_tag[TAG_PHASE+:PHASE_W];
  wire [PHASE_W-1:0] term_phase = term_tag[TAG_PHASE+:PHASE_W];

  // ---- Lane operands a stage ahead ----
  // The bank, context and phase selects over the 512-bit page fields take
  // a cycle of their own before the adders and multipliers. The fields of a
  // bank stay stable for far longer than one cycle after its last token.
  // The rescale starts ahead of the page sum by the difference of the
  // multiplier and adder latencies, so that both reach the merge together.
  wire [AW_SCORE_BANK_W-1:0] early_rescale_bank = tag_q[ST_RESCALE-1][TAG_BANK+:AW_SCORE_BANK_W];
  wire [PHASE_W-1:0] early_rescale_phase = tag_q[ST_RESCALE-1][TAG_PHASE+:PHASE_W];
  wire [AW_ROW_FP_W-1:0] early_alpha = info_alpha[early_rescale_bank];
  wire [AW_ROW_FP_W-1:0] early_l_old = l_state_q[info_ctx[early_rescale_bank]];
  wire early_rescale_first = info_first[early_rescale_bank];
  wire [AW_SCORE_BANK_W-1:0] early_term_bank = tag_q[ST_TERM-1][TAG_BANK+:AW_SCORE_BANK_W];
  wire [AW_TOKEN_W-1:0] early_term_token = tag_q[ST_TERM-1][TAG_TOKEN+:AW_TOKEN_W];
  wire [PHASE_W-1:0] early_term_phase = tag_q[ST_TERM-1][TAG_PHASE+:PHASE_W];
  wire [TAG_W-1:0] early_term_tag = tag_q[ST_TERM-1];
  wire [TAG_W-1:0] last_term_tag = tag_q[ST_TERM+AW_LAT_FADD_SPLIT-1];

  // A term that follows the last one of its row by exactly the adder latency
  // takes that sum from the adder output, one cycle before it is stored.
  wire early_term_follows = (early_term_token != {AW_TOKEN_W{1'b0}}) &
      early_term_tag[TAG_VALID] & ~early_term_tag[TAG_HEADER] &
      last_term_tag[TAG_VALID] & ~last_term_tag[TAG_HEADER] &
      (last_term_tag[TAG_PHASE+:PHASE_W] == early_term_phase);
  wire [AW_SCORE_BANK_W-1:0] early_power_bank = tag_q[ST_POWER-1][TAG_BANK+:AW_SCORE_BANK_W];
  wire [PHASE_W-1:0] early_power_phase = tag_q[ST_POWER-1][TAG_PHASE+:PHASE_W];
  wire [AW_ROWS-1:0] early_power_visible = visible_q[ST_POWER-1];

  reg [LANES*AW_FP_W-1:0] merge_alpha_q;
  reg [LANES*AW_FP_W-1:0] merge_l_old_q;
  reg term_direct_q;
  reg [AW_FP_W-1:0] lane_vscale_q;
  reg [LANES-1:0] power_hide_q;

  integer early_lane;
  always @(posedge clk) begin
    for (early_lane = 0; early_lane < LANES; early_lane = early_lane + 1) begin
      merge_alpha_q[early_lane*AW_FP_W+:AW_FP_W] <=
          early_rescale_first ? {AW_FP_W{1'b0}} :
          early_alpha[(early_rescale_phase*LANES+early_lane)*AW_FP_W+:AW_FP_W];
      merge_l_old_q[early_lane*AW_FP_W+:AW_FP_W] <=
          early_rescale_first ? {AW_FP_W{1'b0}} :
          early_l_old[(early_rescale_phase*LANES+early_lane)*AW_FP_W+:AW_FP_W];
      power_hide_q[early_lane] <= ~early_power_visible[early_power_phase*LANES+early_lane];
    end
    term_direct_q <= ~|info_vscale[early_term_bank][AW_FP_W-2:AW_FP32_FRAC_W];
    lane_vscale_q <= info_vscale[early_power_bank];
  end

  wire [LANES*AW_FP_W-1:0] lane_power;
  wire [LANES*AW_BF_W-1:0] lane_weight;
  wire [LANES*AW_FP_W-1:0] lane_l_new;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [AW_FP_W-1:0] diff_a = diff_source[{diff_phase, lane[LANE_W-1:0]}*AW_FP_W+:AW_FP_W];
      wire [AW_FP_W-1:0] diff_b = diff_m[{diff_phase, lane[LANE_W-1:0]}*AW_FP_W+:AW_FP_W];
      reg  [AW_FP_W-1:0] diff_a_q;
      reg  [AW_FP_W-1:0] diff_b_q;
      reg  [ PHASES-1:0] acc_pick_q;
      reg                acc_bypass_q;

      // The page-sum operand is picked by one-hot flops of each lane, because
      // a decode of the phase in front of the adder does not fit the cycle.
      always @(posedge clk) begin
        diff_a_q <= diff_a;
        diff_b_q <= diff_b;
        acc_pick_q <= ((early_term_token == {AW_TOKEN_W{1'b0}}) | early_term_follows) ?
            {PHASES{1'b0}} : {{(PHASES - 1) {1'b0}}, 1'b1} << early_term_phase;
        acc_bypass_q <= early_term_follows;
      end

      aw_smax_lane #(
          .VARIANT(VARIANT)
      ) u_lane (
          .clk        (clk),
          .diff_a     (diff_a_q),
          .diff_b     (diff_b_q),
          .mask       (power_hide_q[lane]),
          .vscale     (lane_vscale_q),
          .recip      (lane_recip),
          .direct     (term_direct_q),
          .acc_valid  (term_tag[TAG_VALID] & ~term_tag[TAG_HEADER]),
          .acc_phase  (term_phase),
          .acc_pick   (acc_pick_q),
          .acc_bypass (acc_bypass_q),
          .merge_alpha(merge_alpha_q[lane*AW_FP_W+:AW_FP_W]),
          .merge_l_old(merge_l_old_q[lane*AW_FP_W+:AW_FP_W]),
          .power      (lane_power[lane*AW_FP_W+:AW_FP_W]),
          .weight     (lane_weight[lane*AW_BF_W+:AW_BF_W]),
          .l_new      (lane_l_new[lane*AW_FP_W+:AW_FP_W])
      );
    end
  endgenerate

  // ---- Rescale factors ----
  // alpha is exactly 1 where the maximum did not rise, including a first
  // page whose maximum stays at negative infinity.
  integer index;
  always @(posedge clk) begin
    if (power_tag[TAG_VALID] & power_tag[TAG_HEADER]) begin
      for (index = 0; index < LANES; index = index + 1) begin
        info_alpha_q[power_bank][(power_phase*LANES+index)*AW_FP_W+:AW_FP_W] <=
            info_same[power_bank][power_phase*LANES+index] ? AW_FP_ONE :
            lane_power[index*AW_FP_W+:AW_FP_W];
      end
    end
  end

  // ---- Row sums ----
  wire lnew_write = lnew_tag[TAG_VALID] & ~lnew_tag[TAG_HEADER] &
      (lnew_tag[TAG_TOKEN+:AW_TOKEN_W] == LAST_TOKEN);
  wire [AW_CTX_W-1:0] lnew_ctx = info_ctx[lnew_tag[TAG_BANK+:AW_SCORE_BANK_W]];
  wire [PHASE_W-1:0] lnew_phase = lnew_tag[TAG_PHASE+:PHASE_W];

  always @(posedge clk) begin
    if (lnew_write) begin
      for (index = 0; index < LANES; index = index + 1) begin
        l_state_q[lnew_ctx][(lnew_phase*LANES+index)*AW_FP_W+:AW_FP_W] <=
            lane_l_new[index*AW_FP_W+:AW_FP_W];
        l_out_q[(lnew_phase*LANES+index)*AW_FP_W+:AW_FP_W] <= lane_l_new[index*AW_FP_W+:AW_FP_W];
      end
    end
  end

  // ==========================================================================
  // Weight stream
  // ==========================================================================
  reg [(PHASES-1)*LANES*AW_BF_W-1:0] gather_q;
  wire weight_valid = weight_tag[TAG_VALID] & ~weight_tag[TAG_HEADER];
  wire weight_push = weight_valid & (weight_tag[TAG_PHASE+:PHASE_W] == LAST_PHASE);
  wire [PHASE_W-1:0] weight_phase = weight_tag[TAG_PHASE+:PHASE_W];

  always @(posedge clk) begin
    if (weight_valid & ~weight_push) begin
      gather_q[weight_phase*LANES*AW_BF_W+:LANES*AW_BF_W] <= lane_weight;
    end
  end

  wire                  out_push_ready;
  wire                  out_valid;
  wire [     OUT_W-1:0] out_data;
  wire [AW_TOKEN_W-1:0] out_token = out_data[AW_ROW_BF_W+AW_ROWS+:AW_TOKEN_W];
  wire                  out_last = out_token == LAST_TOKEN;
  wire                  p_take = smax_p_valid & pv_p_ready;
  wire                  pg_take = smax_pg_valid & pv_pg_ready;

  // Credits taken at issue keep the FIFO from filling, so the push never
  // waits and the lanes need no stall.
  aw_lib_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(weight_push),
      .push_ready(out_push_ready),
      .push_data ({weight_tag[TAG_TOKEN+:AW_TOKEN_W], visible_q[ST_WEIGHT], lane_weight, gather_q}),
      .pop_valid (out_valid),
      .pop_ready (p_take),
      .pop_data  (out_data),
      .count     (out_count)
  );

  wire unused_push_ready = out_push_ready;

  // ==========================================================================
  // Header and stream order
  // ==========================================================================
  wire alpha_done = power_tag[TAG_VALID] & power_tag[TAG_HEADER] & (power_phase == LAST_PHASE);
  integer skip_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_busy_q  <= 1'b0;
      hdr_done_q  <= 1'b0;
      hdr_bank_q  <= {AW_SCORE_BANK_W{1'b0}};
      skip_free_q <= 1'b0;
      skip_bank_q <= {AW_SCORE_BANK_W{1'b0}};
      stream_q    <= 1'b0;
      l_ready_q   <= 1'b0;
      inflight_q  <= {OUT_COUNT_W{1'b0}};
      for (skip_index = 0; skip_index < AW_SCORE_BANKS; skip_index = skip_index + 1) begin
        info_skip_q[skip_index] <= 1'b0;
      end
    end else begin
      inflight_q <= inflight_q + {{(OUT_COUNT_W - 1) {1'b0}}, read_now} -
          {{(OUT_COUNT_W - 1) {1'b0}}, weight_push};
      skip_free_q <= take_skip;
      if (take_skip) begin
        skip_bank_q <= qk_page_bank;
      end
      if (page_take) begin
        hdr_busy_q <= 1'b1;
        hdr_bank_q <= qk_page_bank;
        info_skip_q[qk_page_bank] <= page_skip;
      end
      if (alpha_done | take_skip) begin
        hdr_done_q <= 1'b1;
      end
      if (pg_take) begin
        hdr_busy_q <= 1'b0;
        hdr_done_q <= 1'b0;
        stream_q   <= ~info_skip[hdr_bank_q];
      end
      if (lnew_write & (lnew_phase == LAST_PHASE)) begin
        l_ready_q <= 1'b1;
      end
      if (p_take & out_last) begin
        stream_q  <= 1'b0;
        l_ready_q <= 1'b0;
      end
    end
  end

  assign smax_pg_valid  = hdr_done_q & ~stream_q;
  assign smax_pg_skip   = info_skip[hdr_bank_q];
  assign smax_pg_slot   = info_slot[hdr_bank_q];
  assign smax_pg_ctx    = info_ctx[hdr_bank_q];
  assign smax_pg_first  = info_first[hdr_bank_q];
  assign smax_pg_last   = info_last[hdr_bank_q];
  assign smax_pg_count  = info_count[hdr_bank_q];
  assign smax_pg_alpha  = info_alpha[hdr_bank_q];
  assign smax_pg_m      = info_m[hdr_bank_q];

  // The sums change while earlier tokens wait, so they are shown only with
  // token 63 to keep the payload stable.
  assign smax_p_valid   = out_valid & stream_q & (~out_last | l_ready_q);
  assign smax_p_data    = out_data[AW_ROW_BF_W-1:0];
  assign smax_p_visible = out_data[AW_ROW_BF_W+:AW_ROWS];
  assign smax_p_token   = out_token;
  assign smax_p_l       = out_last ? l_out_q : {AW_ROW_FP_W{1'b0}};

endmodule
