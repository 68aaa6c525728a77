// ============================================================================
// aw_smax_sva.sv : softmax stream order and bank ownership checker
// ============================================================================

module aw_smax_sva #(
    parameter VARIANT = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         qk_sc_wr_en,
    input logic [  1:0] qk_sc_wr_bank,
    input logic [  5:0] qk_sc_wr_addr,
    input logic [511:0] qk_sc_wr_data,
    input logic         qk_page_valid,
    input logic         smax_page_ready,
    input logic [  1:0] qk_page_bank,
    input logic         qk_page_skip,
    input logic [  1:0] qk_page_slot,
    input logic [  1:0] qk_page_ctx,
    input logic         qk_page_first,
    input logic         qk_page_last,
    input logic [  6:0] qk_page_count,
    input logic [ 31:0] qk_page_vscale,
    input logic [511:0] qk_page_max,
    input logic [255:0] qk_page_tree_rows,
    input logic [  6:0] qk_page_j0,
    input logic         qk_page_block_only,
    input logic [  3:0] sched_ctx_err,
    input logic         smax_bank_free,
    input logic [  1:0] smax_bank_free_id,
    input logic         smax_pg_valid,
    input logic         pv_pg_ready,
    input logic         smax_pg_skip,
    input logic [  1:0] smax_pg_slot,
    input logic [  1:0] smax_pg_ctx,
    input logic         smax_pg_first,
    input logic         smax_pg_last,
    input logic [  6:0] smax_pg_count,
    input logic [511:0] smax_pg_alpha,
    input logic [511:0] smax_pg_m,
    input logic         smax_p_valid,
    input logic         pv_p_ready,
    input logic [255:0] smax_p_data,
    input logic [ 15:0] smax_p_visible,
    input logic [  5:0] smax_p_token,
    input logic [511:0] smax_p_l,
    input logic         read_now,
    input logic [  1:0] cur_bank_q,
    input logic [  1:0] hdr_bank_q,
    input logic [  1:0] skip_bank_q,
    input logic [  1:0] max_bank_q,
    input logic         max_wait_q,
    input logic         same_wait_q,
    input logic [ 11:0] word_tag,
    input logic [ 11:0] select_tag,
    input logic [  1:0] power_bank,
    input logic [  1:0] recip_bank,
    input logic [  1:0] early_rescale_bank,
    input logic [  1:0] early_term_bank,
    input logic [  1:0] early_power_bank,
    input logic [ 11:0] lnew_tag
);

  localparam logic [31:0] NEG_INF = 32'hFF80_0000;
  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam logic [31:0] POS_ZERO = 32'h0000_0000;
  localparam int ROWS = 16;
  localparam int BANKS = 3;

  function automatic logic [1:0] bank_after(logic [1:0] bank);
    return (bank == 2'(BANKS - 1)) ? 2'd0 : bank + 2'd1;
  endfunction

  wire page_take = qk_page_valid && smax_page_ready;
  wire pg_take = smax_pg_valid && pv_pg_ready;
  wire p_take = smax_p_valid && pv_p_ready;

  function automatic logic [31:0] fp_max(logic [31:0] a, logic [31:0] b);
    logic [31:0] fa, fb, ka, kb;
    fa = (a[30:23] == 8'd0) ? {a[31], 31'd0} : a;
    fb = (b[30:23] == 8'd0) ? {b[31], 31'd0} : b;
    ka = fa[31] ? ~fa : {1'b1, fa[30:0]};
    kb = fb[31] ? ~fb : {1'b1, fb[30:0]};
    return (ka >= kb) ? fa : fb;
  endfunction

  function automatic logic fp32_finite(logic [31:0] value);
    return value[30:23] != 8'hFF;
  endfunction

  // NaN or positive infinity: anything but a finite value or negative infinity
  function automatic logic fp32_wild_max(logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value != NEG_INF);
  endfunction

  // Row visibility of token t below count, from the page's tree fields
  function automatic logic [15:0] visible_rule(logic [5:0] token, logic [6:0] count,
                                               logic [255:0] rows, logic [6:0] j0,
                                               logic block_only);
    logic [15:0] visible;
    int node;
    node = int'(token) + int'($signed(j0));
    for (int row = 0; row < ROWS; row++) begin
      if ({1'b0, token} >= count) visible[row] = 1'b0;
      else if (node >= 0) visible[row] = rows[16*row+(node%16)];
      else visible[row] = !block_only;
    end
    return visible;
  endfunction

  function automatic logic [255:0] row_mask16(logic [15:0] rows);
    logic [255:0] mask;
    for (int row = 0; row < ROWS; row++) mask[16*row+:16] = {16{rows[row]}};
    return mask;
  endfunction

  function automatic logic fp32_nan(logic [31:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
  endfunction

  // The row checks below look only at the rows set in rows
  function automatic logic any_fp32_nan(logic [511:0] values, logic [15:0] rows);
    for (int row = 0; row < ROWS; row++) begin
      if (rows[row] && fp32_nan(values[32*row+:32])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic any_bf16_above_one(logic [255:0] values, logic [15:0] rows);
    for (int row = 0; row < ROWS; row++) begin
      if (rows[row] && values[16*row+:16] != 16'h8000 &&
          (values[16*row+15] || values[16*row+:15] > 15'h3F80)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic any_bf16_nan(logic [255:0] values, logic [15:0] rows);
    for (int row = 0; row < ROWS; row++) begin
      if (rows[row] && (values[16*row+7+:8] == 8'hFF) && (values[16*row+:7] != 7'd0)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // In the 8-bit variants the V scale enters the weight and the row-sum term
  // of every row that sees a token. Zero (subnormals read as zero) and
  // magnitudes from 2^-64 to 2^64 keep both finite.
  function automatic logic vscale_in_range(logic [31:0] scale);
    return (VARIANT == 0) || (scale[30:23] == 8'd0) ||
        ((scale[30:23] >= 8'd63) && (scale[30:23] <= 8'd190));
  endfunction

  // ---- Reset ----
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !smax_page_ready && !smax_pg_valid && !smax_p_valid && !smax_bank_free)
  else $error("aw_smax: port active in reset");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {smax_page_ready, smax_bank_free, smax_pg_valid, smax_p_valid}
  ))
  else $error("aw_smax: unknown control");

  // ---- Handshakes ----
  a_pg_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_pg_valid && !pv_pg_ready |=> smax_pg_valid && $stable(
      {smax_pg_slot, smax_pg_ctx,
      smax_pg_first, smax_pg_last, smax_pg_count, smax_pg_alpha, smax_pg_m}
  ))
  else $error("aw_smax: page header withdrawn or changed before ready");

  a_p_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_p_valid && !pv_p_ready |=> smax_p_valid && $stable(
      {smax_p_data, smax_p_visible, smax_p_token, smax_p_l}
  ))
  else $error("aw_smax: weights withdrawn or changed before ready");

  // ---- Bank ownership ----
  // A skipped page (by aw_qk, or because its job is in error) is returned
  // unread and leaves the running state of every context as it was.
  logic [BANKS-1:0] held;
  logic [BANKS-1:0] skipped;
  logic [1:0] expect_bank;
  logic [15:0] wild[BANKS][64];
  logic [511:0] page_max[BANKS];
  logic [6:0] page_count[BANKS];
  logic [255:0] page_rows[BANKS];
  logic [6:0] page_j0[BANKS];
  logic page_block_only[BANKS];
  logic [15:0] page_rows_seen[BANKS];
  logic [15:0] good[BANKS];
  logic [15:0] ctx_good[4];
  logic [511:0] m_seen[4];
  logic [6:0] reads[BANKS];
  wire take_skip = page_take && (qk_page_skip || sched_ctx_err[qk_page_ctx]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held        <= '0;
      skipped     <= '0;
      expect_bank <= 2'd0;
      for (int ctx = 0; ctx < 4; ctx++) ctx_good[ctx] <= '0;
      for (int bank = 0; bank < BANKS; bank++) reads[bank] <= '0;
    end else begin
      if (read_now) reads[cur_bank_q] <= reads[cur_bank_q] + 7'd1;
      if (qk_sc_wr_en) begin
        for (int row = 0; row < ROWS; row++) begin
          wild[qk_sc_wr_bank][qk_sc_wr_addr][row] <= !fp32_finite(qk_sc_wr_data[32*row+:32]);
        end
      end
      if (page_take) begin
        // A row stays good while every score that it sees is finite, because
        // a hidden or tail score is negative infinity. A row that sees
        // nothing of the page has a maximum of negative infinity, and its
        // weights and sums do not depend on the V scale.
        logic [15:0] page_good;
        logic [15:0] page_seen;
        logic [15:0] visible;
        page_good = qk_page_first ? 16'hFFFF : ctx_good[qk_page_ctx];
        page_seen = '0;
        for (int token = 0; token < 64; token++) begin
          visible = visible_rule(
              6'(token), qk_page_count, qk_page_tree_rows, qk_page_j0, qk_page_block_only
          );
          page_seen = page_seen | visible;
          page_good = page_good & ~(wild[qk_page_bank][token] & visible);
        end
        for (int row = 0; row < ROWS; row++) begin
          if (fp32_wild_max(qk_page_max[32*row+:32])) page_good[row] = 1'b0;
        end
        if (!vscale_in_range(qk_page_vscale)) page_good = page_good & ~page_seen;
        held[qk_page_bank]            <= 1'b1;
        skipped[qk_page_bank]         <= take_skip;
        reads[qk_page_bank]           <= '0;
        expect_bank                   <= bank_after(qk_page_bank);
        page_max[qk_page_bank]        <= qk_page_max;
        page_count[qk_page_bank]      <= qk_page_count;
        page_rows[qk_page_bank]       <= qk_page_tree_rows;
        page_j0[qk_page_bank]         <= qk_page_j0;
        page_block_only[qk_page_bank] <= qk_page_block_only;
        page_rows_seen[qk_page_bank]  <= page_seen;
        good[qk_page_bank]            <= page_good;
        if (!take_skip) ctx_good[qk_page_ctx] <= page_good;
      end
      if (smax_bank_free) held[smax_bank_free_id] <= 1'b0;
    end
  end

  a_no_write_to_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) qk_sc_wr_en |-> !held[qk_sc_wr_bank])
  else $error("aw_smax: score write to bank %0d while it is read", qk_sc_wr_bank);

  a_free_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) smax_bank_free |-> held[smax_bank_free_id])
  else $error("aw_smax: bank %0d returned while not held", smax_bank_free_id);

  a_read_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> held[cur_bank_q])
  else $error("aw_smax: score read of bank %0d that it does not hold", cur_bank_q);

  a_free_after_last_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_bank_free |-> reads[smax_bank_free_id] == (skipped[smax_bank_free_id] ? 7'd0 : 7'd64))
  else
    $error(
        "aw_smax: bank %0d returned after %0d of 64 reads",
        smax_bank_free_id,
        reads[smax_bank_free_id]
    );

  a_banks_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_take |-> (qk_page_bank == expect_bank) && !held[qk_page_bank])
  else $error("aw_smax: page taken on bank %0d out of turn", qk_page_bank);

  // ---- Header then 64 tokens ----
  logic       streaming;
  logic [5:0] next_token;
  logic [1:0] header_bank;
  logic [1:0] stream_bank;
  logic [1:0] stream_ctx;
  logic       stream_first;
  logic [15:0] stream_good;
  logic [511:0] l_seen[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming   <= 1'b0;
      next_token  <= '0;
      header_bank <= 2'd0;
      stream_good <= '0;
    end else begin
      if (pg_take) begin
        streaming   <= !smax_pg_skip;
        next_token  <= '0;
        header_bank <= bank_after(header_bank);
        stream_bank <= header_bank;
        stream_ctx <= smax_pg_ctx;
        stream_first <= smax_pg_first;
        stream_good <= good[header_bank];
        if (!smax_pg_skip) m_seen[smax_pg_ctx] <= smax_pg_m;
      end
      if (p_take) begin
        next_token <= smax_p_token + 6'd1;
        if (&smax_p_token) begin
          streaming <= 1'b0;
          l_seen[stream_ctx] <= smax_p_l;
        end
      end
    end
  end

  a_header_between_pages :
  assert property (@(posedge clk) disable iff (!rst_n) smax_pg_valid |-> !streaming)
  else $error("aw_smax: page header offered inside a page");

  a_skip_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_pg_valid |-> smax_pg_skip == skipped[header_bank])
  else $error("aw_smax: page header skip flag differs from its take");

  a_tokens_after_header :
  assert property (@(posedge clk) disable iff (!rst_n) smax_p_valid |-> streaming)
  else $error("aw_smax: weights offered before their page header");

  a_tokens_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) smax_p_valid |-> smax_p_token == next_token)
  else $error("aw_smax: token %0d offered, %0d expected", smax_p_token, next_token);

  // ---- Running maximum and alpha ----
  logic [511:0] m_expect;
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      m_expect[32*row+:32] = fp_max(smax_pg_first ? NEG_INF : m_seen[smax_pg_ctx][32*row+:32],
                                    page_max[header_bank][32*row+:32]);
    end
  end

  a_max_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_pg_valid && !smax_pg_skip |-> smax_pg_m == m_expect)
  else $error("aw_smax: running maximum is not max(old, page maximum)");

  for (genvar row = 0; row < ROWS; row++) begin : g_alpha
    a_alpha_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        smax_pg_valid && !smax_pg_skip && !smax_pg_first &&
        (smax_pg_m[32*row+:32] == m_seen[smax_pg_ctx][32*row+:32]) |->
        smax_pg_alpha[32*row+:32] == ONE)
    else $error("aw_smax: alpha of row %0d is not 1 with an unchanged maximum", row);
  end

  // ---- Tree visibility and hidden weights ----
  // The checker forms the vector from the fields taken with the page and
  // judges the weights by its own vector, not by the one sent.
  wire [15:0] visible_expect = visible_rule(
      smax_p_token,
      page_count[stream_bank],
      page_rows[stream_bank],
      page_j0[stream_bank],
      page_block_only[stream_bank]
  );

  a_visible_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_p_valid |-> smax_p_visible == visible_expect)
  else
    $error(
        "aw_smax: token %0d visibility %h, %h expected",
        $sampled(smax_p_token),
        $sampled(smax_p_visible),
        $sampled(visible_expect)
    );

  a_hidden_weight_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_p_valid |-> (smax_p_data & ~row_mask16(visible_expect)) == 256'd0)
  else $error("aw_smax: nonzero weight of a hidden row (token %0d)", $sampled(smax_p_token));

  // ---- Rows that see nothing of a page ----
  // m and l leave the page as they came, or at the start values on a first
  // page. A row is judged by its visibility, not by a page maximum of
  // negative infinity, which a row that sees only negative infinite scores
  // also has.
  for (genvar row = 0; row < ROWS; row++) begin : g_empty_row
    a_empty_row_m :
    assert property (@(posedge clk) disable iff (!rst_n)
        smax_pg_valid && !smax_pg_skip && !page_rows_seen[header_bank][row] |->
        smax_pg_m[32*row+:32] == (smax_pg_first ? NEG_INF : m_seen[smax_pg_ctx][32*row+:32]))
    else $error("aw_smax: m of row %0d changed by a page it sees nothing of", row);

    a_empty_row_alpha :
    assert property (@(posedge clk) disable iff (!rst_n)
        smax_pg_valid && !smax_pg_skip && !page_rows_seen[header_bank][row] |->
        smax_pg_alpha[32*row+:32] == ONE)
    else $error("aw_smax: alpha of row %0d is not 1 on a page it sees nothing of", row);

    // A NaN sum need not keep its bits, and only comes from a row that is
    // outside the range.
    a_empty_row_l :
    assert property (@(posedge clk) disable iff (!rst_n)
        smax_p_valid && (&smax_p_token) && !page_rows_seen[stream_bank][row] &&
        (stream_first || !fp32_nan(l_seen[stream_ctx][32*row+:32])) |->
        smax_p_l[32*row+:32] == (stream_first ? POS_ZERO : l_seen[stream_ctx][32*row+:32]))
    else $error("aw_smax: l of row %0d changed by a page it sees nothing of", row);
  end

  // ---- No NaN from finite scores ----
  // Each row is judged alone, by the scores that it sees and, in the 8-bit
  // variants, the V scale of each page on which it sees a token.
  a_header_no_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_pg_valid && !smax_pg_skip |-> !any_fp32_nan(
      smax_pg_alpha, good[header_bank]
  ) && !any_fp32_nan(
      smax_pg_m, good[header_bank]
  ))
  else $error("aw_smax: NaN in page header from finite scores");

  a_weights_no_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_p_valid |-> !any_bf16_nan(
      smax_p_data, stream_good
  ))
  else $error("aw_smax: NaN weight from finite scores (token %0d)", $sampled(smax_p_token));

  // In the 8-bit variants the weight carries the V scale, so only -B16 weights
  // are P itself
  if (VARIANT == 0) begin : g_weight_range
    a_weights_in_unit :
    assert property (@(posedge clk) disable iff (!rst_n)
        smax_p_valid |-> !any_bf16_above_one(
        smax_p_data, stream_good
    ))
    else
      $error(
          "aw_smax: weight outside 0 to 1 from finite scores (token %0d)", $sampled(smax_p_token)
      );
  end

  a_sums_no_nan :
  assert property (@(posedge clk) disable iff (!rst_n)
      smax_p_valid && (&smax_p_token) |-> !any_fp32_nan(
      smax_p_l, stream_good
  ))
  else $error("aw_smax: NaN row sum from finite scores");

  // ---- Page fields held while their tags are in flight ----
  // A take rewrites the page fields of its bank. Every tag passes word_tag
  // and, as the lanes never stall, lnew_tag a fixed number of cycles later,
  // so no tag of the taken bank may lie between the two.
  logic [5:0] in_flight[BANKS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) in_flight[bank] <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        in_flight[bank] <= in_flight[bank] + 6'(word_tag[0] && (word_tag[3:2] == 2'(bank))) -
            6'(lnew_tag[0] && (lnew_tag[3:2] == 2'(bank)));
      end
    end
  end

  a_fields_held_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_take |-> (in_flight[qk_page_bank] == '0) &&
      !(word_tag[0] && (word_tag[3:2] == qk_page_bank)))
  else
    $error("aw_smax: page taken on bank %0d while its tags are in flight", $sampled(qk_page_bank));

  // ---- Score bank numbers ----
  // The page fields are arrays of three, indexed by two-bit bank numbers.
  // The tags reset to bank 0 and take their bank from cur_bank_q, so their
  // banks are checked in every cycle. max_bank_q has no reset and is
  // checked only while the maxima are formed and stored.
  a_bank_registers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_bank_q < 2'(BANKS) && hdr_bank_q < 2'(BANKS) && skip_bank_q < 2'(BANKS))
  else $error("aw_smax: bank register past bank %0d", BANKS - 1);

  a_max_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      max_wait_q || same_wait_q |-> max_bank_q < 2'(BANKS))
  else $error("aw_smax: maxima stored past bank %0d", BANKS - 1);

  a_tag_banks_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_tag[3:2] < 2'(BANKS) && select_tag[3:2] < 2'(BANKS) && power_bank < 2'(BANKS) &&
      recip_bank < 2'(BANKS) && early_rescale_bank < 2'(BANKS) && early_term_bank < 2'(BANKS) &&
      early_power_bank < 2'(BANKS) && lnew_tag[3:2] < 2'(BANKS))
  else $error("aw_smax: tag bank past bank %0d", BANKS - 1);

  a_port_banks_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!qk_sc_wr_en || qk_sc_wr_bank < 2'(BANKS)) && (!qk_page_valid || qk_page_bank < 2'(BANKS)) &&
      (!smax_bank_free || smax_bank_free_id < 2'(BANKS)))
  else $error("aw_smax: bank number past bank %0d at a port", BANKS - 1);

  c_stream_stall :
  cover property (@(posedge clk) disable iff (!rst_n) smax_p_valid && !pv_p_ready);

  c_hidden_row :
  cover property (@(posedge clk) disable iff (!rst_n) p_take && (smax_p_visible != 16'hFFFF) &&
      (smax_p_visible != 16'h0000));

  wire unused = ^{qk_page_slot, qk_page_last, qk_page_vscale, smax_pg_slot, smax_pg_last,
                  smax_pg_count};

endmodule
