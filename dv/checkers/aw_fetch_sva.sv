// ============================================================================
// aw_fetch_sva.sv : Read port, routing and KV fill checker
// ============================================================================

module aw_fetch_sva #(
    parameter VARIANT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 5:0] m_axi_arid,
    input logic [47:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic        m_axi_arlock,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic [ 3:0] m_axi_arqos,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic [ 5:0] m_axi_rid,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,
    input logic [ 5:0] csr_kv_inflight,
    input logic [ 5:0] client_valid,
    input logic [ 5:0] fetch_rd_ready,
    input logic [ 5:0] fetch_rd_valid,
    input logic        sched_kv_valid,
    input logic        fetch_kv_ready,
    input logic [ 1:0] sched_kv_slot,
    input logic [ 1:0] sched_kv_ctx,
    input logic [47:0] sched_kv_addr,
    input logic        sched_kv_hold,
    input logic        sched_kv_urgent,
    input logic        sched_bulk_pause,
    input logic [ 3:0] append_ok,
    input logic        fetch_kv_issue,
    input logic        merge_dr_valid,
    input logic        fetch_dr_ready,
    input logic [47:0] merge_dr_addr,
    input logic [ 4:0] merge_dr_beats,
    input logic [ 1:0] merge_dr_ctx,
    input logic        merge_dr_urgent,
    input logic [ 1:0] merge_dr_buf,
    input logic [ 5:0] merge_dr_offset,
    input logic        fetch_buf_wr_en,
    input logic [ 1:0] fetch_buf_wr_slot,
    input logic        fetch_buf_wr_half,
    input logic [ 7:0] fetch_buf_wr_addr,
    input logic        fetch_qtr_done,
    input logic [ 1:0] fetch_qtr_slot,
    input logic [ 1:0] fetch_qtr_sel,
    input logic        fetch_qtr_err,
    input logic        fetch_mbuf_wr_en,
    input logic [ 1:0] fetch_mbuf_wr_buf,
    input logic [ 5:0] fetch_mbuf_wr_addr,
    input logic        fetch_mbuf_wr_err,
    input logic [ 3:0] fetch_ctx_busy,
    input logic        kv_valid_s1,
    input logic        err_s1,
    input logic        kv_issue,
    input logic        merge_issue,
    input logic [ 1:0] pick_slot,
    input logic [ 3:0] slot_pick,
    input logic [ 3:0] slot_urgent_q,
    input logic [ 5:0] data_count_q
);

  // ---- Reset ----
  // The first edge is skipped, since a random start can hold rst_n low
  // without a falling edge.
  logic started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |->
      !m_axi_arvalid && !m_axi_rready && fetch_rd_ready == '0 && !fetch_kv_ready &&
      fetch_rd_valid == '0 && !fetch_buf_wr_en && !fetch_qtr_done && !fetch_dr_ready &&
      !fetch_mbuf_wr_en)
  else $error("aw_fetch: port active in reset");

  a_rready_high :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> m_axi_rready)
  else $error("aw_fetch: rready low outside reset");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_arvalid,
        m_axi_arid,
        m_axi_arlen,
        m_axi_arburst,
        fetch_rd_ready,
        fetch_rd_valid,
        fetch_kv_ready,
        fetch_buf_wr_en,
        fetch_qtr_done,
        fetch_kv_issue,
        fetch_dr_ready,
        fetch_mbuf_wr_en
      }
  ))
  else $error("aw_fetch: unknown control");

  // ---- Read address ----
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache}
  ))
  else $error("aw_fetch: read address withdrawn or changed before arready");

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 &&
      m_axi_arprot == 3'd0 && !m_axi_arlock && m_axi_arqos == 4'd0 && !m_axi_arid[5])
  else $error("aw_fetch: read attributes wrong");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen <= 8'd15 &&
      ({1'b0, m_axi_araddr[11:6]} + {1'b0, m_axi_arlen[5:0]} < 7'd64) && m_axi_araddr[5:0] == 6'd0)
  else $error("aw_fetch: burst over 16 beats or across 4 KiB");

  a_kv_issue_at_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_kv_issue |-> m_axi_arvalid && m_axi_arready && m_axi_arlen == 8'd15)
  else $error("aw_fetch: fetch_kv_issue without a 16-beat handshake");

  // ---- Outstanding IDs ----
  logic [31:0] id_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_out_q <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) id_out_q[m_axi_rid[4:0]] <= 1'b0;
      if (m_axi_arvalid && m_axi_arready) id_out_q[m_axi_arid[4:0]] <= 1'b1;
    end
  end

  a_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && m_axi_arready |-> !id_out_q[m_axi_arid[4:0]])
  else $error("aw_fetch: ARID %0d issued while outstanding", m_axi_arid);

  a_rid_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid |-> !m_axi_rid[5] && id_out_q[m_axi_rid[4:0]])
  else $error("aw_fetch: read data for ID %0d with no burst outstanding", m_axi_rid);

  // ---- Data burst limit ----
  // KV bursts and merge result bursts share the limit
  a_kv_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      kv_issue || merge_issue |-> data_count_q < csr_kv_inflight)
  else $error("aw_fetch: data burst issued at the limit");

  a_kv_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) data_count_q <= 6'd32)
  else $error("aw_fetch: data burst count out of range");

  // ---- Control grants ----
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fetch_rd_ready))
  else $error("aw_fetch: more than one client granted");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (fetch_rd_ready & ~client_valid) == '0)
  else $error("aw_fetch: grant to a client without a request");

  a_control_first :
  assert property (@(posedge clk) disable iff (!rst_n) kv_issue || merge_issue |-> client_valid == '0)
  else $error("aw_fetch: data burst chosen while a control read waits");

  // ---- Return bus ----
  a_return_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fetch_rd_valid, fetch_buf_wr_en, fetch_mbuf_wr_en}
  ))
  else $error("aw_fetch: return bus valid not one-hot");

  // ---- Slot shadow ----
  // Quarter {slot, half, part} is entry 4s + 2h + p. A slot is busy from
  // its command until its fourth quarter is reported.
  localparam int QTR_BIT = (VARIANT != 0) ? 6 : 7;
  localparam int QTR_BEATS = (VARIANT != 0) ? 64 : 128;

  logic [ 3:0] slot_busy_q;
  logic [ 3:0] slot_hold_q;
  logic [ 1:0] slot_ctx_q                                                                  [ 4];
  logic [15:0] qtr_done_q;
  logic [15:0] qtr_full_q;
  logic [15:0] qtr_beat_err_q;
  logic [ 7:0] qtr_beats_q                                                                 [16];

  wire  [ 3:0] wr_qtr = {fetch_buf_wr_slot, fetch_buf_wr_half, fetch_buf_wr_addr[QTR_BIT]};
  wire  [ 3:0] done_qtr = {fetch_qtr_slot, fetch_qtr_sel};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q    <= '0;
      slot_hold_q    <= '0;
      qtr_done_q     <= '0;
      qtr_full_q     <= '0;
      qtr_beat_err_q <= '0;
      for (int index = 0; index < 16; index++) qtr_beats_q[index] <= '0;
    end else begin
      if (fetch_buf_wr_en) begin
        qtr_beats_q[wr_qtr] <= qtr_beats_q[wr_qtr] + 8'd1;
        if (int'(qtr_beats_q[wr_qtr]) == QTR_BEATS - 1) qtr_full_q[wr_qtr] <= 1'b1;
        if (kv_valid_s1 && err_s1) qtr_beat_err_q[wr_qtr] <= 1'b1;
      end
      if (fetch_qtr_done) begin
        qtr_done_q[done_qtr] <= 1'b1;
        if ((qtr_done_q[fetch_qtr_slot*4+:4] | (4'b0001 << fetch_qtr_sel)) == 4'b1111) begin
          slot_busy_q[fetch_qtr_slot] <= 1'b0;
        end
      end
      if (sched_kv_valid && fetch_kv_ready) begin
        slot_busy_q[sched_kv_slot] <= 1'b1;
        slot_hold_q[sched_kv_slot] <= sched_kv_hold;
        slot_ctx_q[sched_kv_slot]  <= sched_kv_ctx;
        for (int part = 0; part < 4; part++) begin
          qtr_done_q[sched_kv_slot*4+part]     <= 1'b0;
          qtr_full_q[sched_kv_slot*4+part]     <= 1'b0;
          qtr_beat_err_q[sched_kv_slot*4+part] <= 1'b0;
          qtr_beats_q[sched_kv_slot*4+part]    <= '0;
        end
      end
    end
  end

  a_cmd_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_kv_valid && fetch_kv_ready |-> !slot_busy_q[sched_kv_slot] && sched_kv_addr[9:0] == '0)
  else $error("aw_fetch: command taken for a busy slot or an unaligned page");

  // ---- Quarter close ----
  // A quarter closes once, after all its beats, or with none when the
  // append of its hold page failed. Its error is a beat error or that
  // cancellation.
  a_qtr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_qtr_done |-> slot_busy_q[fetch_qtr_slot] && !qtr_done_q[done_qtr])
  else $error("aw_fetch: quarter %0d closed twice or for an idle slot", done_qtr);

  a_qtr_close_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_qtr_done |-> qtr_full_q[done_qtr] ||
      (qtr_beats_q[done_qtr] == '0 && slot_hold_q[fetch_qtr_slot]))
  else $error("aw_fetch: quarter %0d closed after %0d beats", done_qtr, qtr_beats_q[done_qtr]);

  a_qtr_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_qtr_done |-> fetch_qtr_err == (qtr_beat_err_q[done_qtr] || !qtr_full_q[done_qtr]))
  else $error("aw_fetch: quarter %0d closed with a wrong error flag", done_qtr);

  a_qtr_no_late_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_buf_wr_en |-> slot_busy_q[fetch_buf_wr_slot] && !qtr_done_q[wr_qtr] && !qtr_full_q[wr_qtr])
  else $error("aw_fetch: beat for quarter %0d after its close", wr_qtr);

  // A quarter whose last beat was written two cycles ago is reported
  // unless a lower one is.
  logic [15:0] full_open_q;
  wire  [15:0] below_done = (16'd1 << done_qtr) - 16'd1;

  always @(posedge clk) begin
    full_open_q <= qtr_full_q & ~qtr_done_q & ~({16{fetch_qtr_done}} & (16'd1 << done_qtr));
  end

  a_qtr_lowest_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_qtr_done |-> (full_open_q & below_done) == '0)
  else $error("aw_fetch: quarter %0d reported ahead of a lower closed one", done_qtr);

  // ---- Pending closes keep the context busy ----
  logic [3:0] busy_ctx;

  always_comb begin
    busy_ctx = '0;
    for (int slot = 0; slot < 4; slot++) begin
      if (slot_busy_q[slot]) busy_ctx[slot_ctx_q[slot]] = 1'b1;
    end
  end

  a_ctx_busy_close :
  assert property (@(posedge clk) disable iff (!rst_n) (busy_ctx & ~fetch_ctx_busy) == '0)
  else $error("aw_fetch: context not busy while a slot of it has quarters to close");

  a_hold_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      kv_issue && slot_hold_q[pick_slot] |-> append_ok[slot_ctx_q[pick_slot]])
  else $error("aw_fetch: hold page read before append_ok");

  a_issue_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n) kv_issue |-> slot_busy_q[pick_slot])
  else $error("aw_fetch: KV burst for an idle slot");

  // ==========================================================================
  // ---- Bulk pause ----
  // ==========================================================================
  // A slot counts as bulk from the command that gave it a non-urgent page
  logic [3:0] pause_bulk_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pause_bulk_slot_q <= '0;
    end else if (sched_kv_valid && fetch_kv_ready) begin
      pause_bulk_slot_q[sched_kv_slot] <= !sched_kv_urgent;
    end
  end

  // fetch_kv_ready is high while aw_fetch has a slot without a page, which
  // is what the checker sees of a free page slot.
  a_bulk_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      kv_issue && pause_bulk_slot_q[pick_slot] |-> !(sched_bulk_pause && fetch_kv_ready))
  else
    $error(
        "aw_fetch: bulk KV burst of slot %0d chosen in the bulk pause with a slot free",
        $sampled(
            pick_slot
        )
    );

  // ==========================================================================
  // ---- Merge result bursts ----
  // ==========================================================================
  wire dr_fire = merge_dr_valid && fetch_dr_ready;

  a_dr_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_dr_ready |-> merge_dr_valid && merge_issue && !kv_issue)
  else $error("aw_fetch: result burst grant without a request");

  a_dr_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_dr_valid |-> merge_dr_beats != 5'd0 && merge_dr_beats <= 5'd16 &&
      merge_dr_addr[5:0] == 6'd0 && {1'b0, merge_dr_offset} + {2'b0, merge_dr_beats} <= 7'd64)
  else
    $error(
        "aw_fetch: result burst request of %0d beats at word %0d", merge_dr_beats, merge_dr_offset
    );

  a_dr_bulk_pause :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_issue |-> merge_dr_urgent || !sched_bulk_pause)
  else $error("aw_fetch: bulk result burst granted in the bulk pause");

  // Urgent data bursts go ahead of bulk ones, whichever port holds them
  a_kv_behind_urgent_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      kv_issue && !slot_urgent_q[pick_slot] |-> !(merge_dr_valid && merge_dr_urgent))
  else $error("aw_fetch: bulk KV burst granted ahead of an urgent result burst");

  a_merge_behind_urgent_kv :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_issue && !merge_dr_urgent |-> (slot_pick & slot_urgent_q) == '0)
  else $error("aw_fetch: bulk result burst granted ahead of an urgent KV burst");

  // A slot and aw_merge with bursts of one urgency take turns, a slot first
  // after reset
  logic last_data_merge_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_data_merge_q <= 1'b1;
    else if (kv_issue || merge_issue) last_data_merge_q <= merge_issue;
  end

  wire dr_eligible = merge_dr_valid && (merge_dr_urgent || !sched_bulk_pause);
  wire both_same = dr_eligible && slot_pick != '0 &&
      (merge_dr_urgent == ((slot_pick & slot_urgent_q) != '0));

  a_data_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (kv_issue || merge_issue) && both_same |-> merge_issue != last_data_merge_q)
  else $error("aw_fetch: data port granted twice in a row while the other waited");

  // A granted result burst is the next on AR, without fetch_kv_issue
  logic        dr_pending_q;
  logic [ 1:0] dr_pending_buf_q;
  logic [ 5:0] dr_pending_offset_q;
  logic [ 1:0] dr_pending_ctx_q;
  logic [47:0] dr_pending_addr_q;
  logic [ 4:0] dr_pending_beats_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_pending_q <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) dr_pending_q <= 1'b0;
      if (dr_fire) begin
        dr_pending_q        <= 1'b1;
        dr_pending_buf_q    <= merge_dr_buf;
        dr_pending_offset_q <= merge_dr_offset;
        dr_pending_ctx_q    <= merge_dr_ctx;
        dr_pending_addr_q   <= merge_dr_addr;
        dr_pending_beats_q  <= merge_dr_beats;
      end
    end
  end

  a_dr_on_ar :
  assert property (@(posedge clk) disable iff (!rst_n)
      dr_pending_q && m_axi_arvalid |-> !fetch_kv_issue && m_axi_araddr == dr_pending_addr_q &&
      m_axi_arlen == 8'(dr_pending_beats_q - 5'd1))
  else $error("aw_fetch: result burst presented with a wrong address or length");

  // ---- Result beats into the partial buffers ----
  // Each ID of a result burst keeps its buffer, first word and beat count
  logic [31:0] mid_out_q;
  logic [ 1:0] mid_buf_q          [32];
  logic [ 5:0] mid_word_q         [32];
  logic [ 1:0] mid_ctx_q          [32];
  logic        mbuf_expect_q;
  logic [ 1:0] mbuf_expect_buf_q;
  logic [ 5:0] mbuf_expect_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_out_q     <= '0;
      mbuf_expect_q <= 1'b0;
    end else begin
      mbuf_expect_q <= m_axi_rvalid && mid_out_q[m_axi_rid[4:0]];
      if (m_axi_rvalid) begin
        mbuf_expect_buf_q  <= mid_buf_q[m_axi_rid[4:0]];
        mbuf_expect_word_q <= mid_word_q[m_axi_rid[4:0]];
        if (mid_out_q[m_axi_rid[4:0]]) begin
          mid_word_q[m_axi_rid[4:0]] <= mid_word_q[m_axi_rid[4:0]] + 6'd1;
          if (m_axi_rlast) mid_out_q[m_axi_rid[4:0]] <= 1'b0;
        end
      end
      if (dr_pending_q && m_axi_arvalid && m_axi_arready) begin
        mid_out_q[m_axi_arid[4:0]]  <= 1'b1;
        mid_buf_q[m_axi_arid[4:0]]  <= dr_pending_buf_q;
        mid_word_q[m_axi_arid[4:0]] <= dr_pending_offset_q;
        mid_ctx_q[m_axi_arid[4:0]]  <= dr_pending_ctx_q;
      end
    end
  end

  a_mbuf_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_mbuf_wr_en == mbuf_expect_q &&
      (!fetch_mbuf_wr_en || (fetch_mbuf_wr_buf == mbuf_expect_buf_q &&
                             fetch_mbuf_wr_addr == mbuf_expect_word_q)))
  else
    $error(
        "aw_fetch: result beat at buffer %0d word %0d, expected %0d %0d (valid %0d)",
        fetch_mbuf_wr_buf,
        fetch_mbuf_wr_addr,
        mbuf_expect_buf_q,
        mbuf_expect_word_q,
        mbuf_expect_q
    );

  a_mbuf_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_mbuf_wr_en |-> fetch_mbuf_wr_err == $past(
      m_axi_rresp[1]
  ))
  else $error("aw_fetch: result beat error flag differs from its RRESP");

  logic [3:0] merge_busy_ctx;

  always_comb begin
    merge_busy_ctx = '0;
    for (int id = 0; id < 32; id++) begin
      if (mid_out_q[id]) merge_busy_ctx[mid_ctx_q[id]] = 1'b1;
    end
  end

  a_ctx_busy_merge :
  assert property (@(posedge clk) disable iff (!rst_n) (merge_busy_ctx & ~fetch_ctx_busy) == '0)
  else $error("aw_fetch: context not busy while a result burst of it is outstanding");

  // ---- Coverage ----
  c_merge_burst :
  cover property (@(posedge clk) disable iff (!rst_n) merge_issue);
  c_merge_urgent_over_bulk_kv :
  cover property (@(posedge clk) disable iff (!rst_n)
      merge_issue && merge_dr_urgent && slot_pick != '0 && (slot_pick & slot_urgent_q) == '0);
  c_merge_turn :
  cover property (@(posedge clk) disable iff (!rst_n) merge_issue && both_same);

endmodule
