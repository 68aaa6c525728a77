// ============================================================================
// aw_qk_sva.sv : score array handshake and bank ownership checker
// ============================================================================

module aw_qk_sva #(
    parameter VARIANT = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         sched_slot_valid,
    input logic         qk_slot_ready,
    input logic [  1:0] sched_slot_id,
    input logic [  1:0] sched_slot_ctx,
    input logic         sched_slot_first,
    input logic         sched_slot_last,
    input logic [  6:0] sched_slot_count,
    input logic [  6:0] sched_slot_j0,
    input logic         sched_slot_block_only,
    input logic [ 31:0] sched_slot_scale,
    input logic [ 31:0] sched_slot_kscale,
    input logic [ 31:0] sched_slot_vscale,
    input logic [  7:0] kvbuf_k_ready,
    input logic [  7:0] kvbuf_k_err,
    input logic [  3:0] sched_ctx_err,
    input logic         mask_tree_valid,
    input logic [  1:0] mask_tree_ctx,
    input logic [255:0] mask_tree_rows,
    input logic         qk_buf_rd_en,
    input logic [  1:0] qk_buf_rd_slot,
    input logic [  7:0] qk_buf_rd_addr,
    input logic [511:0] kvbuf_k_rdata,
    input logic         qk_k_release,
    input logic [  1:0] qk_k_release_slot,
    input logic [  1:0] qk_k_release_part,
    input logic         qk_k_release_drop,
    input logic         qk_q_rd_en,
    input logic [  7:0] qk_q_rd_addr,
    input logic         sched_q_rd_gnt,
    input logic         sched_q_rd_valid,
    input logic [511:0] sched_q_rd_data,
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
    input logic [255:0] qk_page_tree_rows,
    input logic [  6:0] qk_page_j0,
    input logic         qk_page_block_only,
    input logic [511:0] qk_page_max,
    input logic         smax_bank_free,
    input logic [  1:0] smax_bank_free_id,
    input logic [  1:0] cur_bank_q,
    input logic [  1:0] next_bank_q,
    input logic [  1:0] hand_bank_q,
    input logic [  1:0] score_bank_q,
    input logic [  1:0] release_bank,
    input logic [  1:0] mask_bank
);

  localparam logic [31:0] NEG_INF = 32'hFF80_0000;
  localparam int ROWS = 16;
  localparam int BANKS = 3;
  localparam int SLOTS = 4;
  localparam int QTR_BIT = (VARIANT != 0) ? 6 : 7;
  localparam logic [8:0] K0_END = (VARIANT != 0) ? 9'd64 : 9'd128;
  localparam logic [8:0] K1_END = (VARIANT != 0) ? 9'd128 : 9'd256;

  wire slot_take = sched_slot_valid && qk_slot_ready;
  wire page_take = qk_page_valid && smax_page_ready;

  // ---- Ordered FP32 maximum, subnormals read as zero ----
  function automatic logic [31:0] fp_max(logic [31:0] a, logic [31:0] b);
    logic [31:0] fa, fb, ka, kb;
    fa = (a[30:23] == 8'd0) ? {a[31], 31'd0} : a;
    fb = (b[30:23] == 8'd0) ? {b[31], 31'd0} : b;
    ka = fa[31] ? ~fa : {1'b1, fa[30:0]};
    kb = fb[31] ? ~fb : {1'b1, fb[30:0]};
    return (ka >= kb) ? fa : fb;
  endfunction

  // ---- Reset ----
  // The first edge is skipped, because a two-state random start can hold
  // rst_n low without a falling edge.
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_reset_closed :
  assert property (@(posedge clk) started && !rst_n |->
      !qk_slot_ready && !qk_page_valid && !qk_buf_rd_en && !qk_q_rd_en && !qk_sc_wr_en &&
      !qk_k_release)
  else $error("aw_qk: port active in reset");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {qk_slot_ready, qk_buf_rd_en, qk_k_release, qk_q_rd_en, qk_sc_wr_en, qk_page_valid}
  ))
  else $error("aw_qk: unknown control");

  // ---- Handshakes ----
  a_page_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid && !smax_page_ready |=> qk_page_valid && $stable(
      {qk_page_bank,
      qk_page_slot, qk_page_ctx, qk_page_first, qk_page_last, qk_page_count, qk_page_vscale,
      qk_page_tree_rows, qk_page_j0, qk_page_block_only, qk_page_max}
  ))
  else $error("aw_qk: page hand-over withdrawn or changed before ready");

  a_q_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_q_rd_en && !sched_q_rd_gnt |=> qk_q_rd_en && $stable(
      qk_q_rd_addr
  ))
  else $error("aw_qk: Q request withdrawn or changed before grant");

  a_slot_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_slot_valid && !qk_slot_ready |=> sched_slot_valid && $stable(
      {sched_slot_id,
      sched_slot_ctx, sched_slot_first, sched_slot_last, sched_slot_count, sched_slot_j0,
      sched_slot_block_only, sched_slot_scale, sched_slot_kscale, sched_slot_vscale}
  ))
  else $error("aw_qk: slot entry withdrawn or changed before ready");

  // ---- K quarter ownership ----
  // Per slot: taken by aw_qk and not yet fully released, the parts released,
  // a drop seen and the next word address to read. A slot holds one page at
  // a time, so the slot names the page.
  wire rd_part = qk_buf_rd_addr[QTR_BIT];
  wire [2:0] rd_qtr = {qk_buf_rd_slot, rd_part};
  wire plain_release = qk_k_release && !qk_k_release_drop;
  wire drop_release = qk_k_release && qk_k_release_drop;

  logic [SLOTS-1:0] taken;
  logic [1:0] released[SLOTS];
  logic [SLOTS-1:0] dropped;
  logic [8:0] read_next[SLOTS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken   <= '0;
      dropped <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        released[slot]  <= '0;
        read_next[slot] <= '0;
      end
    end else begin
      if (qk_buf_rd_en) read_next[qk_buf_rd_slot] <= {1'b0, qk_buf_rd_addr} + 9'd1;
      if (qk_k_release) begin
        released[qk_k_release_slot] <= released[qk_k_release_slot] | qk_k_release_part;
        if (qk_k_release_drop) dropped[qk_k_release_slot] <= 1'b1;
        if ((released[qk_k_release_slot] | qk_k_release_part) == 2'b11)
          taken[qk_k_release_slot] <= 1'b0;
      end
      if (slot_take) begin
        taken[sched_slot_id]     <= 1'b1;
        released[sched_slot_id]  <= '0;
        dropped[sched_slot_id]   <= 1'b0;
        read_next[sched_slot_id] <= '0;
      end
    end
  end

  // Last word of a quarter read in this cycle or the one before, whose data
  // has not arrived yet
  wire rd_last_word = qk_buf_rd_en && (&qk_buf_rd_addr[QTR_BIT-1:0]);
  logic last_word_q;
  logic [2:0] last_word_qtr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q     <= 1'b0;
      last_word_qtr_q <= '0;
    end else begin
      last_word_q     <= rd_last_word;
      last_word_qtr_q <= rd_qtr;
    end
  end

  wire [1:0] data_pending;

  for (genvar part = 0; part < 2; part++) begin : g_pending
    assign data_pending[part] = (rd_last_word && rd_qtr == {qk_k_release_slot, 1'(part)}) ||
        (last_word_q && last_word_qtr_q == {qk_k_release_slot, 1'(part)});
  end

  // Drop conditions of each slot's page in the cycle before, for its K0
  // (either quarter in error or the job in error) and its K1. A quarter's
  // first read follows the decision taken on them.
  logic [1:0] slot_ctx[SLOTS];
  logic [SLOTS-1:0] drop_k0_q;
  logic [SLOTS-1:0] drop_k1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_k0_q <= '0;
      drop_k1_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) slot_ctx[slot] <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        automatic logic [1:0] ctx = (slot_take && sched_slot_id == 2'(slot)) ?
            sched_slot_ctx : slot_ctx[slot];
        drop_k0_q[slot] <= sched_ctx_err[ctx] || (|kvbuf_k_err[2*slot+:2]);
        drop_k1_q[slot] <= sched_ctx_err[ctx] || kvbuf_k_err[2*slot+1];
      end
      if (slot_take) slot_ctx[sched_slot_id] <= sched_slot_ctx;
    end
  end

  // Pages are read in the order of their entries. A page leaves the order
  // after its last read or with its drop release, which may come in the
  // cycle of the next page's first read.
  logic [1:0] order[SLOTS];
  logic [2:0] order_count;
  wire head_dropped = order_count != 0 && drop_release && qk_k_release_slot == order[0];
  wire [1:0] read_slot_expected = head_dropped ? order[1] : order[0];
  wire [2:0] order_left = order_count - 3'(head_dropped);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_count <= '0;
    end else begin
      automatic logic [2:0] count = order_count;
      if (head_dropped ||
          (qk_buf_rd_en && {1'b0, qk_buf_rd_addr} == K1_END - 9'd1 && count != 0)) begin
        for (int entry = 0; entry < SLOTS - 1; entry++) order[entry] <= order[entry+1];
        count = count - 3'd1;
      end
      if (slot_take && count < 3'(SLOTS)) begin
        order[count[1:0]] <= sched_slot_id;
        count = count + 3'd1;
      end
      order_count <= count;
    end
  end

  // Error flags are set only on computing quarters
  a_err_only_computing :
  assert property (@(posedge clk) disable iff (!rst_n) (kvbuf_k_err & ~kvbuf_k_ready) == '0)
  else $error("aw_qk: K error flag on a quarter that is not computing");

  a_read_computing_half :
  assert property (@(posedge clk) disable iff (!rst_n) qk_buf_rd_en |-> kvbuf_k_ready[rd_qtr])
  else $error("aw_qk: K read of slot %0d part %0d, which is not computing", qk_buf_rd_slot, rd_part);

  a_no_read_of_error_half :
  assert property (@(posedge clk) disable iff (!rst_n) qk_buf_rd_en |-> !kvbuf_k_err[rd_qtr])
  else $error("aw_qk: K read of slot %0d part %0d, closed with an error", qk_buf_rd_slot, rd_part);

  a_read_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_buf_rd_en |-> order_left != 0 && qk_buf_rd_slot == read_slot_expected &&
                       taken[qk_buf_rd_slot])
  else $error("aw_qk: K read of slot %0d, not the page in turn", qk_buf_rd_slot);

  a_read_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_buf_rd_en |-> {1'b0, qk_buf_rd_addr} == read_next[qk_buf_rd_slot] &&
                       {1'b0, qk_buf_rd_addr} < K1_END)
  else $error("aw_qk: K read of word %0d out of order", qk_buf_rd_addr);

  a_no_start_when_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_buf_rd_en && qk_buf_rd_addr[QTR_BIT-1:0] == '0 |->
          !(rd_part ? drop_k1_q[qk_buf_rd_slot] : drop_k0_q[qk_buf_rd_slot]))
  else $error("aw_qk: K read of slot %0d part %0d started under a drop condition", qk_buf_rd_slot,
              rd_part);

  a_no_read_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_buf_rd_en |-> !dropped[qk_buf_rd_slot] && !released[qk_buf_rd_slot][rd_part])
  else $error("aw_qk: K read of slot %0d after its release or drop", qk_buf_rd_slot);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_k_release |-> taken[qk_k_release_slot] && qk_k_release_part != 2'b00 &&
                       (released[qk_k_release_slot] & qk_k_release_part) == 2'b00)
  else $error("aw_qk: K quarter of slot %0d released twice or unowned", qk_k_release_slot);

  // A slot is taken again only after both its K quarters were released
  a_released_before_retake :
  assert property (@(posedge clk) disable iff (!rst_n) slot_take |-> !taken[sched_slot_id])
  else $error("aw_qk: slot %0d taken again before its K quarters were released", sched_slot_id);

  a_release_computing_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      plain_release |-> (kvbuf_k_ready[2*qk_k_release_slot+:2] & qk_k_release_part) ==
                        qk_k_release_part)
  else $error("aw_qk: plain release of slot %0d, which is not computing", qk_k_release_slot);

  // The release follows the read data of the quarter's last word
  a_plain_release_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      plain_release |-> (qk_k_release_part == 2'b01 && read_next[qk_k_release_slot] >= K0_END ||
                         qk_k_release_part == 2'b10 && read_next[qk_k_release_slot] == K1_END) &&
                        (data_pending & qk_k_release_part) == 2'b00)
  else $error("aw_qk: plain release of slot %0d before the last read", qk_k_release_slot);

  // A page is dropped at its take (both parts) or at token 32 (K1)
  a_drop_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_release |-> qk_k_release_part == 2'b11 && read_next[qk_k_release_slot] == 9'd0 ||
                       qk_k_release_part == 2'b10 && read_next[qk_k_release_slot] == K0_END)
  else $error("aw_qk: drop release of slot %0d with parts %b", qk_k_release_slot, qk_k_release_part);

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) slot_take |-> order_left < 3'(SLOTS))
  else $error("aw_qk: more than %0d entries in flight", SLOTS);

  // ---- Score bank ownership ----
  // Banks are filled and handed over in turn. A skipped page takes its turn
  // with no score written.
  logic [BANKS-1:0] held;
  logic [6:0] writes[BANKS];
  logic [63:0] masked[BANKS];
  logic [511:0] row_max[BANKS];
  logic [5:0] next_addr;
  logic [1:0] write_bank;
  logic [1:0] hand_bank;
  logic cut_short;
  wire next_page_early = qk_sc_wr_addr == 6'd0 && next_addr == 6'd32 && cut_short;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      for (int bank = 0; bank < BANKS; bank++) writes[bank] <= '0;
      next_addr  <= '0;
      write_bank <= '0;
      hand_bank  <= '0;
      cut_short  <= 1'b0;
    end else begin
      if (drop_release && qk_k_release_part == 2'b10) cut_short <= 1'b1;
      if (qk_sc_wr_en && next_page_early) cut_short <= 1'b0;
      if (qk_sc_wr_en) begin
        writes[qk_sc_wr_bank] <= writes[qk_sc_wr_bank] + 7'd1;
        next_addr <= qk_sc_wr_addr + 6'd1;
        write_bank <= qk_sc_wr_bank;
        masked[qk_sc_wr_bank][qk_sc_wr_addr] <= (qk_sc_wr_data == {ROWS{NEG_INF}});
        for (int row = 0; row < ROWS; row++) begin
          row_max[qk_sc_wr_bank][32*row+:32] <= (qk_sc_wr_addr == 6'd0) ?
              qk_sc_wr_data[32*row+:32] :
              fp_max(row_max[qk_sc_wr_bank][32*row+:32], qk_sc_wr_data[32*row+:32]);
        end
      end
      if (page_take) begin
        held[qk_page_bank]   <= 1'b1;
        writes[qk_page_bank] <= '0;
        hand_bank            <= (qk_page_bank == 2'(BANKS - 1)) ? 2'd0 : qk_page_bank + 2'd1;
      end
      if (smax_bank_free) held[smax_bank_free_id] <= 1'b0;
    end
  end

  a_no_write_to_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) qk_sc_wr_en |-> !held[qk_sc_wr_bank])
  else $error("aw_qk: score write to bank %0d held by aw_smax", qk_sc_wr_bank);

  a_free_of_held_bank :
  assert property (@(posedge clk) disable iff (!rst_n) smax_bank_free |-> held[smax_bank_free_id])
  else $error("aw_qk: bank %0d returned while not held", smax_bank_free_id);

  a_hand_over_owned_bank :
  assert property (@(posedge clk) disable iff (!rst_n) page_take |-> !held[qk_page_bank])
  else $error("aw_qk: bank %0d handed over twice", qk_page_bank);

  // ---- Page contents ----
  // A page dropped at token 32 ends after token 31
  a_score_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_sc_wr_en |-> (qk_sc_wr_addr == next_addr || next_page_early) && (qk_sc_wr_bank < BANKS) &&
                      ((qk_sc_wr_addr == 6'd0) || (qk_sc_wr_bank == write_bank)))
  else $error("aw_qk: score write out of order (bank %0d token %0d)", qk_sc_wr_bank, qk_sc_wr_addr);

  a_banks_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n) qk_page_valid |-> qk_page_bank == hand_bank)
  else $error("aw_qk: bank %0d handed over out of turn", qk_page_bank);

  // A page dropped at token 32 keeps the scores of tokens 0 to 31
  a_page_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid |-> qk_page_skip ? writes[qk_page_bank] inside {7'd0, 7'd32} :
                                       writes[qk_page_bank] == 7'd64)
  else $error("aw_qk: page offered after %0d score writes", writes[qk_page_bank]);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid |-> (qk_page_count >= 7'd1) && (qk_page_count <= 7'd64))
  else $error("aw_qk: page count %0d out of range", qk_page_count);

  // Tokens at or past the count hold negative infinity in every row
  a_tail_masked :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid && !qk_page_skip |-> ((masked[qk_page_bank] >> qk_page_count) ==
      ({64{1'b1}} >> qk_page_count)))
  else $error("aw_qk: tokens past count %0d not masked", qk_page_count);

  a_page_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid && !qk_page_skip |-> qk_page_max == row_max[qk_page_bank])
  else $error("aw_qk: page maximum differs from the written scores");

  // ---- Tree masks ----
  // The checker keeps its own copy of each context's row words and of the
  // tree fields of each bank's page, and forms the visibility of every
  // score write from them.
  logic [255:0] rows_model[4];
  logic [6:0] bank_j0[BANKS];
  logic [BANKS-1:0] bank_block_only;
  logic [1:0] bank_ctx[BANKS];
  logic [6:0] bank_count[BANKS];
  int in_unit[4];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < 4; ctx++) begin
        rows_model[ctx] <= '0;
        in_unit[ctx] <= 0;
      end
    end else begin
      if (mask_tree_valid) rows_model[mask_tree_ctx] <= mask_tree_rows;
      if (slot_take && next_bank_q < 2'(BANKS)) begin
        bank_j0[next_bank_q] <= sched_slot_j0;
        bank_block_only[next_bank_q] <= sched_slot_block_only;
        bank_ctx[next_bank_q] <= sched_slot_ctx;
        bank_count[next_bank_q] <= sched_slot_count;
      end
      for (int ctx = 0; ctx < 4; ctx++) begin
        in_unit[ctx] <= in_unit[ctx] + int'(slot_take && sched_slot_ctx == 2'(ctx)) -
            int'(page_take && qk_page_ctx == 2'(ctx));
      end
    end
  end

  // Rows that see the token of the score write, by the rule of t + j0
  logic [ROWS-1:0] write_visible;

  always_comb begin
    automatic int bank = (qk_sc_wr_bank < 2'(BANKS)) ? int'(qk_sc_wr_bank) : BANKS - 1;
    automatic logic [7:0] node = {2'b00, qk_sc_wr_addr} + {bank_j0[bank][6], bank_j0[bank]};
    for (int row = 0; row < ROWS; row++) begin
      if ({1'b0, qk_sc_wr_addr} >= bank_count[bank]) write_visible[row] = 1'b0;
      else if (!node[7]) write_visible[row] = rows_model[bank_ctx[bank]][16*row+node[3:0]];
      else write_visible[row] = !bank_block_only[bank];
    end
  end

  // Row maxima of the page over the scores of its visible tokens alone
  logic [511:0] visible_max[BANKS];

  always @(posedge clk) begin
    if (rst_n && qk_sc_wr_en && qk_sc_wr_bank < 2'(BANKS)) begin
      for (int row = 0; row < ROWS; row++) begin
        automatic logic [31:0] score = write_visible[row] ? qk_sc_wr_data[32*row+:32] : NEG_INF;
        visible_max[qk_sc_wr_bank][32*row+:32] <= (qk_sc_wr_addr == 6'd0) ? score :
            fp_max(visible_max[qk_sc_wr_bank][32*row+:32], score);
      end
    end
  end

  logic [ROWS-1:0] hidden_unmasked;

  always_comb
    for (int row = 0; row < ROWS; row++)
      hidden_unmasked[row] = !write_visible[row] && qk_sc_wr_data[32*row+:32] != NEG_INF;

  a_hidden_masked :
  assert property (@(posedge clk) disable iff (!rst_n) qk_sc_wr_en |-> hidden_unmasked == '0)
  else $error("aw_qk: token %0d of bank %0d holds a score in hidden rows %h", qk_sc_wr_addr,
              qk_sc_wr_bank, $sampled(hidden_unmasked));

  // No hidden token reaches a row maximum, and a row that sees no token of
  // the page has a maximum of negative infinity
  a_page_max_visible :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid && !qk_page_skip |-> qk_page_max == visible_max[qk_page_bank])
  else $error("aw_qk: page maximum of bank %0d differs from that of the visible scores",
              qk_page_bank);

  a_page_tree_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      qk_page_valid |-> qk_page_j0 == bank_j0[qk_page_bank] &&
                        qk_page_block_only == bank_block_only[qk_page_bank] &&
                        qk_page_count == bank_count[qk_page_bank] &&
                        qk_page_ctx == bank_ctx[qk_page_bank] &&
                        qk_page_tree_rows == rows_model[qk_page_ctx])
  else $error("aw_qk: tree fields of bank %0d differ from its page's", qk_page_bank);

  // Row words change only while no page of their context is in the unit
  a_rows_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      mask_tree_valid |-> in_unit[mask_tree_ctx] == 0 &&
                          !(sched_slot_valid && sched_slot_ctx == mask_tree_ctx))
  else $error("aw_qk: row words of context %0d written while its page is in the unit",
              mask_tree_ctx);

  c_hidden_token :
  cover property (@(posedge clk) disable iff (!rst_n)
      qk_sc_wr_en && write_visible != '0 && write_visible != '1);

  c_row_sees_nothing :
  cover property (@(posedge clk) disable iff (!rst_n)
      page_take && !qk_page_skip && qk_page_max[31:0] == NEG_INF && qk_page_count == 7'd64);

  // ---- Score bank numbers ----
  // The page fields and bank states are arrays of three, indexed by two-bit
  // bank numbers. The bank of every tag stage is a delayed copy of
  // cur_bank_q, and the tags reset to bank 0.
  a_bank_registers_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cur_bank_q < 2'(BANKS) && next_bank_q < 2'(BANKS) && hand_bank_q < 2'(BANKS) &&
      score_bank_q < 2'(BANKS))
  else $error("aw_qk: bank register past bank %0d", BANKS - 1);

  a_tag_banks_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_bank < 2'(BANKS) && mask_bank < 2'(BANKS))
  else $error("aw_qk: tag bank past bank %0d", BANKS - 1);

  a_port_banks_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!qk_sc_wr_en || qk_sc_wr_bank < 2'(BANKS)) && (!qk_page_valid || qk_page_bank < 2'(BANKS)) &&
      (!smax_bank_free || smax_bank_free_id < 2'(BANKS)))
  else $error("aw_qk: bank number past bank %0d at a port", BANKS - 1);

  // ---- Progress ----
  c_page_taken :
  cover property (@(posedge clk) disable iff (!rst_n) page_take);

  c_bank_stall :
  cover property (@(posedge clk) disable iff (!rst_n) sched_slot_valid && !qk_slot_ready &&
      (held == '1));

  c_page_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) page_take && qk_page_skip);

  c_drop_at_take :
  cover property (@(posedge clk) disable iff (!rst_n) drop_release && qk_k_release_part == 2'b11);

  c_drop_at_k1 :
  cover property (@(posedge clk) disable iff (!rst_n) drop_release && qk_k_release_part == 2'b10);

  c_k1_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      order_count != 0 && read_next[order[0]] == K0_END && !kvbuf_k_ready[{order[0], 1'b1}]);

  wire unused = ^{kvbuf_k_rdata, sched_q_rd_valid, sched_q_rd_data};

endmodule
