// ============================================================================
// aw_qk.v : score array and adder trees
// ============================================================================

module aw_qk (
    clk,
    rst_n,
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
    sched_slot_vscale,
    kvbuf_k_ready,
    kvbuf_k_err,
    sched_ctx_err,
    mask_tree_valid,
    mask_tree_ctx,
    mask_tree_rows,
    qk_buf_rd_en,
    qk_buf_rd_slot,
    qk_buf_rd_addr,
    kvbuf_k_rdata,
    qk_k_release,
    qk_k_release_slot,
    qk_k_release_part,
    qk_k_release_drop,
    qk_q_rd_en,
    qk_q_rd_addr,
    sched_q_rd_gnt,
    sched_q_rd_valid,
    sched_q_rd_data,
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
    qk_page_tree_rows,
    qk_page_j0,
    qk_page_block_only,
    qk_page_max,
    smax_bank_free,
    smax_bank_free_id
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"
  `include "aw_arith.vh"

  // ---- Parameters ----
  // ROWS below AW_ROWS is for layout at a reduced size. The Q load still
  // reads every row of the Q store, and the rows past ROWS are dropped.
  parameter VARIANT = 0;
  parameter ROWS = AW_ROWS;

  localparam SCORES_W = ROWS * AW_FP_W;
  localparam TREE_ROWS_W = ROWS * AW_TREE_ROW_WORD_W;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire sched_slot_valid;
  output wire qk_slot_ready;
  input wire [AW_SLOT_W-1:0] sched_slot_id;
  input wire [AW_CTX_W-1:0] sched_slot_ctx;
  input wire sched_slot_first;
  input wire sched_slot_last;
  input wire [AW_COUNT_W-1:0] sched_slot_count;
  input wire [AW_TREE_J0_W-1:0] sched_slot_j0;
  input wire sched_slot_block_only;
  input wire [AW_FP_W-1:0] sched_slot_scale;
  input wire [AW_FP_W-1:0] sched_slot_kscale;
  input wire [AW_FP_W-1:0] sched_slot_vscale;
  input wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_ready;
  input wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_err;
  input wire [AW_CTX_NUM-1:0] sched_ctx_err;
  input wire mask_tree_valid;
  input wire [AW_CTX_W-1:0] mask_tree_ctx;
  input wire [AW_TREE_ROWS_W-1:0] mask_tree_rows;
  output wire qk_buf_rd_en;
  output wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  output wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  input wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  output wire qk_k_release;
  output wire [AW_SLOT_W-1:0] qk_k_release_slot;
  output wire [AW_PARTS-1:0] qk_k_release_part;
  output wire qk_k_release_drop;
  output wire qk_q_rd_en;
  output wire [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  input wire sched_q_rd_gnt;
  input wire sched_q_rd_valid;
  input wire [AW_DATA_W-1:0] sched_q_rd_data;
  output wire qk_sc_wr_en;
  output wire [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank;
  output wire [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  output wire [SCORES_W-1:0] qk_sc_wr_data;
  output wire qk_page_valid;
  input wire smax_page_ready;
  output wire [AW_SCORE_BANK_W-1:0] qk_page_bank;
  output wire qk_page_skip;
  output wire [AW_SLOT_W-1:0] qk_page_slot;
  output wire [AW_CTX_W-1:0] qk_page_ctx;
  output wire qk_page_first;
  output wire qk_page_last;
  output wire [AW_COUNT_W-1:0] qk_page_count;
  output wire [AW_FP_W-1:0] qk_page_vscale;
  output wire [TREE_ROWS_W-1:0] qk_page_tree_rows;
  output wire [AW_TREE_J0_W-1:0] qk_page_j0;
  output wire qk_page_block_only;
  output wire [SCORES_W-1:0] qk_page_max;
  input wire smax_bank_free;
  input wire [AW_SCORE_BANK_W-1:0] smax_bank_free_id;

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam I8 = (VARIANT != AW_VARIANT_B16);
  localparam ELEM_FORMAT = (VARIANT == AW_VARIANT_F8) ? AW_ELEM_E4M3 : AW_ELEM_INT8;
  localparam Q_WORDS = AW_ROWS * AW_CHUNKS;
  localparam Q_WORD_W = AW_ROW_W + AW_CHUNK_W;
  localparam CYCLE_W = AW_TOKEN_W + AW_CHUNK_W;
  localparam LAST_CYCLE = AW_PAGE_TOKENS * AW_CHUNKS - 1;
  localparam [CYCLE_W-1:0] LAST_READ = I8 ? LAST_CYCLE - 1 : LAST_CYCLE;
  localparam [CYCLE_W-1:0] HALF_CYCLE = AW_QTR_TOKENS * AW_CHUNKS - 1;
  localparam [CYCLE_W-1:0] K0_LAST_READ = I8 ? HALF_CYCLE - 1 : HALF_CYCLE;
  localparam [AW_CHUNK_W-1:0] PAIR_CHUNK = {{(AW_CHUNK_W - 1) {1'b0}}, 1'b1};
  localparam [AW_CHUNK_W-1:0] LAST_CHUNK = {AW_CHUNK_W{1'b1}};
  localparam SCALE_LAT = I8 ? 2 * AW_LAT_FMUL_SPLIT : AW_LAT_FMUL_SPLIT;
  localparam [AW_SCORE_BANK_W-1:0] LAST_BANK = AW_SCORE_BANKS - 1;

  // Stage of each step, counted from the K read
  localparam ST_DATA = AW_KVBUF_RD_LAT;
  localparam ST_CONV = ST_DATA + 1;
  localparam ST_MUL = ST_CONV + 1;
  localparam ST_TREE = ST_MUL + AW_LAT_BMUL_SPLIT;
  localparam ST_PAIR = ST_TREE + 5 * AW_LAT_FADD_SPLIT;
  localparam ST_HOLD = ST_PAIR + AW_LAT_FADD_SPLIT;
  localparam ST_SCALE = ST_HOLD + AW_LAT_FADD_SPLIT;
  localparam ST_MASK = ST_SCALE + AW_LAT_FMUL_SPLIT;
  localparam ST_VIS = ST_MASK - 1;

  // Front end
  localparam FE_W = 3;
  localparam [FE_W-1:0] FE_IDLE = 3'd0;
  localparam [FE_W-1:0] FE_LOAD = 3'd1;
  localparam [FE_W-1:0] FE_WAIT = 3'd2;
  localparam [FE_W-1:0] FE_RUN = 3'd3;
  localparam [FE_W-1:0] FE_SKIP = 3'd4;
  localparam [FE_W-1:0] FE_HOLD = 3'd5;
  localparam [FE_W-1:0] FE_DROP = 3'd6;

  // Score bank owner
  localparam BANK_W = 2;
  localparam [BANK_W-1:0] BANK_FREE = 2'd0;
  localparam [BANK_W-1:0] BANK_FILL = 2'd1;
  localparam [BANK_W-1:0] BANK_HELD = 2'd2;

  // Tag fields
  localparam TAG_VALID = 0;
  localparam TAG_READ = 1;
  localparam TAG_RELEASE = 2;
  localparam TAG_PART = 3;
  localparam TAG_DROP = TAG_PART + AW_PARTS;
  localparam TAG_SKIP_END = TAG_DROP + 1;
  localparam TAG_BANK = TAG_SKIP_END + 1;
  localparam TAG_CHUNK = TAG_BANK + AW_SCORE_BANK_W;
  localparam TAG_TOKEN = TAG_CHUNK + AW_CHUNK_W;
  localparam TAG_W = TAG_TOKEN + AW_TOKEN_W;

  // ---- Score bank after the given one ----
  function [AW_SCORE_BANK_W-1:0] bank_after;
    input [AW_SCORE_BANK_W-1:0] bank;
    begin
      bank_after = (bank == AW_SCORE_BANKS - 1) ? {AW_SCORE_BANK_W{1'b0}} : bank + 1'b1;
    end
  endfunction

  // ---- Bank number as an array index ----
  // Every read of a page array goes through this, so that bank number 3,
  // which never occurs, reads the last bank instead of past the end.
  function [AW_SCORE_BANK_W-1:0] bank_index;
    input [AW_SCORE_BANK_W-1:0] bank;
    begin
      bank_index = (bank > LAST_BANK) ? LAST_BANK : bank;
    end
  endfunction

  // ==========================================================================
  // Front end
  // ==========================================================================
  reg alive_q;
  reg [FE_W-1:0] fe_state_q;
  reg [CYCLE_W-1:0] cycle_q;
  reg [AW_SLOT_W-1:0] cur_slot_q;
  reg [AW_CTX_W-1:0] cur_ctx_q;
  reg [AW_SCORE_BANK_W-1:0] cur_bank_q;
  reg [AW_SCORE_BANK_W-1:0] next_bank_q;
  reg [BANK_W-1:0] bank_state_q[0:AW_SCORE_BANKS-1];
  reg page_done_q[0:AW_SCORE_BANKS-1];
  reg [AW_SCORE_BANK_W-1:0] hand_bank_q;
  reg q_loaded_q;
  reg [AW_CTX_W-1:0] q_ctx_q;
  reg [Q_WORD_W:0] q_req_q;
  reg [Q_WORD_W-1:0] q_ret_q;
  reg [SCALE_LAT:0] scale_wait_q;

  // Page fields, one set per score bank
  reg [AW_SLOT_W-1:0] info_slot_q[0:AW_SCORE_BANKS-1];
  reg [AW_CTX_W-1:0] info_ctx_q[0:AW_SCORE_BANKS-1];
  reg info_first_q[0:AW_SCORE_BANKS-1];
  reg info_last_q[0:AW_SCORE_BANKS-1];
  reg [AW_COUNT_W-1:0] info_count_q[0:AW_SCORE_BANKS-1];
  reg [AW_FP_W-1:0] info_vscale_q[0:AW_SCORE_BANKS-1];
  reg [AW_FP_W-1:0] info_c_q[0:AW_SCORE_BANKS-1];
  reg [AW_TREE_J0_W-1:0] info_j0_q[0:AW_SCORE_BANKS-1];
  reg info_block_only_q[0:AW_SCORE_BANKS-1];
  reg info_skip_q[0:AW_SCORE_BANKS-1];
  reg [AW_FP_W-1:0] page_scale_q;
  reg [AW_FP_W-1:0] page_kscale_q;
  wire [AW_FP_W-1:0] scale_log2e;
  wire [AW_FP_W-1:0] page_c;

  wire [TAG_W-1:0] tag_s0;
  reg [TAG_W-1:0] tag_q[1:ST_MASK];

  wire pipe_busy = tag_q[1][TAG_VALID] | tag_q[2][TAG_VALID] | tag_q[3][TAG_VALID] |
      tag_q[ST_MUL][TAG_VALID];
  wire slot_pop = qk_slot_ready & sched_slot_valid;
  wire reload = ~q_loaded_q | (sched_slot_ctx != q_ctx_q) | sched_slot_first;
  wire q_take = qk_q_rd_en & sched_q_rd_gnt;
  wire q_loaded_now = sched_q_rd_valid & (q_ret_q == Q_WORDS - 1);
  wire page_hand = qk_page_valid & smax_page_ready;
  wire run = (fe_state_q == FE_RUN);
  wire last_cycle = run & (cycle_q == LAST_CYCLE);

  // A page is dropped unread when a K quarter of it was closed with an error
  // or its job is already in error, because its result would be discarded.
  // Past token 31 only K1 and the job are checked.
  wire [AW_PARTS-1:0] pop_k_err = kvbuf_k_err[sched_slot_id*AW_PARTS+:AW_PARTS];
  wire [AW_PARTS-1:0] cur_k_ready = kvbuf_k_ready[cur_slot_q*AW_PARTS+:AW_PARTS];
  wire [AW_PARTS-1:0] cur_k_err = kvbuf_k_err[cur_slot_q*AW_PARTS+:AW_PARTS];
  wire pop_drop = sched_ctx_err[sched_slot_ctx] | (|pop_k_err);
  wire wait_drop = sched_ctx_err[cur_ctx_q] | (|cur_k_err);
  wire k1_drop = sched_ctx_err[cur_ctx_q] | cur_k_err[1];
  wire half_cycle = run & (cycle_q == HALF_CYCLE);
  wire skip = (fe_state_q == FE_SKIP);
  wire drop = (fe_state_q == FE_DROP);

  // The next entry is taken in the last run cycle, so pages of one context
  // run back to back without a bubble.
  assign qk_slot_ready = alive_q & ((fe_state_q == FE_IDLE) | last_cycle) &
      (bank_state_q[bank_index(next_bank_q)] == BANK_FREE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q      <= 1'b0;
      fe_state_q   <= FE_IDLE;
      cycle_q      <= {CYCLE_W{1'b0}};
      cur_slot_q   <= {AW_SLOT_W{1'b0}};
      cur_ctx_q    <= {AW_CTX_W{1'b0}};
      cur_bank_q   <= {AW_SCORE_BANK_W{1'b0}};
      next_bank_q  <= {AW_SCORE_BANK_W{1'b0}};
      q_loaded_q   <= 1'b0;
      q_ctx_q      <= {AW_CTX_W{1'b0}};
      q_req_q      <= {(Q_WORD_W + 1) {1'b0}};
      q_ret_q      <= {Q_WORD_W{1'b0}};
      scale_wait_q <= {(SCALE_LAT + 1) {1'b0}};
    end else begin
      alive_q      <= 1'b1;
      scale_wait_q <= {scale_wait_q[SCALE_LAT-1:0], slot_pop};

      if (slot_pop) begin
        cur_slot_q  <= sched_slot_id;
        cur_ctx_q   <= sched_slot_ctx;
        cur_bank_q  <= next_bank_q;
        next_bank_q <= bank_after(next_bank_q);
        q_req_q     <= {(Q_WORD_W + 1) {1'b0}};
        q_ret_q     <= {Q_WORD_W{1'b0}};
        cycle_q     <= {CYCLE_W{1'b0}};
        if (pop_drop) begin
          fe_state_q <= FE_SKIP;
        end else if (reload) begin
          q_loaded_q <= 1'b0;
          fe_state_q <= FE_LOAD;
        end else if (kvbuf_k_ready[sched_slot_id*AW_PARTS]) begin
          fe_state_q <= FE_RUN;
        end else begin
          fe_state_q <= FE_WAIT;
        end
      end else begin
        case (fe_state_q)
          FE_LOAD: begin
            if (q_take) begin
              q_req_q <= q_req_q + 1'b1;
            end
            if (sched_q_rd_valid) begin
              q_ret_q <= q_ret_q + 1'b1;
            end
            if (q_loaded_now) begin
              q_loaded_q <= 1'b1;
              q_ctx_q    <= cur_ctx_q;
              fe_state_q <= FE_WAIT;
            end
          end

          FE_WAIT: begin
            if (wait_drop) begin
              fe_state_q <= FE_SKIP;
            end else if (cur_k_ready[0]) begin
              cycle_q    <= {CYCLE_W{1'b0}};
              fe_state_q <= FE_RUN;
            end
          end

          FE_SKIP, FE_DROP: begin
            fe_state_q <= FE_IDLE;
          end

          // Token 32 is read only once K1 is computing. The decision is
          // taken in the last cycle of token 31 from the port values, so
          // the read enable stays a register output.
          FE_RUN: begin
            if (half_cycle & k1_drop) begin
              fe_state_q <= FE_DROP;
            end else begin
              cycle_q <= cycle_q + 1'b1;
              if (half_cycle & ~cur_k_ready[1]) begin
                fe_state_q <= FE_HOLD;
              end
              if (last_cycle) begin
                fe_state_q <= FE_IDLE;
              end
            end
          end

          FE_HOLD: begin
            if (k1_drop) begin
              fe_state_q <= FE_DROP;
            end else if (cur_k_ready[1]) begin
              fe_state_q <= FE_RUN;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // ---- Page fields ----
  // A subnormal K scale is read as a zero of its sign
  wire kscale_subnormal = ~|sched_slot_kscale[AW_FP32_FRAC_W+:AW_FP32_EXP_W];
  wire [AW_FP_W-1:0] kscale_read = kscale_subnormal ?
      {sched_slot_kscale[AW_FP_W-1], {(AW_FP_W - 1) {1'b0}}} : sched_slot_kscale;

  always @(posedge clk) begin
    if (slot_pop) begin
      info_slot_q[next_bank_q]       <= sched_slot_id;
      info_ctx_q[next_bank_q]        <= sched_slot_ctx;
      info_first_q[next_bank_q]      <= sched_slot_first;
      info_last_q[next_bank_q]       <= sched_slot_last;
      info_count_q[next_bank_q]      <= sched_slot_count;
      info_vscale_q[next_bank_q]     <= sched_slot_vscale;
      info_j0_q[next_bank_q]         <= sched_slot_j0;
      info_block_only_q[next_bank_q] <= sched_slot_block_only;
      page_scale_q                   <= sched_slot_scale;
      page_kscale_q                  <= kscale_read;
    end
    if (scale_wait_q[SCALE_LAT]) begin
      info_c_q[cur_bank_q] <= page_c;
    end
  end

  // ---- Page constant ----

  // The multipliers run on the held page scales, so their outputs are stable
  // when sampled SCALE_LAT cycles after the pop.
  aw_fp_mul #(
      .SPLIT(1)
  ) u_scale_log2e (
      .clk    (clk),
      .a      (page_scale_q),
      .b      (AW_FP_LOG2E),
      .product(scale_log2e)
  );

  generate
    if (I8) begin : g_kscale
      aw_fp_mul #(
          .SPLIT(1)
      ) u_kscale (
          .clk    (clk),
          .a      (scale_log2e),
          .b      (page_kscale_q),
          .product(page_c)
      );
    end else begin : g_no_kscale
      assign page_c = scale_log2e;
      wire unused_kscale = ^page_kscale_q;
    end
  endgenerate

  // ---- Q reload ----
  // Requests wait until the last products of the previous page have left
  // the multipliers, because each returned word overwrites its row at once.
  assign qk_q_rd_en   = (fe_state_q == FE_LOAD) & ~q_req_q[Q_WORD_W] & ~pipe_busy;
  assign qk_q_rd_addr = {cur_ctx_q, q_req_q[Q_WORD_W-1:0]};

  // ---- K reads ----
  wire read_now = run & (~I8 | ~cycle_q[0]);

  assign qk_buf_rd_en = read_now;
  assign qk_buf_rd_slot = cur_slot_q;
  assign qk_buf_rd_addr = I8 ? {1'b0, cycle_q[CYCLE_W-1:1]} : cycle_q;

  // ==========================================================================
  // Tag pipeline
  // ==========================================================================
  // Releases ride on the tags, so that each follows the read data of the
  // quarter and the releases of the pages ahead. A page dropped at token 32
  // also marks its bank complete from the tag, behind its last score write.
  wire release_k0 = run & (cycle_q == K0_LAST_READ);
  wire release_k1 = run & (cycle_q == LAST_READ);

  assign tag_s0[TAG_VALID] = run;
  assign tag_s0[TAG_READ] = read_now;
  assign tag_s0[TAG_RELEASE] = release_k0 | release_k1 | skip | drop;
  assign tag_s0[TAG_PART+:AW_PARTS] = {release_k1 | skip | drop, release_k0 | skip};
  assign tag_s0[TAG_DROP] = skip | drop;
  assign tag_s0[TAG_SKIP_END] = drop;
  assign tag_s0[TAG_BANK+:AW_SCORE_BANK_W] = cur_bank_q;
  assign tag_s0[TAG_CHUNK+:AW_CHUNK_W] = cycle_q[AW_CHUNK_W-1:0];
  assign tag_s0[TAG_TOKEN+:AW_TOKEN_W] = cycle_q[CYCLE_W-1:AW_CHUNK_W];

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= ST_MASK; stage = stage + 1) begin
        tag_q[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      tag_q[1] <= tag_s0;
      for (stage = 2; stage <= ST_MASK; stage = stage + 1) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // ---- K release ----
  wire [AW_SCORE_BANK_W-1:0] release_bank = tag_q[ST_DATA][TAG_BANK+:AW_SCORE_BANK_W];

  assign qk_k_release      = tag_q[ST_DATA][TAG_RELEASE];
  assign qk_k_release_slot = info_slot_q[bank_index(release_bank)];
  assign qk_k_release_part = tag_q[ST_DATA][TAG_PART+:AW_PARTS];
  assign qk_k_release_drop = tag_q[ST_DATA][TAG_DROP];

  // ==========================================================================
  // K beat to BF16 chunk
  // ==========================================================================
  reg  [AW_DATA_W-1:0] beat_q;
  wire [AW_DATA_W-1:0] k_chunk;

  always @(posedge clk) begin
    if (tag_q[ST_DATA][TAG_READ]) begin
      beat_q <= kvbuf_k_rdata;
    end
  end

  genvar dim;

  generate
    if (I8) begin : g_kv8
      // Chunks 2h and 2h+1 are the low and high 32 bytes of beat h
      wire [AW_DATA_W/2-1:0] half_beat = tag_q[ST_CONV][TAG_CHUNK] ?
          beat_q[AW_DATA_W-1:AW_DATA_W/2] : beat_q[AW_DATA_W/2-1:0];
      for (dim = 0; dim < AW_DATA_W / AW_BF_W; dim = dim + 1) begin : g_dim
        aw_fp_kv8_to_bf16 #(
            .FORMAT(ELEM_FORMAT)
        ) u_convert (
            .code  (half_beat[dim*AW_INT8_W+:AW_INT8_W]),
            .result(k_chunk[dim*AW_BF_W+:AW_BF_W])
        );
      end
    end else begin : g_bf16
      assign k_chunk = beat_q;
    end
  endgenerate

  // ==========================================================================
  // Q registers and row arrays
  // ==========================================================================
  wire [ROWS*AW_DATA_W-1:0] q_chunks;

  aw_qk_qregs #(
      .ROWS(ROWS)
  ) u_qregs (
      .clk     (clk),
      .wr_en   (sched_q_rd_valid),
      .wr_word (q_ret_q),
      .wr_data (sched_q_rd_data),
      .rd_chunk(tag_q[ST_MUL-1][TAG_CHUNK+:AW_CHUNK_W]),
      .rd_data (q_chunks)
  );

  wire                hold_pair = tag_q[ST_HOLD][TAG_CHUNK+:AW_CHUNK_W] == PAIR_CHUNK;
  reg  [ AW_FP_W-1:0] row_c_q;
  wire [SCORES_W-1:0] row_score;

  // The page constant is selected a stage ahead, so the bank select and its
  // fan-out to the 16 scale multipliers sit in a cycle of their own. A
  // bank's constant is stable from its pop until the bank is free again.
  always @(posedge clk) begin
    row_c_q <= info_c_q[bank_index(tag_q[ST_SCALE-1][TAG_BANK+:AW_SCORE_BANK_W])];
  end

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      // ---- K chunk copy ----
      // Each row loads a K chunk register of its own, so that a chunk bit
      // drives one multiplier instead of 16. The copies are kept apart,
      // because synthesis would otherwise join the equal registers again.
      (* keep *)
      reg [AW_DATA_W-1:0] k_chunk_q;

      always @(posedge clk) begin
        k_chunk_q <= k_chunk;
      end

      aw_qk_row u_row (
          .clk      (clk),
          .q_chunk  (q_chunks[row*AW_DATA_W+:AW_DATA_W]),
          .k_chunk  (k_chunk_q),
          .hold_pair(hold_pair),
          .scale    (row_c_q),
          .score    (row_score[row*AW_FP_W+:AW_FP_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Tree row words
  // ==========================================================================
  // The words are reset, because every page hands its context's words to
  // aw_smax, also in a job without TREE, which never writes them.
  reg [TREE_ROWS_W-1:0] tree_rows_q[0:AW_CTX_NUM-1];

  integer tree_ctx;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (tree_ctx = 0; tree_ctx < AW_CTX_NUM; tree_ctx = tree_ctx + 1) begin
        tree_rows_q[tree_ctx] <= {TREE_ROWS_W{1'b0}};
      end
    end else if (mask_tree_valid) begin
      tree_rows_q[mask_tree_ctx] <= mask_tree_rows[TREE_ROWS_W-1:0];
    end
  end

  generate
    if (ROWS < AW_ROWS) begin : g_rows_dropped
      wire unused_rows = ^mask_tree_rows[AW_TREE_ROWS_W-1:TREE_ROWS_W];
    end
  endgenerate

  // ==========================================================================
  // Visibility vector
  // ==========================================================================
  // Bit r is set when row r sees the token: below the count, and either the
  // node bit t + j0 of its row word, or before the block on a page that the
  // mask selects. A job without TREE has j0 at -64, which leaves the tail
  // mask alone.
  wire [AW_TOKEN_W-1:0] vis_token = tag_q[ST_VIS][TAG_TOKEN+:AW_TOKEN_W];
  wire [AW_SCORE_BANK_W-1:0] vis_bank = tag_q[ST_VIS][TAG_BANK+:AW_SCORE_BANK_W];
  wire [AW_TREE_J0_W-1:0] vis_j0 = info_j0_q[bank_index(vis_bank)];
  wire [AW_TREE_J0_W:0] vis_node = {2'b00, vis_token} + {vis_j0[AW_TREE_J0_W-1], vis_j0};
  wire vis_in_block = ~vis_node[AW_TREE_J0_W];
  wire vis_tail = {1'b0, vis_token} >= info_count_q[bank_index(vis_bank)];
  wire vis_outside = ~info_block_only_q[bank_index(vis_bank)];
  wire [TREE_ROWS_W-1:0] vis_rows = tree_rows_q[info_ctx_q[bank_index(vis_bank)]];
  wire [ROWS-1:0] vis_next;
  reg [ROWS-1:0] visible_q;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_vis
      wire [AW_TREE_ROW_WORD_W-1:0] word = vis_rows[row*AW_TREE_ROW_WORD_W+:AW_TREE_ROW_WORD_W];
      assign vis_next[row] = ~vis_tail &
          (vis_in_block ? word[vis_node[AW_TREE_NODE_W-1:0]] : vis_outside);
    end
  endgenerate

  always @(posedge clk) begin
    visible_q <= vis_next;
  end

  // ==========================================================================
  // Masking and score write
  // ==========================================================================
  // The mask replaces the score, because stale K past the count, or of a
  // token hidden from the row, can hold Inf or NaN that no added offset
  // would hide.
  wire [TAG_W-1:0] mask_tag = tag_q[ST_MASK];
  wire mask_token_end = mask_tag[TAG_VALID] & (mask_tag[TAG_CHUNK+:AW_CHUNK_W] == LAST_CHUNK);
  wire [AW_TOKEN_W-1:0] mask_token = mask_tag[TAG_TOKEN+:AW_TOKEN_W];
  wire [AW_SCORE_BANK_W-1:0] mask_bank = mask_tag[TAG_BANK+:AW_SCORE_BANK_W];

  reg score_valid_q;
  reg skip_end_q;
  reg [AW_SCORE_BANK_W-1:0] skip_bank_q;
  reg [AW_SCORE_BANK_W-1:0] score_bank_q;
  reg [AW_TOKEN_W-1:0] score_token_q;
  reg [SCORES_W-1:0] score_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_valid_q <= 1'b0;
      skip_end_q    <= 1'b0;
      skip_bank_q   <= {AW_SCORE_BANK_W{1'b0}};
      score_bank_q  <= {AW_SCORE_BANK_W{1'b0}};
      score_token_q <= {AW_TOKEN_W{1'b0}};
    end else begin
      score_valid_q <= mask_token_end;
      skip_end_q    <= mask_tag[TAG_SKIP_END];
      score_bank_q  <= mask_bank;
      if (mask_tag[TAG_SKIP_END]) begin
        skip_bank_q <= mask_bank;
      end
      score_token_q <= mask_token;
    end
  end

  integer mask_row;
  always @(posedge clk) begin
    for (mask_row = 0; mask_row < ROWS; mask_row = mask_row + 1) begin
      score_q[mask_row*AW_FP_W+:AW_FP_W] <= visible_q[mask_row] ?
          row_score[mask_row*AW_FP_W+:AW_FP_W] : AW_FP_NEG_INF;
    end
  end

  assign qk_sc_wr_en   = score_valid_q;
  assign qk_sc_wr_bank = score_bank_q;
  assign qk_sc_wr_addr = score_token_q;
  assign qk_sc_wr_data = score_q;

  // ---- Page row maxima ----
  // The compare of aw_fp_max is built here on keys formed a stage ahead, and
  // the page in flight keeps its maxima as keys in a register of its own, so
  // no flush, fan-out or bank select comes ahead of the compare. The register
  // equals the entry of the score's bank, because each page reaches this
  // stage from token 0 with no other page between.
  function [AW_FP_W-1:0] order_key;
    input [AW_FP_W-1:0] value;
    reg [AW_FP_W-1:0] flushed;
    begin
      flushed = (~|value[AW_FP32_FRAC_W+:AW_FP32_EXP_W]) ?
          {value[AW_FP_W-1], {(AW_FP_W - 1) {1'b0}}} : value;
      order_key = flushed[AW_FP_W-1] ? ~flushed : {1'b1, flushed[AW_FP_W-2:0]};
    end
  endfunction

  function [AW_FP_W-1:0] key_value;
    input [AW_FP_W-1:0] key;
    begin
      key_value = key[AW_FP_W-1] ? {1'b0, key[AW_FP_W-2:0]} : ~key;
    end
  endfunction

  // Negative infinity keys as its complement
  localparam [AW_FP_W-1:0] NEG_INF_KEY = ~AW_FP_NEG_INF;

  reg [SCORES_W-1:0] max_q[0:AW_SCORE_BANKS-1];
  reg score_first_q;
  reg [AW_SCORE_BANKS-1:0] max_write_q;
  wire [SCORES_W-1:0] max_next;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_max
      reg  [AW_FP_W-1:0] score_key_q;
      reg  [AW_FP_W-1:0] page_key_q;
      wire               keep_page = page_key_q >= score_key_q;
      wire [AW_FP_W-1:0] page_value = key_value(page_key_q);
      wire [AW_FP_W-1:0] score_value = key_value(score_key_q);
      wire [AW_FP_W-1:0] score_raw = score_q[row*AW_FP_W+:AW_FP_W];
      wire [AW_FP_W-1:0] row_key = order_key(row_score[row*AW_FP_W+:AW_FP_W]);

      assign max_next[row*AW_FP_W+:AW_FP_W] = score_first_q ? score_raw :
          keep_page ? page_value : score_value;

      always @(posedge clk) begin
        score_key_q <= visible_q[row] ? row_key : NEG_INF_KEY;
        if (score_valid_q & (score_first_q | ~keep_page)) begin
          page_key_q <= score_key_q;
        end
      end
    end
  endgenerate

  integer max_bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_first_q <= 1'b0;
      max_write_q   <= {AW_SCORE_BANKS{1'b0}};
    end else begin
      score_first_q <= (mask_token == {AW_TOKEN_W{1'b0}});
      for (max_bank = 0; max_bank < AW_SCORE_BANKS; max_bank = max_bank + 1) begin
        max_write_q[max_bank] <= mask_token_end & (mask_bank == max_bank[AW_SCORE_BANK_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    for (max_bank = 0; max_bank < AW_SCORE_BANKS; max_bank = max_bank + 1) begin
      if (max_write_q[max_bank]) begin
        max_q[max_bank] <= max_next;
      end
    end
  end

  // ==========================================================================
  // Bank ownership and page hand-over
  // ==========================================================================
  wire page_end = score_valid_q & (&score_token_q);

  // A page dropped before its first read is complete at once, and one
  // dropped at token 32 once the scores of tokens 0 to 31 are written. Either
  // is handed over as skipped in its turn.
  integer bank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (bank = 0; bank < AW_SCORE_BANKS; bank = bank + 1) begin
        bank_state_q[bank] <= BANK_FREE;
        page_done_q[bank]  <= 1'b0;
        info_skip_q[bank]  <= 1'b0;
      end
      hand_bank_q <= {AW_SCORE_BANK_W{1'b0}};
    end else begin
      if (slot_pop) begin
        bank_state_q[next_bank_q] <= BANK_FILL;
        info_skip_q[next_bank_q]  <= 1'b0;
      end
      if (page_end) begin
        page_done_q[score_bank_q] <= 1'b1;
      end
      if (skip) begin
        page_done_q[cur_bank_q] <= 1'b1;
        info_skip_q[cur_bank_q] <= 1'b1;
      end
      if (skip_end_q) begin
        page_done_q[skip_bank_q] <= 1'b1;
        info_skip_q[skip_bank_q] <= 1'b1;
      end
      if (page_hand) begin
        page_done_q[hand_bank_q]  <= 1'b0;
        bank_state_q[hand_bank_q] <= BANK_HELD;
        hand_bank_q               <= bank_after(hand_bank_q);
      end
      if (smax_bank_free) begin
        bank_state_q[smax_bank_free_id] <= BANK_FREE;
      end
    end
  end

  assign qk_page_valid      = page_done_q[bank_index(hand_bank_q)];
  assign qk_page_bank       = hand_bank_q;
  assign qk_page_skip       = info_skip_q[bank_index(hand_bank_q)];
  assign qk_page_slot       = info_slot_q[bank_index(hand_bank_q)];
  assign qk_page_ctx        = info_ctx_q[bank_index(hand_bank_q)];
  assign qk_page_first      = info_first_q[bank_index(hand_bank_q)];
  assign qk_page_last       = info_last_q[bank_index(hand_bank_q)];
  assign qk_page_count      = info_count_q[bank_index(hand_bank_q)];
  assign qk_page_vscale     = info_vscale_q[bank_index(hand_bank_q)];
  assign qk_page_tree_rows  = tree_rows_q[info_ctx_q[bank_index(hand_bank_q)]];
  assign qk_page_j0         = info_j0_q[bank_index(hand_bank_q)];
  assign qk_page_block_only = info_block_only_q[bank_index(hand_bank_q)];
  assign qk_page_max        = max_q[bank_index(hand_bank_q)];

endmodule
