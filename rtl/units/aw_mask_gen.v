// ============================================================================
// aw_mask_gen.v : one context's ascending visited-page generator
// ============================================================================

module aw_mask_gen (
    clk,
    rst_n,
    start_valid,
    start_len_zero,
    start_qp,
    start_qcount,
    start_append,
    start_tree,
    cfg_valid,
    cfg_win_en,
    cfg_window,
    cfg_dil_n,
    cfg_dil_d,
    cfg_globals_n,
    cfg_globals,
    cfg_tree_t,
    setup_done,
    cancel,
    leaf_valid,
    leaf_group,
    leaf_bits,
    leaf_pop,
    bitmap_done,
    tok_valid,
    tok_take,
    tok_page,
    tok_idx,
    tok_count,
    tok_visit,
    tok_last,
    tok_tail,
    tok_end,
    tok_j0,
    tok_block_only,
    hint_valid,
    hint_page,
    busy
);

  `include "aw_params.vh"
  `include "aw_formats.vh"

  localparam CAND_W = AW_PAGE_W + 1;
  localparam [CAND_W-1:0] NONE = {1'b1, {(AW_PAGE_W) {1'b0}}};
  localparam GLOBALS = AW_MH_GLOBALS;
  localparam DIL_W = AW_MASK_DIL_W;
  localparam DIV_STEPS = AW_PAGE_W;
  localparam DIV_STEP_W = 4;
  localparam QP_BITS_W = 1 << DIV_STEP_W;
  localparam SPAN_W = 13;

  // ---- Phases ----
  localparam PHASE_W = 3;
  localparam [PHASE_W-1:0] PH_IDLE = 3'd0;
  localparam [PHASE_W-1:0] PH_WAIT = 3'd1;
  localparam [PHASE_W-1:0] PH_PREP = 3'd2;
  localparam [PHASE_W-1:0] PH_RUN = 3'd3;
  localparam [PHASE_W-1:0] PH_TAIL = 3'd4;
  localparam [PHASE_W-1:0] PH_TERM = 3'd5;
  localparam [PHASE_W-1:0] PH_DONE = 3'd6;

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire start_len_zero;
  input wire [AW_PAGE_W-1:0] start_qp;
  input wire [AW_COUNT_W-1:0] start_qcount;
  input wire start_append;
  input wire start_tree;
  input wire cfg_valid;
  input wire cfg_win_en;
  input wire [AW_MH_W_W-1:0] cfg_window;
  input wire [DIL_W-1:0] cfg_dil_n;
  input wire [DIL_W-1:0] cfg_dil_d;
  input wire [AW_MH_G_W-1:0] cfg_globals_n;
  input wire [GLOBALS*AW_PAGE_W-1:0] cfg_globals;
  input wire [AW_TREE_T_W-1:0] cfg_tree_t;
  input wire setup_done;
  input wire cancel;
  input wire leaf_valid;
  input wire [AW_MASK_GROUP_W-1:0] leaf_group;
  input wire [AW_LEAF_W-1:0] leaf_bits;
  output wire leaf_pop;
  input wire bitmap_done;
  output reg tok_valid;
  input wire tok_take;
  output reg [AW_PAGE_W-1:0] tok_page;
  output reg [AW_IDX_W-1:0] tok_idx;
  output reg [AW_COUNT_W-1:0] tok_count;
  output reg tok_visit;
  output reg tok_last;
  output reg tok_tail;
  output reg tok_end;
  output reg [AW_TREE_J0_W-1:0] tok_j0;
  output reg tok_block_only;
  output reg hint_valid;
  output reg [AW_PAGE_W-1:0] hint_page;
  output wire busy;

  // ---- Job state ----
  reg [PHASE_W-1:0] phase;
  reg [AW_PAGE_W-1:0] qp;
  reg [AW_COUNT_W-1:0] qcount;
  reg append;
  reg [AW_IDX_W-1:0] idx;
  reg pend_ok;
  reg [AW_PAGE_W-1:0] pend_page;
  reg pend_block_only;
  reg hint_done;

  // ---- Tree block ----
  // The block pages are qp and, when T exceeds the query page's count, qp - 1.
  // They extend the window source down to the first of them, and a page
  // below the mask's own window start carries no window flag.
  reg tree;
  reg [AW_PAGE_W-1:0] qp_previous;
  reg [AW_PAGE_W-1:0] win_low;
  reg win_mask;
  reg [AW_TREE_J0_W-1:0] j0_qp;
  reg [AW_TREE_J0_W-1:0] j0_previous;

  // ---- Source state ----
  reg win_ok;
  reg [AW_PAGE_W-1:0] win_page;
  reg dil_ok;
  reg [AW_PAGE_W-1:0] dil_page;
  reg [AW_PAGE_W-1:0] dil_last;
  reg [DIL_W-1:0] dil_n;
  reg [DIL_W-1:0] dil_d;
  reg [GLOBALS-1:0] glb_pend;
  reg [AW_PAGE_W-1:0] glb_page[0:GLOBALS-1];
  reg leaf_ok;
  reg [AW_MASK_GROUP_W-1:0] leaf_grp;
  reg [AW_LEAF_W-1:0] leaf_rem;

  // ---- Dilated start (restoring remainder of qp by D) ----
  reg [DIV_STEP_W-1:0] div_step;
  reg [DIL_W-1:0] div_rem;
  reg [SPAN_W-1:0] dil_span;
  wire [QP_BITS_W-1:0] qp_bits = {{(QP_BITS_W - AW_PAGE_W) {1'b0}}, qp};
  wire [DIL_W:0] div_trial = {div_rem, qp_bits[div_step]};
  wire div_sub = div_trial >= {1'b0, dil_d};
  wire [DIL_W:0] div_next = div_sub ? div_trial - {1'b0, dil_d} : div_trial;
  wire [AW_PAGE_W:0] span_wide = {{(AW_PAGE_W + 1 - SPAN_W) {1'b0}}, dil_span};
  wire span_fits = span_wide <= {1'b0, qp};
  wire [AW_PAGE_W-1:0] dil_first = span_fits ? qp - {1'b0, dil_span} :
      {{(AW_PAGE_W - DIL_W - 1) {1'b0}}, div_next};

  // ---- Stage 1: candidates of every source ----
  // The global minimum compares every pair at once and selects the one
  // entry that wins all its compares, with ties going to the lower index.
  // A tree of compares does not fit the cycle.
  reg [CAND_W-1:0] glb_min;
  reg [CAND_W-1:0] glb_cand[0:GLOBALS-1];
  reg [GLOBALS-1:0] glb_wins;
  integer g;
  integer other;

  always @(*) begin
    for (g = 0; g < GLOBALS; g = g + 1) begin
      glb_cand[g] = glb_pend[g] ? {1'b0, glb_page[g]} : NONE;
    end
    for (g = 0; g < GLOBALS; g = g + 1) begin
      glb_wins[g] = 1'b1;
      for (other = 0; other < GLOBALS; other = other + 1) begin
        if (other < g) begin
          glb_wins[g] = glb_wins[g] & (glb_cand[g] < glb_cand[other]);
        end else if (other > g) begin
          glb_wins[g] = glb_wins[g] & (glb_cand[g] <= glb_cand[other]);
        end
      end
    end
    glb_min = {CAND_W{1'b0}};
    for (g = 0; g < GLOBALS; g = g + 1) begin
      glb_min = glb_min | ({CAND_W{glb_wins[g]}} & glb_cand[g]);
    end
  end

  wire leaf_found;
  wire [AW_MASK_GROUP_SHIFT-1:0] leaf_index;
  wire [AW_LEAF_W-1:0] leaf_rest;

  aw_mask_leaf u_leaf (
      .leaf (leaf_rem),
      .found(leaf_found),
      .index(leaf_index),
      .rest (leaf_rest)
  );

  wire [AW_PAGE_W:0] dil_plus = {1'b0, dil_page} + {{(AW_PAGE_W + 1 - DIL_W) {1'b0}}, dil_d};

  reg [CAND_W-1:0] win_cand_s1;
  reg win_flag_s1;
  reg [CAND_W-1:0] dil_cand_s1;
  reg [CAND_W-1:0] glb_cand_s1;
  reg [CAND_W-1:0] bmp_cand_s1;
  reg [AW_PAGE_W-1:0] win_plus_s1;
  reg [AW_PAGE_W-1:0] dil_plus_s1;
  reg dil_plus_ok_s1;
  reg [AW_LEAF_W-1:0] leaf_rest_s1;
  reg leaf_rest_zero_s1;
  reg fresh_s1;
  reg known_s1;

  wire step;
  wire leaf_load;

  always @(posedge clk) begin
    win_cand_s1       <= win_ok ? {1'b0, win_page} : NONE;
    win_flag_s1       <= win_mask && (win_page >= win_low);
    dil_cand_s1       <= dil_ok ? {1'b0, dil_page} : NONE;
    glb_cand_s1       <= glb_min;
    bmp_cand_s1       <= (leaf_ok && leaf_found) ? {1'b0, leaf_grp, leaf_index} : NONE;
    win_plus_s1       <= win_page + 1'b1;
    dil_plus_s1       <= dil_plus[AW_PAGE_W-1:0];
    dil_plus_ok_s1    <= dil_plus <= {1'b0, dil_last};
    leaf_rest_s1      <= leaf_rest;
    leaf_rest_zero_s1 <= ~|leaf_rest;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_s1 <= 1'b0;
      known_s1 <= 1'b0;
    end else begin
      fresh_s1 <= (phase == PH_RUN) && !step && !leaf_load && !cancel;
      known_s1 <= leaf_ok || bitmap_done;
    end
  end

  // ---- Stage 2: smallest candidate ----
  // As in stage 1, every pair is compared at once. A source is at the
  // minimum when no other source is below it, and several can be.
  wire win_below_dil = win_cand_s1 < dil_cand_s1;
  wire win_below_glb = win_cand_s1 < glb_cand_s1;
  wire win_below_bmp = win_cand_s1 < bmp_cand_s1;
  wire dil_below_win = dil_cand_s1 < win_cand_s1;
  wire dil_below_glb = dil_cand_s1 < glb_cand_s1;
  wire dil_below_bmp = dil_cand_s1 < bmp_cand_s1;
  wire glb_below_win = glb_cand_s1 < win_cand_s1;
  wire glb_below_dil = glb_cand_s1 < dil_cand_s1;
  wire glb_below_bmp = glb_cand_s1 < bmp_cand_s1;
  wire bmp_below_win = bmp_cand_s1 < win_cand_s1;
  wire bmp_below_dil = bmp_cand_s1 < dil_cand_s1;
  wire bmp_below_glb = bmp_cand_s1 < glb_cand_s1;

  wire win_at_min = ~dil_below_win & ~glb_below_win & ~bmp_below_win;
  wire dil_at_min = ~win_below_dil & ~glb_below_dil & ~bmp_below_dil;
  wire glb_at_min = ~win_below_glb & ~dil_below_glb & ~bmp_below_glb;
  wire bmp_at_min = ~win_below_bmp & ~dil_below_bmp & ~glb_below_bmp;

  wire next_none = win_cand_s1[AW_PAGE_W] & dil_cand_s1[AW_PAGE_W] & glb_cand_s1[AW_PAGE_W] &
      bmp_cand_s1[AW_PAGE_W];
  wire [AW_PAGE_W-1:0] next_page = win_at_min ? win_cand_s1[AW_PAGE_W-1:0] :
      dil_at_min ? dil_cand_s1[AW_PAGE_W-1:0] : glb_at_min ? glb_cand_s1[AW_PAGE_W-1:0] :
      bmp_cand_s1[AW_PAGE_W-1:0];

  assign step = (phase == PH_RUN) && setup_done && fresh_s1 && known_s1 && !tok_valid && !cancel;

  wire next_block_only = tree && win_at_min && !win_flag_s1 && !dil_at_min && !glb_at_min &&
      !bmp_at_min;

  wire take_bmp = step && !next_none && bmp_at_min;
  wire leaf_empties = take_bmp && leaf_rest_zero_s1;
  assign leaf_load = (phase == PH_RUN) && !cancel && leaf_valid && (leaf_empties || (!leaf_ok && !step));
  assign leaf_pop = leaf_load;

  // ---- First page hint ----
  // While setup still waits for leaf lines, the smallest pattern candidate
  // is sent ahead once, so that its block-table line is read before its
  // token. A bitmap page below it is not known yet.
  wire hint_fire = (phase == PH_RUN) && fresh_s1 && !hint_done && !setup_done && !leaf_ok &&
      !next_none && !cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hint_valid <= 1'b0;
      hint_done  <= 1'b0;
    end else begin
      hint_valid <= hint_fire;
      if (start_valid) begin
        hint_done <= 1'b0;
      end else if (hint_fire) begin
        hint_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hint_fire) begin
      hint_page <= next_page;
    end
  end

  // ---- Token of a visited page ----
  wire [AW_COUNT_W-1:0] pend_count = (pend_page == qp) ? qcount : AW_PAGE_TOKENS[AW_COUNT_W-1:0];
  wire pend_is_qp = pend_page == qp;
  wire pend_is_previous = pend_page == qp_previous;

  // ---- Window start and block fields at setup ----
  // jq = T - v, the node number of the query page's token 0, is -63 to 15,
  // so it fits j0 as it is, and jq - 64 on qp - 1 sets only the top bit.
  wire [AW_PAGE_W-1:0] win_first = (qp >= {{(AW_PAGE_W - AW_MH_W_W) {1'b0}}, cfg_window}) ?
      qp - {{(AW_PAGE_W - AW_MH_W_W) {1'b0}}, cfg_window} : {AW_PAGE_W{1'b0}};
  wire [AW_TREE_J0_W-1:0] block_jq = {{(AW_TREE_J0_W - AW_TREE_T_W) {1'b0}}, cfg_tree_t} - qcount;
  wire block_low = {{(AW_COUNT_W - AW_TREE_T_W) {1'b0}}, cfg_tree_t} > qcount;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase     <= PH_IDLE;
      tok_valid <= 1'b0;
      pend_ok   <= 1'b0;
      win_ok    <= 1'b0;
      dil_ok    <= 1'b0;
      leaf_ok   <= 1'b0;
      glb_pend  <= {GLOBALS{1'b0}};
      idx       <= {AW_IDX_W{1'b0}};
      div_step  <= {DIV_STEP_W{1'b0}};
    end else if (start_valid) begin
      phase     <= start_len_zero ? PH_TERM : PH_WAIT;
      tok_valid <= 1'b0;
      pend_ok   <= 1'b0;
      win_ok    <= 1'b0;
      dil_ok    <= 1'b0;
      leaf_ok   <= 1'b0;
      glb_pend  <= {GLOBALS{1'b0}};
      idx       <= {AW_IDX_W{1'b0}};
    end else if (cancel) begin
      phase     <= PH_IDLE;
      tok_valid <= 1'b0;
      leaf_ok   <= 1'b0;
    end else begin
      if (tok_valid && tok_take) begin
        tok_valid <= 1'b0;
      end

      case (phase)
        PH_WAIT: begin
          if (cfg_valid) begin
            phase    <= PH_PREP;
            div_step <= DIV_STEPS[DIV_STEP_W-1:0] - 1'b1;
            win_ok   <= cfg_win_en || tree;
            for (g = 0; g < GLOBALS; g = g + 1) begin
              glb_pend[g] <= (g < cfg_globals_n) && (cfg_globals[g*AW_PAGE_W+:AW_PAGE_W] <= qp);
            end
          end
        end

        PH_PREP: begin
          div_step <= div_step - 1'b1;
          if (div_step == {DIV_STEP_W{1'b0}}) begin
            phase  <= PH_RUN;
            dil_ok <= (dil_n != {DIL_W{1'b0}}) && ({{(AW_PAGE_W - DIL_W) {1'b0}}, dil_d} <= qp);
          end
        end

        PH_RUN: begin
          if (step) begin
            if (!next_none) begin
              if (win_at_min) begin
                win_ok <= win_cand_s1[AW_PAGE_W-1:0] != qp;
              end
              if (dil_at_min) begin
                dil_ok <= dil_plus_ok_s1;
              end
              for (g = 0; g < GLOBALS; g = g + 1) begin
                if (glb_at_min && (glb_page[g] == glb_cand_s1[AW_PAGE_W-1:0])) begin
                  glb_pend[g] <= 1'b0;
                end
              end
              pend_ok <= 1'b1;
              if (pend_ok) begin
                tok_valid <= 1'b1;
                idx       <= idx + 1'b1;
              end
            end else if (pend_ok) begin
              tok_valid <= 1'b1;
              idx       <= idx + 1'b1;
              phase     <= (append && !pend_is_qp) ? PH_TAIL : PH_DONE;
            end else begin
              phase <= append ? PH_TAIL : PH_TERM;
            end
          end
          if (leaf_load) begin
            leaf_ok <= 1'b1;
          end else if (leaf_empties) begin
            leaf_ok <= 1'b0;
          end
        end

        PH_TAIL, PH_TERM: begin
          if (!tok_valid) begin
            tok_valid <= 1'b1;
            phase     <= PH_DONE;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // ---- Datapath registers ----
  always @(posedge clk) begin
    if (start_valid) begin
      qp          <= start_qp;
      qp_previous <= start_qp - 1'b1;
      qcount      <= start_qcount;
      append      <= start_append;
      tree        <= start_tree;
    end

    if ((phase == PH_WAIT) && cfg_valid) begin
      win_low  <= win_first;
      win_mask <= cfg_win_en;
      if (tree && (!cfg_win_en || (block_low && (cfg_window == {AW_MH_W_W{1'b0}})))) begin
        win_page <= block_low ? qp_previous : qp;
      end else begin
        win_page <= win_first;
      end
      j0_qp <= tree ? block_jq : AW_TREE_J0_NONE;
      j0_previous <= (tree && block_low) ? {1'b1, block_jq[AW_TREE_J0_W-2:0]} : AW_TREE_J0_NONE;
      dil_n <= cfg_dil_n;
      dil_d <= cfg_dil_d;
      dil_last <= qp - {{(AW_PAGE_W - DIL_W) {1'b0}}, cfg_dil_d};
      div_rem <= {DIL_W{1'b0}};
      for (g = 0; g < GLOBALS; g = g + 1) begin
        glb_page[g] <= cfg_globals[g*AW_PAGE_W+:AW_PAGE_W];
      end
    end

    if (phase == PH_PREP) begin
      div_rem  <= div_next[DIL_W-1:0];
      dil_span <= dil_n * dil_d;
      if (div_step == {DIV_STEP_W{1'b0}}) begin
        dil_page <= dil_first;
      end
    end

    if ((phase == PH_RUN) && step && !next_none) begin
      if (win_at_min) begin
        win_page <= win_plus_s1;
      end
      if (dil_at_min) begin
        dil_page <= dil_plus_s1;
      end
      pend_page <= next_page;
      pend_block_only <= next_block_only;
    end

    if (leaf_load) begin
      leaf_grp <= leaf_group;
      leaf_rem <= leaf_bits;
    end else if (take_bmp) begin
      leaf_rem <= leaf_rest_s1;
    end

    // token fields
    if ((phase == PH_RUN) && step && pend_ok) begin
      tok_page  <= pend_page;
      tok_idx   <= idx;
      tok_count <= pend_count;
      tok_visit <= 1'b1;
      tok_last  <= next_none;
      tok_tail  <= append && pend_is_qp;
      tok_end   <= next_none && !(append && !pend_is_qp);
      tok_j0    <= pend_is_qp ? j0_qp : pend_is_previous ? j0_previous : AW_TREE_J0_NONE;
      tok_block_only <= pend_block_only;
    end else if ((phase == PH_TAIL) && !tok_valid) begin
      tok_page  <= qp;
      tok_idx   <= idx;
      tok_count <= qcount;
      tok_visit <= 1'b0;
      tok_last  <= 1'b0;
      tok_tail  <= 1'b1;
      tok_end   <= 1'b1;
      tok_j0    <= AW_TREE_J0_NONE;
      tok_block_only <= 1'b0;
    end else if ((phase == PH_TERM) && !tok_valid) begin
      tok_page  <= {AW_PAGE_W{1'b0}};
      tok_idx   <= {AW_IDX_W{1'b0}};
      tok_count <= {AW_COUNT_W{1'b0}};
      tok_visit <= 1'b0;
      tok_last  <= 1'b0;
      tok_tail  <= 1'b0;
      tok_end   <= 1'b1;
      tok_j0    <= AW_TREE_J0_NONE;
      tok_block_only <= 1'b0;
    end
  end

  assign busy = (phase == PH_PREP) || (phase == PH_RUN) || (phase == PH_TAIL) ||
      (phase == PH_TERM) || tok_valid;

endmodule
