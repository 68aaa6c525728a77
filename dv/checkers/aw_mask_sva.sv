// ============================================================================
// aw_mask_sva.sv : Page generator handshake and stream checker
// ============================================================================

module aw_mask_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         csr_start_valid,
    input logic [  1:0] csr_start_ctx,
    input logic [511:0] csr_start_desc,
    input logic         mask_rd_valid,
    input logic         fetch_rd_ready,
    input logic [ 47:0] mask_rd_addr,
    input logic [  4:0] mask_rd_beats,
    input logic [  1:0] mask_rd_ctx,
    input logic         mask_rd_urgent,
    input logic [  7:0] mask_rd_user,
    input logic         mask_rd_ahead,
    input logic         fetch_rd_valid,
    input logic [511:0] fetch_rd_data,
    input logic         fetch_rd_err,
    input logic [  1:0] fetch_rd_ctx,
    input logic [  7:0] fetch_rd_user,
    input logic [  3:0] fetch_rd_beat,
    input logic         mask_pg_valid,
    input logic         ptw_pg_ready,
    input logic [  1:0] mask_pg_ctx,
    input logic [ 13:0] mask_pg_page,
    input logic [ 14:0] mask_pg_idx,
    input logic [  6:0] mask_pg_count,
    input logic         mask_pg_visit,
    input logic         mask_pg_last,
    input logic         mask_pg_tail,
    input logic         mask_pg_end,
    input logic [  6:0] mask_pg_j0,
    input logic         mask_pg_block_only,
    input logic [  3:0] mask_hint_valid,
    input logic [ 55:0] mask_hint_page,
    input logic         sched_pgq_pop,
    input logic [  1:0] sched_pgq_pop_ctx,
    input logic [  3:0] sched_abort,
    input logic         mask_err_valid,
    input logic [  1:0] mask_err_ctx,
    input logic [  1:0] mask_err_code,
    input logic [ 19:0] mask_err_rank,
    input logic         mask_tree_valid,
    input logic [  1:0] mask_tree_ctx,
    input logic [255:0] mask_tree_rows,
    input logic [  3:0] mask_setup_done,
    input logic [  3:0] mask_ctx_busy,

    // Header and leaves inside the unit, bound by name
    input logic [  3:0] cfg_valid,
    input logic         cfg_win_en,
    input logic [  7:0] cfg_window,
    input logic [  6:0] cfg_dil_n,
    input logic [  6:0] cfg_dil_d,
    input logic [  3:0] cfg_globals_n,
    input logic [111:0] cfg_globals,
    input logic [  3:0] leaf_valid,
    input logic [ 31:0] leaf_group,
    input logic [255:0] leaf_bits,
    input logic [  3:0] leaf_pop,
    input logic [  3:0] bitmap_done
);

  localparam CTX = 4;
  localparam CREDITS = 4;

  wire         rd_fire = mask_rd_valid && fetch_rd_ready;
  wire         pg_fire = mask_pg_valid && ptw_pg_ready;
  wire  [47:0] rd_end = mask_rd_addr + {37'd0, mask_rd_beats, 6'd0} - 48'd1;

  // ---- Per-context stream state ----
  logic        started = 1'b0;
  int          credit                                                       [CTX];
  int          visits                                                       [CTX];
  int          last_page                                                    [CTX];
  bit          ended                                                        [CTX];
  bit          last_seen                                                    [CTX];
  int          qp                                                           [CTX];
  int          qcount                                                       [CTX];
  bit          append                                                       [CTX];
  bit          len_zero                                                     [CTX];
  bit          tree                                                         [CTX];
  int          job_len                                                      [CTX];

  int          len;

  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        credit[c] <= 0;
        ended[c]  <= 1'b1;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          len = int'(csr_start_desc[84:64]);
          credit[c]    <= CREDITS;
          visits[c]    <= 0;
          last_page[c] <= -1;
          ended[c]     <= 1'b0;
          last_seen[c] <= 1'b0;
          len_zero[c]  <= (len == 0);
          qp[c]        <= (len > 0) ? (len - 1) / 64 : 0;
          qcount[c]    <= (len > 0) ? len - 64 * ((len - 1) / 64) : 0;
          append[c]    <= csr_start_desc[87];
          tree[c]      <= csr_start_desc[86];
          job_len[c]   <= len;
        end else begin
          credit[c] <= credit[c] - int'(pg_fire && mask_pg_ctx == c) + int'(sched_pgq_pop && sched_pgq_pop_ctx == c);
          if (pg_fire && mask_pg_ctx == c) begin
            if (mask_pg_visit) begin
              visits[c]    <= visits[c] + 1;
              last_page[c] <= int'(mask_pg_page);
            end
            if (mask_pg_last) last_seen[c] <= 1'b1;
            if (mask_pg_end) ended[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mask_rd_valid,
        mask_pg_valid,
        mask_err_valid,
        mask_tree_valid,
        mask_setup_done,
        mask_ctx_busy
      }
  ))
  else $error("aw_mask: unknown control");

  // ---- Read requests ----
  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_rd_valid && !fetch_rd_ready |=> mask_rd_valid && $stable(
      {mask_rd_addr, mask_rd_beats, mask_rd_ctx, mask_rd_urgent, mask_rd_user, mask_rd_ahead}
  ))
  else $error("aw_mask: read request withdrawn or changed");

  a_rd_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_rd_valid |-> mask_rd_beats >= 1 && mask_rd_beats <= 16 && mask_rd_addr[5:0] == 6'd0 &&
      mask_rd_addr[47:12] == rd_end[47:12])
  else
    $error(
        "aw_mask: read burst %h x %0d is malformed or crosses 4 KiB", mask_rd_addr, mask_rd_beats
    );

  // ---- Descriptor extent ----
  // Lines 0 to 1 + qp / 512 (2 + qp / 512 with TREE) go out once each, in
  // ascending bursts that end after 16 lines, before a 4 KiB boundary or at
  // the last line.
  logic [47:0] mask_base [CTX];
  int          line_next [CTX];
  int          line_final[CTX];

  always @(posedge clk) begin
    int extent_len;
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        line_next[c]  <= 0;
        line_final[c] <= -1;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          extent_len = int'(csr_start_desc[84:64]);
          mask_base[c] <= csr_start_desc[367:320];
          line_next[c] <= 0;
          line_final[c] <= (extent_len > 0) ?
              1 + int'(csr_start_desc[86]) + (extent_len - 1) / (64 * 512) : -1;
        end else if (rd_fire && mask_rd_ctx == c) begin
          line_next[c] <= line_next[c] + int'(mask_rd_beats);
        end
      end
    end
  end

  // Arguments are sampled, while a function body would see this cycle's
  // updates, so the counters are passed in.
  function automatic int split_beats(logic [47:0] base, int first, int last);
    logic [47:0] addr = base + 48'(64 * first);
    int          beats = last - first + 1;
    if (beats > 16) beats = 16;
    if (beats > 64 - int'(addr[11:6])) beats = 64 - int'(addr[11:6]);
    return beats;
  endfunction

  a_rd_extent :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_fire |-> line_next[mask_rd_ctx] <= line_final[mask_rd_ctx] &&
      int'(mask_rd_user) == line_next[mask_rd_ctx] &&
      mask_rd_addr == mask_base[mask_rd_ctx] + 48'(64 * line_next[mask_rd_ctx]) &&
      int'(mask_rd_beats) == split_beats(
      mask_base[mask_rd_ctx], line_next[mask_rd_ctx], line_final[mask_rd_ctx]
  ))
  else
    $error(
        "aw_mask: ctx %0d read of %0d beats at %h from line %0d is not the next burst",
        mask_rd_ctx,
        mask_rd_beats,
        mask_rd_addr,
        mask_rd_user
    );

  a_rd_all_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mask_ctx_busy[0] || line_next[0] == line_final[0] + 1) &&
      (mask_ctx_busy[1] || line_next[1] == line_final[1] + 1) &&
      (mask_ctx_busy[2] || line_next[2] == line_final[2] + 1) &&
      (mask_ctx_busy[3] || line_next[3] == line_final[3] + 1))
  else $error("aw_mask: context idle with descriptor lines unread");

  // ---- Page tokens ----
  a_pg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_pg_valid && !ptw_pg_ready |=> mask_pg_valid && $stable(
      {mask_pg_ctx, mask_pg_page, mask_pg_idx, mask_pg_count, mask_pg_visit, mask_pg_last,
       mask_pg_tail, mask_pg_end, mask_pg_j0, mask_pg_block_only}
  ))
  else $error("aw_mask: token withdrawn or changed");

  a_pg_credit :
  assert property (@(posedge clk) disable iff (!rst_n) pg_fire |-> credit[mask_pg_ctx] > 0)
  else $error("aw_mask: ctx %0d token without credit", mask_pg_ctx);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit[0] <= CREDITS && credit[1] <= CREDITS && credit[2] <= CREDITS && credit[3] <= CREDITS)
  else $error("aw_mask: more pops than tokens");

  a_pg_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) pg_fire |-> !ended[mask_pg_ctx])
  else $error("aw_mask: ctx %0d token after its end token", mask_pg_ctx);

  a_pg_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_visit |-> int'(mask_pg_page) > last_page[mask_pg_ctx] &&
      int'(mask_pg_page) <= qp[mask_pg_ctx] && !last_seen[mask_pg_ctx] && !len_zero[mask_pg_ctx])
  else
    $error(
        "aw_mask: ctx %0d page %0d out of order or past the query page", mask_pg_ctx, mask_pg_page
    );

  a_pg_idx :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire |-> int'(mask_pg_idx) == visits[mask_pg_ctx])
  else
    $error(
        "aw_mask: ctx %0d idx %0d, %0d pages before it",
        mask_pg_ctx,
        mask_pg_idx,
        visits[mask_pg_ctx]
    );

  a_pg_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && (mask_pg_visit || mask_pg_tail) |->
      int'(mask_pg_count) == ((int'(mask_pg_page) == qp[mask_pg_ctx]) ? qcount[mask_pg_ctx] : 64))
  else $error("aw_mask: ctx %0d page %0d count %0d", mask_pg_ctx, mask_pg_page, mask_pg_count);

  a_pg_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire |-> mask_pg_tail == (append[mask_pg_ctx] && (mask_pg_visit || mask_pg_end) &&
      int'(mask_pg_page) == qp[mask_pg_ctx]))
  else
    $error(
        "aw_mask: ctx %0d tail flag wrong on page %0d (visit %0d end %0d qp %0d)",
        mask_pg_ctx,
        mask_pg_page,
        mask_pg_visit,
        mask_pg_end,
        qp[mask_pg_ctx]
    );

  a_pg_closing :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && !mask_pg_visit |-> mask_pg_end && !mask_pg_last)
  else $error("aw_mask: ctx %0d token without visit is not the last", mask_pg_ctx);

  a_pg_last_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_end && mask_pg_visit |-> mask_pg_last)
  else $error("aw_mask: ctx %0d end on a page that is not the last", mask_pg_ctx);

  a_pg_setup :
  assert property (@(posedge clk) disable iff (!rst_n) pg_fire |-> mask_setup_done[mask_pg_ctx])
  else $error("aw_mask: ctx %0d token before setup done", mask_pg_ctx);

  a_pg_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mask_pg_valid |-> mask_ctx_busy[mask_pg_ctx])
  else $error("aw_mask: ctx %0d token offered while not busy", mask_pg_ctx);

  // ---- Next token within four cycles ----
  // Cycles count while the context has set up, holds credit from before
  // this cycle's pop and sees the output ready with no other token moving.
  localparam int GAP_LIMIT = 4;
  int gap     [CTX];
  bit gap_open[CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < CTX; c++) begin
        gap[c]      <= 0;
        gap_open[c] <= 1'b0;
      end
    end else begin
      for (int c = 0; c < CTX; c++) begin
        if (csr_start_valid && csr_start_ctx == c) begin
          gap[c]      <= 0;
          gap_open[c] <= 1'b0;
        end else if (pg_fire && mask_pg_ctx == c) begin
          gap[c]      <= 0;
          gap_open[c] <= !mask_pg_end;
        end else if (sched_abort[c]) begin
          gap_open[c] <= 1'b0;
        end else if (gap_open[c] && mask_setup_done[c] && credit[c] > 0 && ptw_pg_ready &&
                     !pg_fire) begin
          gap[c] <= gap[c] + 1;
        end
      end
    end
  end

  a_pg_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      gap[0] < GAP_LIMIT && gap[1] < GAP_LIMIT && gap[2] < GAP_LIMIT && gap[3] < GAP_LIMIT)
  else $error("aw_mask: a context waited %0d cycles for its next token", GAP_LIMIT);

  // ---- Worst gap of the run ----
  int gap_worst = 0;
  int gap_tokens = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CTX; c++) if (gap[c] > gap_worst) gap_worst = gap[c];
      if (pg_fire && gap_open[mask_pg_ctx]) gap_tokens++;
    end
  end

  final
    $display(
        "aw_mask: worst gap %0d cycles over %0d timed tokens (a_pg_gap limit below %0d)",
        gap_worst,
        gap_tokens,
        GAP_LIMIT
    );

  // ---- Tree header and row words from the read bus ----
  localparam logic [6:0] J0_NONE = 7'h40;
  localparam logic [19:0] RANK_HEADER = {3'd1, 15'd0, 2'd0};

  wire [7:0] rd_line = fetch_rd_user + 8'(fetch_rd_beat);
  int        tree_t                                      [CTX];
  bit        header_in                                   [CTX];
  bit        rows_in                                     [CTX];
  bit        rows_bad                                    [CTX];
  bit        pulsed                                      [CTX];

  always @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      if (!rst_n || (csr_start_valid && csr_start_ctx == c)) begin
        tree_t[c]    <= 0;
        header_in[c] <= 1'b0;
        rows_in[c]   <= 1'b0;
        rows_bad[c]  <= 1'b0;
        pulsed[c]    <= 1'b0;
      end else begin
        if (fetch_rd_valid && fetch_rd_ctx == c && rd_line == 8'd0 && !fetch_rd_err) begin
          header_in[c] <= 1'b1;
          tree_t[c]    <= int'(fetch_rd_data[40:36]);
        end
        if (fetch_rd_valid && fetch_rd_ctx == c && rd_line == 8'd1 && tree[c]) begin
          rows_in[c]  <= !fetch_rd_err;
          rows_bad[c] <= fetch_rd_err;
        end
        if (mask_tree_valid && mask_tree_ctx == c) pulsed[c] <= 1'b1;
      end
    end
  end

  // T of the header: 1 to min(LEN, 16) with TREE, 0 without it. The
  // arguments are sampled, so a start in the same cycle does not show.
  function automatic bit t_legal(bit with_tree, int t, int length);
    if (!with_tree) return t == 0;
    return t >= 1 && t <= 16 && t <= length;
  endfunction

  a_tree_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_rd_valid && rd_line == 8'd1 && !fetch_rd_err && tree[fetch_rd_ctx] |=>
      mask_tree_valid && mask_tree_ctx == $past(
      fetch_rd_ctx
  ) && mask_tree_rows == $past(
      fetch_rd_data[255:0]
  ))
  else $error("aw_mask: line 1 of a tree job not passed on as row words in the next cycle");

  // The context of the pulse is compared outside $past, which would
  // otherwise take it from the cycle of the beat.
  a_tree_cause :
  assert property (@(posedge clk) disable iff (!rst_n) mask_tree_valid |-> $past(
      fetch_rd_valid && rd_line == 8'd1 && !fetch_rd_err
  ) && $past(
      fetch_rd_ctx
  ) == mask_tree_ctx && tree[mask_tree_ctx])
  else $error("aw_mask: row words of ctx %0d without line 1 of a tree job", mask_tree_ctx);

  a_tree_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_tree_valid |-> !pulsed[mask_tree_ctx] && !mask_setup_done[mask_tree_ctx])
  else $error("aw_mask: ctx %0d row words repeated or after setup done", mask_tree_ctx);

  a_tree_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mask_setup_done[0] || len_zero[0] || !tree[0] || pulsed[0]) &&
      (!mask_setup_done[1] || len_zero[1] || !tree[1] || pulsed[1]) &&
      (!mask_setup_done[2] || len_zero[2] || !tree[2] || pulsed[2]) &&
      (!mask_setup_done[3] || len_zero[3] || !tree[3] || pulsed[3]))
  else $error("aw_mask: tree job set up before its row words");

  a_setup_t :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mask_setup_done[0] || len_zero[0] || (header_in[0] && t_legal(
      tree[0], tree_t[0], job_len[0]
  ))) && (!mask_setup_done[1] || len_zero[1] || (header_in[1] && t_legal(
      tree[1], tree_t[1], job_len[1]
  ))) && (!mask_setup_done[2] || len_zero[2] || (header_in[2] && t_legal(
      tree[2], tree_t[2], job_len[2]
  ))) && (!mask_setup_done[3] || len_zero[3] || (header_in[3] && t_legal(
      tree[3], tree_t[3], job_len[3]
  ))))
  else $error("aw_mask: job set up with an illegal T");

  // The outcome of a tree job's header read waits for line 1, and an error
  // on line 1 outranks every check.
  a_err_tree_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_err_valid && tree[mask_err_ctx] && mask_err_rank == RANK_HEADER |->
      rows_in[mask_err_ctx] || rows_bad[mask_err_ctx])
  else $error("aw_mask: ctx %0d header outcome before line 1", mask_err_ctx);

  a_err_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_err_valid && tree[mask_err_ctx] && rows_bad[mask_err_ctx] |->
      mask_err_code == 2'd2 && mask_err_rank == RANK_HEADER)
  else
    $error(
        "aw_mask: ctx %0d line 1 error reported as %0d rank %h",
        $sampled(
            mask_err_ctx
        ),
        $sampled(
            mask_err_code
        ),
        $sampled(
            mask_err_rank
        )
    );

  a_err_tree_t :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_err_valid && tree[mask_err_ctx] && header_in[mask_err_ctx] && rows_in[mask_err_ctx] &&
      !t_legal(
      tree[mask_err_ctx], tree_t[mask_err_ctx], job_len[mask_err_ctx]
  ) |-> mask_err_code == 2'd3 && mask_err_rank == RANK_HEADER)
  else
    $error(
        "aw_mask: ctx %0d bad T reported as %0d rank %h",
        $sampled(
            mask_err_ctx
        ),
        $sampled(
            mask_err_code
        ),
        $sampled(
            mask_err_rank
        )
    );

  // ---- Reference set ----
  // The header and every presented leaf are kept per context, and a page is
  // in the reference set when the visited-page rule selects it.
  localparam int PAGES = 16384;
  localparam int GLOBALS = 8;

  bit win_en    [CTX];
  int window    [CTX];
  int dil_n     [CTX];
  int dil_d     [CTX];
  int globals_n [CTX];
  int globals   [CTX] [GLOBALS];
  bit leaf_page [CTX] [  PAGES];
  bit sent_page [CTX] [  PAGES];
  bit bitmap_end[CTX];
  int leaf_last [CTX];
  bit aborted   [CTX];

  always @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      if (csr_start_valid && csr_start_ctx == c) begin
        win_en[c]     <= 1'b0;
        dil_n[c]      <= 0;
        globals_n[c]  <= 0;
        bitmap_end[c] <= 1'b0;
        leaf_last[c]  <= -1;
        aborted[c]    <= 1'b0;
        for (int page = 0; page < PAGES; page++) begin
          leaf_page[c][page] <= 1'b0;
          sent_page[c][page] <= 1'b0;
        end
      end else if (rst_n) begin
        if (cfg_valid[c]) begin
          win_en[c]    <= cfg_win_en;
          window[c]    <= int'(cfg_window);
          dil_n[c]     <= int'(cfg_dil_n);
          dil_d[c]     <= int'(cfg_dil_d);
          globals_n[c] <= int'(cfg_globals_n);
          for (int g = 0; g < GLOBALS; g++) globals[c][g] <= int'(cfg_globals[14*g+:14]);
        end
        if (leaf_valid[c]) begin
          leaf_last[c] <= int'(leaf_group[8*c+:8]);
          for (int j = 0; j < 64; j++) begin
            if (leaf_bits[64*c+j]) leaf_page[c][64*int'(leaf_group[8*c+:8])+j] <= 1'b1;
          end
        end
        if (bitmap_done[c]) bitmap_end[c] <= 1'b1;
        if (sched_abort[c]) aborted[c] <= 1'b1;
        if (pg_fire && mask_pg_ctx == c && mask_pg_visit) sent_page[c][mask_pg_page] <= 1'b1;
      end
    end
  end

  // Rules 1 to 3: window, dilated and global pages
  function automatic bit rule_page(int c, int page);
    int distance = qp[c] - page;
    if (win_en[c] && page + window[c] >= qp[c]) return 1'b1;
    if (dil_n[c] > 0 && distance > 0 && distance % dil_d[c] == 0 && distance / dil_d[c] <= dil_n[c])
      return 1'b1;
    for (int g = 0; g < globals_n[c]; g++) begin
      if (globals[c][g] == page) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Rules 1 to 4: the pages that the mask itself selects
  function automatic bit selected(int c, int page);
    if (page < 0 || page > qp[c] || len_zero[c]) return 1'b0;
    return rule_page(c, page) || leaf_page[c][page];
  endfunction

  // Rule 5: the query page, and qp - 1 when the block starts below qp
  function automatic bit in_block(int c, int page);
    if (!tree[c] || len_zero[c]) return 1'b0;
    return page == qp[c] || (page == qp[c] - 1 && job_len[c] - tree_t[c] < 64 * qp[c]);
  endfunction

  function automatic bit visited(int c, int page);
    return selected(c, page) || in_block(c, page);
  endfunction

  function automatic logic [6:0] block_j0(int c, int page);
    return in_block(c, page) ? 7'(64 * page - (job_len[c] - tree_t[c])) : J0_NONE;
  endfunction

  // First page of the reference set from page 'from' on that was not sent,
  // counting the token in flight, or -1
  function automatic int missed(int c, int from);
    for (int page = from; page <= qp[c]; page++) begin
      if (visited(
              c, page
          ) && !sent_page[c][page] && !(mask_pg_visit && int'(mask_pg_page) == page)) begin
        return page;
      end
    end
    return -1;
  endfunction

  a_pg_j0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire |-> mask_pg_j0 == (mask_pg_visit ? block_j0(
      mask_pg_ctx, int'(mask_pg_page)
  ) : J0_NONE))
  else $error("aw_mask: ctx %0d page %0d j0 %0d", mask_pg_ctx, mask_pg_page, $signed(mask_pg_j0));

  a_pg_block_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire |-> mask_pg_block_only == (mask_pg_visit && tree[mask_pg_ctx] && !selected(
      mask_pg_ctx, int'(mask_pg_page)
  )))
  else
    $error(
        "aw_mask: ctx %0d page %0d block_only %0d", mask_pg_ctx, mask_pg_page, mask_pg_block_only
    );

  a_pg_reference :
  assert property (@(posedge clk) disable iff (!rst_n) pg_fire && mask_pg_visit |-> visited(
      mask_pg_ctx, int'(mask_pg_page)
  ))
  else $error("aw_mask: ctx %0d page %0d is not in the visited set", mask_pg_ctx, mask_pg_page);

  a_pg_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_end && !aborted[mask_pg_ctx] |-> missed(
      mask_pg_ctx, 0
  ) < 0)
  else $error("aw_mask: ctx %0d ended without page %0d", mask_pg_ctx, missed(mask_pg_ctx, 0));

  a_pg_last_top :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_visit && mask_pg_last |-> missed(
      mask_pg_ctx, int'(mask_pg_page) + 1
  ) < 0)
  else
    $error(
        "aw_mask: ctx %0d page %0d marked last below page %0d",
        mask_pg_ctx,
        mask_pg_page,
        missed(
            mask_pg_ctx, int'(mask_pg_page) + 1
        )
    );

  a_pg_end_after_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_end && !len_zero[mask_pg_ctx] |->
      bitmap_end[mask_pg_ctx] || bitmap_done[mask_pg_ctx] ||
      (leaf_last[mask_pg_ctx] == qp[mask_pg_ctx] / 64 && !leaf_valid[mask_pg_ctx]))
  else $error("aw_mask: ctx %0d ended before its bitmap leaves", mask_pg_ctx);

  a_pg_last_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_end |-> last_seen[mask_pg_ctx] || (mask_pg_visit && mask_pg_last) ||
      (visits[mask_pg_ctx] == 0 && !mask_pg_visit))
  else $error("aw_mask: ctx %0d ended without a last page", mask_pg_ctx);

  a_pg_tail_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && mask_pg_end && append[mask_pg_ctx] && !len_zero[mask_pg_ctx] |->
      mask_pg_tail || sent_page[mask_pg_ctx][qp[mask_pg_ctx]])
  else $error("aw_mask: ctx %0d ended without its tail page", mask_pg_ctx);

  a_pg_len_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pg_fire && len_zero[mask_pg_ctx] |-> !mask_pg_visit && !mask_pg_tail && mask_pg_end)
  else $error("aw_mask: ctx %0d token of a job without tokens", mask_pg_ctx);

  // ---- Leaf stream into the generators ----
  // The order proof takes these as assumptions on its leaf inputs. A
  // cancel pops the head without leaf_pop and ends the job's leaves, so an
  // aborted job is exempt.
  bit          leaf_held [CTX];
  logic [ 7:0] head_group[CTX];
  logic [63:0] head_bits [CTX];

  always @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      leaf_held[c]  <= rst_n && leaf_valid[c] && !leaf_pop[c] && !sched_abort[c] &&
          !(csr_start_valid && csr_start_ctx == c);
      head_group[c] <= leaf_group[8*c+:8];
      head_bits[c]  <= leaf_bits[64*c+:64];
    end
  end

  // A page that the query page's group holds above qp is masked off
  function automatic bit leaf_in_query(int c, int group, logic [63:0] bits);
    if (len_zero[c] || group > qp[c] / 64) return 1'b0;
    return group < qp[c] / 64 || (bits >> (qp[c] % 64)) <= 64'd1;
  endfunction

  // A leaf that names a page already sent would turn that page's
  // block_only flag wrong after the fact
  function automatic bit leaf_names_sent(int c, int group, logic [63:0] bits);
    for (int j = 0; j < 64; j++) begin
      if (bits[j] && sent_page[c][64*group+j]) return 1'b1;
    end
    return 1'b0;
  endfunction

  for (genvar c = 0; c < CTX; c++) begin : g_leaf
    wire        live = leaf_valid[c] && !aborted[c] && !sched_abort[c];
    wire [ 7:0] group = leaf_group[8*c+:8];
    wire [63:0] bits = leaf_bits[64*c+:64];

    a_leaf_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) live |-> bits != 64'd0)
    else $error("aw_mask: ctx %0d zero leaf of group %0d", c, group);

    a_leaf_in_query :
    assert property (@(posedge clk) disable iff (!rst_n) live |-> leaf_in_query(
        c, int'(group), bits
    ))
    else $error("aw_mask: ctx %0d leaf of group %0d names a page above qp %0d", c, group, qp[c]);

    a_leaf_ascending :
    assert property (@(posedge clk) disable iff (!rst_n)
        live && !leaf_held[c] |-> int'(group) > leaf_last[c])
    else $error("aw_mask: ctx %0d leaf group %0d after group %0d", c, group, leaf_last[c]);

    a_leaf_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        leaf_held[c] && !aborted[c] && !sched_abort[c] |->
        leaf_valid[c] && group == head_group[c] && bits == head_bits[c])
    else $error("aw_mask: ctx %0d leaf withdrawn or changed before its pop", c);

    a_leaf_before_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        live |-> !bitmap_end[c] && !bitmap_done[c])
    else $error("aw_mask: ctx %0d leaf of group %0d with or after bitmap done", c, group);

    a_leaf_late :
    assert property (@(posedge clk) disable iff (!rst_n)
        live && !leaf_held[c] |-> !leaf_names_sent(
        c, int'(group), bits
    ))
    else $error("aw_mask: ctx %0d leaf of group %0d names a page already sent", c, group);
  end

  // ---- First page hint ----
  // A hint names the smallest page that rules 1 to 3 and 5 select, once per
  // job and before the context's first token. It leaves a cycle after it is
  // formed, and setup may end in between.
  function automatic bit pattern(int c, int page);
    return rule_page(c, page) || in_block(c, page);
  endfunction

  function automatic int first_pattern(int c);
    for (int page = 0; page <= qp[c]; page++) begin
      if (pattern(c, page)) return page;
    end
    return -1;
  endfunction

  bit hint_seen [CTX];
  bit token_seen[CTX];

  always @(posedge clk) begin
    for (int c = 0; c < CTX; c++) begin
      if (!rst_n || (csr_start_valid && csr_start_ctx == c)) begin
        hint_seen[c]  <= 1'b0;
        token_seen[c] <= 1'b0;
      end else begin
        if (mask_hint_valid[c]) hint_seen[c] <= 1'b1;
        if (pg_fire && mask_pg_ctx == c) token_seen[c] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CTX; c++) begin : g_hint
    wire [13:0] hint = mask_hint_page[14*c+:14];

    a_hint_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_hint_valid[c] |-> int'(hint) == first_pattern(c))
    else $error("aw_mask: ctx %0d hint page %0d, first pattern page %0d", c, hint, first_pattern(c));

    a_hint_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        mask_hint_valid[c] |-> !hint_seen[c] && !token_seen[c] && !$past(mask_setup_done[c]) &&
        mask_ctx_busy[c])
    else $error("aw_mask: ctx %0d second hint, or hint after a token or setup", c);
  end

  // ---- Errors ----
  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_err_valid |-> mask_err_rank[19:17] == 3'd1 && mask_err_rank[1:0] == 2'd0 &&
      mask_err_rank[16:3] == 14'd0 && (mask_err_code == 2'd2 || mask_err_code == 2'd3))
  else $error("aw_mask: error code %0d rank %h", mask_err_code, mask_err_rank);

  a_err_no_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_err_valid |-> !mask_setup_done[mask_err_ctx])
  else $error("aw_mask: ctx %0d error after setup done", mask_err_ctx);

  // ---- Reset ----
  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |-> !mask_rd_valid && !mask_pg_valid && !mask_err_valid)
  else $error("aw_mask: valid in reset");

endmodule
