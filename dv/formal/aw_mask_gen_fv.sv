// ============================================================================
// aw_mask_gen_fv.sv : Formal harness for one context's page order
// ============================================================================

module aw_mask_gen_fv #(
    parameter int QP_MAX      = 7,
    parameter bit WINDOW_ONLY = 1'b0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         start_valid,
    input logic         start_len_zero,
    input logic [ 13:0] start_qp,
    input logic [  6:0] start_qcount,
    input logic         start_append,
    input logic         start_tree,
    input logic         cfg_valid,
    input logic         cfg_win_en,
    input logic [  7:0] cfg_window,
    input logic [  6:0] cfg_dil_n,
    input logic [  6:0] cfg_dil_d,
    input logic [  3:0] cfg_globals_n,
    input logic [111:0] cfg_globals,
    input logic [  4:0] cfg_tree_t,
    input logic         setup_done,
    input logic         leaf_valid,
    input logic [  7:0] leaf_group,
    input logic [ 63:0] leaf_bits,
    input logic         bitmap_done,
    input logic         tok_take,
    input logic [ 13:0] watch
);

  localparam int GLOBALS = 8;
  localparam logic [6:0] J0_NONE = 7'h40;

  logic        leaf_pop;
  logic        tok_valid;
  logic [13:0] tok_page;
  logic [14:0] tok_idx;
  logic [ 6:0] tok_count;
  logic        tok_visit;
  logic        tok_last;
  logic        tok_tail;
  logic        tok_end;
  logic [ 6:0] tok_j0;
  logic        tok_block_only;
  logic        busy;

  aw_mask_gen dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_len_zero(start_len_zero),
      .start_qp      (start_qp),
      .start_qcount  (start_qcount),
      .start_append  (start_append),
      .start_tree    (start_tree),
      .cfg_valid     (cfg_valid),
      .cfg_win_en    (cfg_win_en),
      .cfg_window    (cfg_window),
      .cfg_dil_n     (cfg_dil_n),
      .cfg_dil_d     (cfg_dil_d),
      .cfg_globals_n (cfg_globals_n),
      .cfg_globals   (cfg_globals),
      .cfg_tree_t    (cfg_tree_t),
      .setup_done    (setup_done),
      .cancel        (1'b0),
      .leaf_valid    (leaf_valid),
      .leaf_group    (leaf_group),
      .leaf_bits     (leaf_bits),
      .leaf_pop      (leaf_pop),
      .bitmap_done   (bitmap_done),
      .tok_valid     (tok_valid),
      .tok_take      (tok_take),
      .tok_page      (tok_page),
      .tok_idx       (tok_idx),
      .tok_count     (tok_count),
      .tok_visit     (tok_visit),
      .tok_last      (tok_last),
      .tok_tail      (tok_tail),
      .tok_end       (tok_end),
      .tok_j0        (tok_j0),
      .tok_block_only(tok_block_only),
      .busy          (busy)
  );

  // ---- Reset at the first cycle ----
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_n);
  end

  // ---- Job and header as the harness sees them ----
  logic         job;
  logic         len_zero;
  logic [ 13:0] qp;
  logic [  6:0] qcount;
  logic         append;
  logic         tree;
  logic [  4:0] tree_t;
  logic         cfg_seen;
  logic         win_en;
  logic [  7:0] window;
  logic [  6:0] dil_n;
  logic [  6:0] dil_d;
  logic [  3:0] globals_n;
  logic [111:0] globals;
  logic         done_seen;
  logic         setup_seen;
  logic         leaf_seen;
  logic [  7:0] leaf_group_last;
  logic         watch_leaf;
  logic         watch_sent;
  logic         qp_sent;
  logic         have_prev;
  logic [ 13:0] prev_page;
  logic         prev_block_only;
  logic [ 14:0] visits;
  logic         last_seen;
  logic         end_seen;
  logic [ 13:0] watch_q;

  wire          take = tok_valid && tok_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job        <= 1'b0;
      cfg_seen   <= 1'b0;
      done_seen  <= 1'b0;
      setup_seen <= 1'b0;
      leaf_seen  <= 1'b0;
      watch_leaf <= 1'b0;
      watch_sent <= 1'b0;
      qp_sent    <= 1'b0;
      have_prev  <= 1'b0;
      visits     <= '0;
      last_seen  <= 1'b0;
      end_seen   <= 1'b0;
    end else if (start_valid) begin
      job        <= 1'b1;
      len_zero   <= start_len_zero;
      qp         <= start_qp;
      qcount     <= start_qcount;
      append     <= start_append;
      tree       <= start_tree;
      cfg_seen   <= 1'b0;
      done_seen  <= 1'b0;
      setup_seen <= 1'b0;
      leaf_seen  <= 1'b0;
      watch_leaf <= 1'b0;
      watch_sent <= 1'b0;
      qp_sent    <= 1'b0;
      have_prev  <= 1'b0;
      visits     <= '0;
      last_seen  <= 1'b0;
      end_seen   <= 1'b0;
    end else begin
      if (cfg_valid) begin
        cfg_seen  <= 1'b1;
        win_en    <= cfg_win_en;
        window    <= cfg_window;
        dil_n     <= cfg_dil_n;
        dil_d     <= cfg_dil_d;
        globals_n <= cfg_globals_n;
        globals   <= cfg_globals;
        tree_t    <= cfg_tree_t;
      end
      if (bitmap_done) done_seen <= 1'b1;
      if (setup_done) setup_seen <= 1'b1;
      if (leaf_valid) begin
        leaf_seen       <= 1'b1;
        leaf_group_last <= leaf_group;
        if (leaf_group == watch[13:6] && leaf_bits[watch[5:0]]) watch_leaf <= 1'b1;
      end
      if (take) begin
        if (tok_visit) begin
          have_prev <= 1'b1;
          prev_page <= tok_page;
          prev_block_only <= tok_block_only;
          visits    <= visits + 1'b1;
          if (tok_page == watch) watch_sent <= 1'b1;
          if (tok_page == qp) qp_sent <= 1'b1;
        end
        if (tok_last) last_seen <= 1'b1;
        if (tok_end) end_seen <= 1'b1;
      end
    end
  end

  always @(posedge clk) watch_q <= watch;

  // ---- Reference set ----
  // Page p is selected when p <= qp and the window, a dilated step, a global
  // entry or a presented bitmap leaf names it, and visited when it is
  // selected or holds a token of a tree job's block. The query page stays
  // below 256, so the distance to it is taken on 8 bits.
  function automatic logic selected(input logic [13:0] page, input logic bitmap_hit);
    logic [13:0] distance;
    logic [ 7:0] near;
    logic        in_window;
    logic        in_dilated;
    logic        in_globals;
    distance = qp - page;
    near = distance[7:0];
    in_window = win_en && ({1'b0, page} + {7'd0, window} >= {1'b0, qp});
    in_dilated = dil_n != 7'd0 && near != 8'd0 && (near % {1'b0, dil_d}) == 8'd0 &&
        (near / {1'b0, dil_d}) <= {1'b0, dil_n};
    in_globals = 1'b0;
    for (int g = 0; g < GLOBALS; g++) begin
      if (g < globals_n && globals[14*g+:14] == page) in_globals = 1'b1;
    end
    selected = page <= qp && (in_window || in_dilated || in_globals || bitmap_hit);
  endfunction

  // The block starts below qp exactly when T exceeds the query page's count
  function automatic logic in_block(input logic [13:0] page);
    in_block = tree && !len_zero && (page == qp || (page + 14'd1 == qp && {2'd0, tree_t} > qcount));
  endfunction

  // j0 = 64 p - (LEN - T) = 64 (p - qp) + T - v on the block pages
  function automatic logic [6:0] block_j0(input logic [13:0] page);
    logic [6:0] jq;
    jq = {2'd0, tree_t} - qcount;
    if (!in_block(page)) block_j0 = J0_NONE;
    else if (page == qp) block_j0 = jq;
    else block_j0 = jq - 7'd64;
  endfunction

  wire watch_sel = selected(
      watch, watch_leaf || (leaf_valid && leaf_group == watch[13:6] && leaf_bits[watch[5:0]])
  );
  wire watch_ref = watch_sel || in_block(watch);

  // ---- Contract of setup, bitmap and output ----
  always @* begin
    if (started) assume (watch == watch_q);
    if (rst_n) begin

      // start only for an idle context
      assume (!start_valid || !busy && !tok_valid && (!job || end_seen));
      assume (!start_valid || start_len_zero || start_qp <= QP_MAX);
      assume (!start_valid || start_len_zero || (start_qcount >= 7'd1 && start_qcount <= 7'd64));
      assume (!start_valid || !start_tree || !start_len_zero);

      // one good header per job with LEN above 0
      assume (!cfg_valid || (job && !len_zero && !cfg_seen && !start_valid));
      assume (!cfg_valid || cfg_dil_n <= 7'd64);
      assume (!cfg_valid || cfg_dil_n == 7'd0 || (cfg_dil_d >= 7'd1 && cfg_dil_d <= 7'd64));
      assume (!cfg_valid || cfg_globals_n <= 4'd8);
      // window, block and leaves only in the leaves task
      assume (!cfg_valid || !WINDOW_ONLY || (cfg_dil_n == 7'd0 && cfg_globals_n == 4'd0));

      // T from 1 to 16 and at most LEN, which is 64 qp + v
      assume (!cfg_valid || !tree || (cfg_tree_t >= 5'd1 && cfg_tree_t <= 5'd16));
      assume (!cfg_valid || !tree || qp != 14'd0 || {2'd0, cfg_tree_t} <= qcount);
      assume (!setup_done || (cfg_seen && !start_valid));

      // nonzero leaves in ascending groups up to the query page, then done
      assume (!leaf_valid || (job && !len_zero && !start_valid && !done_seen && !bitmap_done));
      assume (!leaf_valid || leaf_group <= qp[13:6]);
      assume (!leaf_valid || leaf_bits != 64'd0);
      assume (!leaf_valid || leaf_group != qp[13:6] || (leaf_bits >> qp[5:0]) <= 64'd1);
      assume (!bitmap_done || (job && !len_zero && !start_valid));

      // the output takes only an offered token
      assume (!tok_take || tok_valid);
    end
  end

  // A leaf stays at the head of its queue until popped, and the next leaf
  // has a higher group.
  logic        head_held;
  logic [ 7:0] head_group;
  logic [63:0] head_bits;
  logic        setup_held;
  logic        done_held;

  always @(posedge clk) begin
    head_held  <= rst_n && leaf_valid && !leaf_pop && !start_valid;
    head_group <= leaf_group;
    head_bits  <= leaf_bits;
    setup_held <= rst_n && setup_done && !start_valid;
    done_held  <= rst_n && bitmap_done && !start_valid;
  end

  always @* begin
    if (rst_n && started) begin
      assume (!head_held || (leaf_valid && leaf_group == head_group && leaf_bits == head_bits));
      assume (head_held || !leaf_valid || !leaf_seen || leaf_group > leaf_group_last);
      assume (!setup_held || setup_done);
      assume (!done_held || bitmap_done);
    end
  end

  // ---- Order ----
  a_ascending :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || !have_prev || tok_page > prev_page);

  a_not_above_query :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || (!len_zero && tok_page <= qp));

  // ---- Exactly the reference set ----
  a_visited_only :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || tok_page != watch || watch_ref);

  a_visited_all :
  assert property (@(posedge clk) !rst_n || !take || !tok_end || len_zero || !watch_ref ||
                   watch_sent || (tok_visit && tok_page == watch));

  // No leaf can follow the end token, so every page of the reference set is
  // known when the end token leaves.
  a_end_after_leaves :
  assert property (@(posedge clk) !rst_n || !take || !tok_end || len_zero || done_seen || bitmap_done ||
                   (leaf_seen && leaf_group_last == qp[13:6] && !leaf_valid));

  // A leaf may name a page only before it is sent, or block_only would be
  // judged against a mask that was not yet complete.
  a_late_leaf :
  assert property (@(posedge clk) !rst_n || !leaf_valid || watch_leaf ||
                   leaf_group != watch[13:6] || !leaf_bits[watch[5:0]] || !watch_sent);

  // ---- Flags, index and count ----
  a_idx :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || tok_idx == visits);

  a_count :
  assert property (@(posedge clk) !rst_n || !take || !(tok_visit || tok_tail) ||
                   tok_count == ((tok_page == qp) ? qcount : 7'd64));

  a_last_final :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || !last_seen);

  a_last_top :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || !tok_last || !watch_ref ||
                   watch <= tok_page);

  a_last_given :
  assert property (@(posedge clk) !rst_n || !take || !tok_end || last_seen || (tok_visit && tok_last) ||
                   (visits == '0 && !tok_visit));

  a_end_once :
  assert property (@(posedge clk) !rst_n || !take || (job && !end_seen));

  a_end_flags :
  assert property (@(posedge clk) !rst_n || !take || tok_visit || (tok_end && !tok_last));

  a_end_visit :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || !tok_end || tok_last);

  a_tail :
  assert property (@(posedge clk) !rst_n || !take ||
                   tok_tail == (append && !len_zero && tok_page == qp && (tok_visit || tok_end)));

  a_tail_given :
  assert property (@(posedge clk) !rst_n || !take || !tok_end || !append || len_zero || qp_sent ||
                   tok_tail);

  a_len_zero :
  assert property (@(posedge clk) !rst_n || !take || !len_zero || (!tok_visit && !tok_tail && tok_end));

  // ---- Tree fields ----
  a_j0 :
  assert property (@(posedge clk) !rst_n || !take || tok_j0 == (tok_visit ? block_j0(
      tok_page
  ) : J0_NONE));

  a_block_only :
  assert property (@(posedge clk) !rst_n || !take || !tok_visit || tok_page != watch ||
                   tok_block_only == (tree && !watch_sel));

  a_block_only_visit :
  assert property (@(posedge clk) !rst_n || !take || tok_visit || !tok_block_only);

  // ---- Job state of the generator ----
  // Invariants that let the tree fields close by induction. They tie the
  // generator's phase and job registers to the harness view of the job.
  localparam logic [2:0] PH_IDLE = 3'd0;
  localparam logic [2:0] PH_WAIT = 3'd1;
  localparam logic [2:0] PH_PREP = 3'd2;
  localparam logic [2:0] PH_RUN = 3'd3;

  wire [6:0] view_jq = {2'd0, tree_t} - qcount;
  wire       view_low = {2'd0, tree_t} > qcount;

  a_job_idle :
  assert property (@(posedge clk) !rst_n || job || (dut.phase == PH_IDLE && !tok_valid));

  a_job_wait :
  assert property (@(posedge clk) !rst_n ||
                   (dut.phase == PH_WAIT) == (job && !len_zero && !cfg_seen) &&
                   (dut.phase != PH_WAIT || !tok_valid));

  a_job_setup :
  assert property (@(posedge clk) !rst_n || (dut.phase != PH_PREP && dut.phase != PH_RUN) ||
                   (job && !len_zero && cfg_seen));

  a_job_start :
  assert property (@(posedge clk) !rst_n || !job || (dut.qp == qp && dut.qp_previous == qp - 14'd1 &&
                   dut.qcount == qcount && dut.tree == tree));

  a_job_block :
  assert property (@(posedge clk) !rst_n || !job || len_zero || !cfg_seen ||
                   (dut.j0_qp == (tree ? view_jq : J0_NONE) &&
                    dut.j0_previous == ((tree && view_low) ? view_jq - 7'd64 : J0_NONE)));

  a_job_token :
  assert property (@(posedge clk) !rst_n || !tok_valid || (tok_visit ?
                   (job && !len_zero && cfg_seen && tok_j0 == block_j0(tok_page)) :
                   (tok_j0 == J0_NONE && !tok_block_only)));

  // ---- Reachability ----
  c_long_job :
  cover property (@(posedge clk) rst_n && take && tok_end && visits >= 15'd3 && leaf_seen && tok_tail);

  c_second_visit :
  cover property (@(posedge clk) rst_n && take && tok_visit && have_prev);

  c_end_after_visit :
  cover property (@(posedge clk) rst_n && take && tok_end && visits != '0);

  c_tree_job :
  cover property (@(posedge clk) rst_n && take && tok_end && tree && visits >= 15'd2 && tok_tail &&
                  have_prev && prev_block_only && prev_page + 14'd1 == qp);

endmodule
