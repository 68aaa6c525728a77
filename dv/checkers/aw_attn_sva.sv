// ============================================================================
// aw_attn_sva.sv : Top-level invariants on pages, buffers and writes
// ============================================================================

module aw_attn_sva #(
    parameter VARIANT = 0
) (
    input logic         clk,
    input logic         rst_n,
    input logic         rst_n_sync,
    // Job start
    input logic         csr_start_valid,
    input logic [  1:0] csr_start_ctx,
    input logic         csr_start_urgent,
    input logic [511:0] csr_start_desc,
    input logic         csr_start_merge,
    input logic         attn_start_valid,
    input logic [  3:0] sched_abort,
    // Merge jobs
    input logic         sched_merge_valid,
    input logic [  1:0] sched_merge_ctx,
    input logic         merge_done,
    input logic [  1:0] merge_done_ctx,
    input logic         merge_done_ok,
    input logic         merge_dr_valid,
    input logic         fetch_dr_ready,
    input logic [  1:0] merge_dr_ctx,
    input logic         fetch_kv_issue,
    input logic [  1:0] fetch_kv_issue_ctx,
    // Output tickets and records
    input logic         csr_tkt_valid,
    input logic         out_tkt_ready,
    input logic [  1:0] csr_tkt_ctx,
    input logic [  2:0] csr_tkt_mode,
    input logic [ 47:0] csr_tkt_out_addr,
    input logic [ 47:0] csr_tkt_rec_addr,
    input logic         out_rec_done,
    input logic [  1:0] out_rec_done_ctx,
    // Page streams
    input logic         mask_pg_valid,
    input logic         ptw_pg_valid,
    input logic         ptw_pg_ready,
    input logic         sched_pg_ready,
    input logic [  1:0] ptw_pg_ctx,
    input logic [ 13:0] ptw_pg_page,
    input logic [ 14:0] ptw_pg_idx,
    input logic         ptw_pg_visit,
    input logic         ptw_pg_end,
    input logic [  1:0] ptw_pg_fault,
    input logic         ptw_tail_valid,
    input logic [  1:0] ptw_tail_ctx,
    input logic [ 47:0] ptw_tail_addr,
    // Slots and buffer quarters
    input logic         sched_alloc,
    input logic [  1:0] sched_alloc_slot,
    input logic         sched_kv_valid,
    input logic         fetch_kv_ready,
    input logic [  1:0] sched_kv_slot,
    input logic [  1:0] sched_kv_ctx,
    input logic [ 47:0] sched_kv_addr,
    input logic         sched_kv_hold,
    input logic [  3:0] kvbuf_slot_free,
    input logic         fetch_buf_wr_en,
    input logic [  1:0] fetch_buf_wr_slot,
    input logic         fetch_buf_wr_half,
    input logic [  7:0] fetch_buf_wr_addr,
    input logic         fetch_qtr_done,
    input logic [  1:0] fetch_qtr_slot,
    input logic [  1:0] fetch_qtr_sel,
    input logic         fetch_qtr_err,
    input logic         qk_buf_rd_en,
    input logic [  1:0] qk_buf_rd_slot,
    input logic [  7:0] qk_buf_rd_addr,
    input logic         qk_k_release,
    input logic [  1:0] qk_k_release_slot,
    input logic [  1:0] qk_k_release_part,
    input logic         qk_k_release_drop,
    input logic         pv_buf_rd_en,
    input logic [  1:0] pv_buf_rd_slot,
    input logic [  7:0] pv_buf_rd_addr,
    input logic         pv_v_release,
    input logic [  1:0] pv_v_release_slot,
    input logic [  1:0] pv_v_release_part,
    input logic         pv_v_release_drop,
    // Score banks and weights
    input logic         qk_sc_wr_en,
    input logic [  1:0] qk_sc_wr_bank,
    input logic [  5:0] qk_sc_wr_addr,
    input logic [511:0] qk_sc_wr_data,
    input logic [ 15:0] qk_visible,
    input logic         qk_page_valid,
    input logic         smax_page_ready,
    input logic [  1:0] qk_page_bank,
    input logic [  1:0] qk_page_slot,
    input logic [  1:0] qk_page_ctx,
    input logic         smax_pg_valid,
    input logic         pv_pg_ready,
    input logic         smax_pg_skip,
    input logic [  1:0] smax_pg_slot,
    input logic [  1:0] smax_pg_ctx,
    input logic         smax_p_valid,
    input logic         pv_p_ready,
    input logic [ 15:0] smax_p_visible,
    input logic [  5:0] smax_p_token,
    // Ports
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_bvalid,
    input logic         s_axil_arready,
    input logic         s_axil_rvalid,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  5:0] m_axi_arid,
    input logic [ 47:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arlock,
    input logic [  3:0] m_axi_arcache,
    input logic [  2:0] m_axi_arprot,
    input logic [  3:0] m_axi_arqos,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         m_axi_rlast,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  5:0] m_axi_awid,
    input logic [ 47:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic [  3:0] m_axi_awcache,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  5:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  localparam int PAGE_BYTES = VARIANT != AW_VARIANT_B16 ? 16384 : 32768;
  localparam int TICKETS = 8;

  // Read by the testbench for its verdict
  int         failures = 0;

  // ---- Reset release ----
  // Ports stay closed for two cycles after rst_n rises, while the reset
  // synchronizer releases. The first edge is skipped, because a random start
  // can hold the synchronized reset low with no falling edge, so the flops
  // only reset there.
  logic [1:0] released;
  logic       first_edge_seen = 1'b0;

  always @(posedge clk) first_edge_seen <= 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) released <= 2'd0;
    else if (released != 2'd3) released <= released + 2'd1;
  end

  wire closed = first_edge_seen && (!rst_n || released < 2'd2);

  a_reset_ports_closed :
  assert property (@(posedge clk) closed |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else begin
    failures++;
    $error(
        "aw_attn: a port is open during reset or its release (awready %b wready %b arready %b bvalid %b rvalid %b arvalid %b awvalid %b wvalid %b)",
        $sampled(s_axil_awready), $sampled(s_axil_wready), $sampled(s_axil_arready),
        $sampled(s_axil_bvalid), $sampled(s_axil_rvalid), $sampled(m_axi_arvalid),
        $sampled(m_axi_awvalid), $sampled(m_axi_wvalid));
  end

  a_reset_ready_low :
  assert property (@(posedge clk) first_edge_seen && !rst_n |-> !m_axi_rready && !m_axi_bready)
  else begin
    failures++;
    $error("aw_attn: rready or bready high in reset");
  end

  a_ready_high :
  assert property (@(posedge clk) rst_n && released == 2'd3 |-> m_axi_rready && m_axi_bready)
  else begin
    failures++;
    $error("aw_attn: rready or bready low outside reset");
  end

  // ---- Master port rules ----
  wire [78:0] ar_payload = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos
  };
  wire [68:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache
  };
  wire [576:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [47:0] ar_last_beat = {m_axi_araddr[47:6], 6'd0} + {34'd0, m_axi_arlen, 6'd0};
  wire [47:0] aw_last_beat = {m_axi_awaddr[47:6], 6'd0} + {34'd0, m_axi_awlen, 6'd0};

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ))
  else begin
    failures++;
    $error("aw_attn: read address withdrawn or changed before ready");
  end

  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ))
  else begin
    failures++;
    $error("aw_attn: write address withdrawn or changed before ready");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ))
  else begin
    failures++;
    $error("aw_attn: write data withdrawn or changed before ready");
  end

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd15 &&
      m_axi_arcache == 4'b0011 && !m_axi_arlock && m_axi_arprot == 3'd0 && m_axi_arqos == 4'd0 &&
      m_axi_araddr[5:0] == 6'd0 && ar_last_beat[47:12] == m_axi_araddr[47:12])
  else begin
    failures++;
    $error("aw_attn: read burst at %h of %0d beats breaks the port rules", $sampled(m_axi_araddr),
           $sampled(m_axi_arlen + 1));
  end

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == 3'd6 && m_axi_awburst == 2'b01 && m_axi_awlen <= 8'd15 &&
      m_axi_awcache == 4'b0011 && m_axi_awid <= AW_WID_APPEND &&
      aw_last_beat[47:12] == m_axi_awaddr[47:12])
  else begin
    failures++;
    $error("aw_attn: write burst at %h of %0d beats breaks the port rules", $sampled(m_axi_awaddr),
           $sampled(m_axi_awlen + 1));
  end

  logic [6:0] reads_open;
  logic [4:0] writes_open;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      reads_open  <= '0;
      writes_open <= '0;
    end else begin
      reads_open <= reads_open + 7'(m_axi_arvalid && m_axi_arready) -
                    7'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + 5'(m_axi_awvalid && m_axi_awready) -
                     5'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_reads_open :
  assert property (@(posedge clk) disable iff (!rst_n_sync) reads_open <= 7'd32)
  else begin
    failures++;
    $error("aw_attn: %0d read bursts outstanding", $sampled(reads_open));
  end

  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n_sync) writes_open <= 5'd8)
  else begin
    failures++;
    $error("aw_attn: %0d write bursts outstanding", $sampled(writes_open));
  end

  // ---- Context tracking ----
  wire         start = csr_start_valid;
  wire  [20:0] start_len = csr_start_desc[AW_DESC_LEN_LSB+:21];
  wire         pg_fire = ptw_pg_valid && sched_pg_ready;
  wire         tkt_fire = csr_tkt_valid && out_tkt_ready;
  wire         ar_fire = m_axi_arvalid && m_axi_arready;
  wire         aw_fire = m_axi_awvalid && m_axi_awready;
  wire         b_fire = m_axi_bvalid && m_axi_bready;

  logic [ 3:0] started;
  logic [ 3:0] ticket_open;
  logic [ 3:0] ctx_urgent;
  logic [ 3:0] stream_ended;
  logic [ 3:0] ctx_merge;
  logic [ 3:0] merge_handed;
  logic [ 3:0] merge_ended;
  logic [ 3:0] merge_ok;
  logic [ 3:0] seen_visit;
  logic [13:0] last_page                                       [4];
  logic [14:0] visits                                          [4];
  logic [14:0] query_page                                      [4];

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      started      <= '0;
      ticket_open  <= '0;
      ctx_urgent   <= '0;
      stream_ended <= '0;
      ctx_merge    <= '0;
      merge_handed <= '0;
      merge_ended  <= '0;
      merge_ok     <= '0;
      seen_visit   <= '0;
      for (int c = 0; c < 4; c++) begin
        last_page[c]  <= '0;
        visits[c]     <= '0;
        query_page[c] <= '0;
      end
    end else begin
      if (pg_fire) begin
        if (ptw_pg_visit) begin
          seen_visit[ptw_pg_ctx] <= 1'b1;
          last_page[ptw_pg_ctx]  <= ptw_pg_page;
          visits[ptw_pg_ctx]     <= visits[ptw_pg_ctx] + 15'd1;
        end
        if (ptw_pg_end || ptw_pg_fault != AW_FAULT_NONE) stream_ended[ptw_pg_ctx] <= 1'b1;
      end
      if (tkt_fire) ticket_open[csr_tkt_ctx] <= 1'b0;
      if (sched_merge_valid) merge_handed[sched_merge_ctx] <= 1'b1;
      if (merge_done) begin
        merge_ended[merge_done_ctx] <= 1'b1;
        merge_ok[merge_done_ctx]    <= merge_done_ok;
      end
      if (start) begin
        ctx_merge[csr_start_ctx]    <= csr_start_merge;
        merge_handed[csr_start_ctx] <= 1'b0;
        merge_ended[csr_start_ctx]  <= 1'b0;
        merge_ok[csr_start_ctx]     <= 1'b0;
        started[csr_start_ctx]      <= 1'b1;
        ticket_open[csr_start_ctx]  <= 1'b1;
        ctx_urgent[csr_start_ctx]   <= csr_start_urgent;
        stream_ended[csr_start_ctx] <= 1'b0;
        seen_visit[csr_start_ctx]   <= 1'b0;
        visits[csr_start_ctx]       <= '0;
        query_page[csr_start_ctx]   <= start_len == 0 ? 15'd0 : 15'((start_len - 21'd1) >> 6);
      end
    end
  end

  // ---- Progress counts, printed by the testbench on a hang ----
  int starts = 0;
  int mask_offers = 0;
  int mask_tokens = 0;
  int tokens = 0;
  int allocs = 0;
  int quarters_done = 0;
  int tickets = 0;
  int records_done = 0;

  always @(posedge clk) begin
    if (rst_n_sync) begin
      starts        <= starts + int'(start);
      mask_offers   <= mask_offers + int'(mask_pg_valid);
      mask_tokens   <= mask_tokens + int'(mask_pg_valid && ptw_pg_ready);
      tokens        <= tokens + int'(pg_fire);
      allocs        <= allocs + int'(sched_alloc);
      quarters_done <= quarters_done + int'(fetch_qtr_done);
      tickets       <= tickets + int'(tkt_fire);
      records_done  <= records_done + int'(out_rec_done);
    end
  end

  // ---- Exactly one ticket per start ----
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n_sync) start |-> !ticket_open[csr_start_ctx])
  else begin
    failures++;
    $error("aw_attn: start of context %0d before the ticket of its last job", $sampled(
                                                                                  csr_start_ctx));
  end

  a_ticket_after_start :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      tkt_fire && csr_tkt_mode != AW_MODE_NONE |-> ticket_open[csr_tkt_ctx])
  else begin
    failures++;
    $error("aw_attn: ticket mode %0d for context %0d without a started job",
           $sampled(csr_tkt_mode), $sampled(csr_tkt_ctx));
  end

  // A job in error may stop its stream without an end token. A merge job has
  // no page stream, and its ticket follows its end in aw_merge.
  a_ticket_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      tkt_fire && ticket_open[csr_tkt_ctx] |->
      (ctx_merge[csr_tkt_ctx] ? merge_ended[csr_tkt_ctx] :
                                stream_ended[csr_tkt_ctx] || sched_abort[csr_tkt_ctx]))
  else begin
    failures++;
    $error("aw_attn: ticket for context %0d before its page stream or merge ended",
           $sampled(csr_tkt_ctx));
  end

  // ---- Merge jobs ----
  // A started merge takes the MERGE mode exactly when aw_merge ended it ok,
  // and NONE otherwise. No other job takes MERGE.
  a_merge_ticket_mode :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      tkt_fire && ticket_open[csr_tkt_ctx] |->
      (ctx_merge[csr_tkt_ctx] ?
       csr_tkt_mode == (merge_ok[csr_tkt_ctx] ? AW_MODE_MERGE : AW_MODE_NONE) :
       csr_tkt_mode != AW_MODE_MERGE))
  else begin
    failures++;
    $error("aw_attn: ticket mode %0d for context %0d (merge %0d, ok %0d)", $sampled(csr_tkt_mode),
           $sampled(csr_tkt_ctx), $sampled(ctx_merge[csr_tkt_ctx]), $sampled(
                                                                        merge_ok[csr_tkt_ctx]));
  end

  a_merge_mode_started :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      tkt_fire && csr_tkt_mode == AW_MODE_MERGE |-> ticket_open[csr_tkt_ctx])
  else begin
    failures++;
    $error("aw_attn: MERGE ticket for context %0d without a started merge", $sampled(csr_tkt_ctx));
  end

  // The page units and aw_append never start a merge context
  a_merge_start_split :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      attn_start_valid == (start && !csr_start_merge))
  else begin
    failures++;
    $error("aw_attn: attention start and merge flag disagree");
  end

  a_merge_handoff :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      sched_merge_valid |-> started[sched_merge_ctx] && ctx_merge[sched_merge_ctx] &&
      !merge_handed[sched_merge_ctx])
  else begin
    failures++;
    $error("aw_attn: merge hand-off for context %0d without a merge start", $sampled(
                                                                                sched_merge_ctx));
  end

  a_merge_done_once :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      merge_done |-> merge_handed[merge_done_ctx] && !merge_ended[merge_done_ctx])
  else begin
    failures++;
    $error("aw_attn: merge end for context %0d twice or before its hand-off", $sampled(
                                                                                  merge_done_ctx));
  end

  // A merge context reads no page and no KV burst, and its result bursts
  // stop at its end
  a_merge_no_pages :
  assert property (@(posedge clk) disable iff (!rst_n_sync) pg_fire |-> !ctx_merge[ptw_pg_ctx])
  else begin
    failures++;
    $error("aw_attn: page token for merge context %0d", $sampled(ptw_pg_ctx));
  end

  a_merge_no_slot :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      sched_kv_valid |-> !ctx_merge[sched_kv_ctx])
  else begin
    failures++;
    $error("aw_attn: KV command for merge context %0d", $sampled(sched_kv_ctx));
  end

  a_merge_no_kv_burst :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      fetch_kv_issue |-> !ctx_merge[fetch_kv_issue_ctx])
  else begin
    failures++;
    $error("aw_attn: KV burst for merge context %0d", $sampled(fetch_kv_issue_ctx));
  end

  a_merge_reads_in_job :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      merge_dr_valid && fetch_dr_ready |-> ctx_merge[merge_dr_ctx] && merge_handed[merge_dr_ctx] &&
      !merge_ended[merge_dr_ctx])
  else begin
    failures++;
    $error("aw_attn: result burst for context %0d outside its merge", $sampled(merge_dr_ctx));
  end

  final begin
    if (|ticket_open) $error("aw_attn: started jobs without a ticket at the end (%b)", ticket_open);
  end

  // ---- Visited pages ascending, each once ----
  a_pages_ascending :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      pg_fire && ptw_pg_visit && seen_visit[ptw_pg_ctx] |-> ptw_pg_page > last_page[ptw_pg_ctx])
  else begin
    failures++;
    $error("aw_attn: context %0d visits page %0d after page %0d", $sampled(ptw_pg_ctx),
           $sampled(ptw_pg_page), $sampled(last_page[ptw_pg_ctx]));
  end

  a_page_ordinal :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      pg_fire && ptw_pg_visit |-> ptw_pg_idx == visits[ptw_pg_ctx])
  else begin
    failures++;
    $error("aw_attn: context %0d page %0d has ordinal %0d, expected %0d", $sampled(ptw_pg_ctx),
           $sampled(ptw_pg_page), $sampled(ptw_pg_idx), $sampled(visits[ptw_pg_ctx]));
  end

  a_page_below_query :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      pg_fire && ptw_pg_visit |-> 15'(ptw_pg_page) <= query_page[ptw_pg_ctx])
  else begin
    failures++;
    $error("aw_attn: context %0d visits page %0d above its query page", $sampled(ptw_pg_ctx),
           $sampled(ptw_pg_page));
  end

  a_no_token_after_end :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      pg_fire |-> started[ptw_pg_ctx] && !stream_ended[ptw_pg_ctx])
  else begin
    failures++;
    $error("aw_attn: token for context %0d after its stream ended", $sampled(ptw_pg_ctx));
  end

  // ---- Buffer quarter owners ----
  // Quarter {half, part} of a slot. A drop release of a FILLING quarter
  // marks it, and it goes FREE at its close.
  localparam int QTR_BIT = (VARIANT != AW_VARIANT_B16) ? AW_QTR_BIT_I8 : AW_QTR_BIT_B16;

  logic [1:0] qtr_state                                                [4] [4];
  logic       qtr_err                                                  [4] [4];
  logic       qtr_drop                                                 [4] [4];
  logic [1:0] slot_ctx                                                 [4];

  wire  [1:0] wr_qtr = {fetch_buf_wr_half, fetch_buf_wr_addr[QTR_BIT]};
  wire  [1:0] k_rd_qtr = {1'b0, qk_buf_rd_addr[QTR_BIT]};
  wire  [1:0] v_rd_qtr = {1'b1, pv_buf_rd_addr[QTR_BIT]};

  function automatic logic release_of(int slot, int qtr);
    if (qtr < 2) return qk_k_release && qk_k_release_slot == slot && qk_k_release_part[qtr%2];
    return pv_v_release && pv_v_release_slot == slot && pv_v_release_part[qtr%2];
  endfunction

  function automatic logic drop_of(int slot, int qtr);
    return release_of(slot, qtr) && (qtr < 2 ? qk_k_release_drop : pv_v_release_drop);
  endfunction

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      for (int s = 0; s < 4; s++) begin
        for (int q = 0; q < 4; q++) begin
          qtr_state[s][q] <= AW_QTR_FREE;
          qtr_err[s][q]   <= 1'b0;
          qtr_drop[s][q]  <= 1'b0;
        end
        slot_ctx[s] <= '0;
      end
    end else begin
      for (int s = 0; s < 4; s++) begin
        for (int q = 0; q < 4; q++) begin
          if (sched_alloc && sched_alloc_slot == s) begin
            qtr_state[s][q] <= AW_QTR_FILLING;
            qtr_err[s][q]   <= 1'b0;
            qtr_drop[s][q]  <= 1'b0;
          end else if (fetch_qtr_done && fetch_qtr_slot == s && fetch_qtr_sel == q) begin
            qtr_state[s][q] <= (qtr_drop[s][q] || drop_of(s, q)) ? AW_QTR_FREE : AW_QTR_COMPUTING;
            qtr_err[s][q]   <= fetch_qtr_err;
          end else if (release_of(s, q)) begin
            if (qtr_state[s][q] == AW_QTR_COMPUTING) qtr_state[s][q] <= AW_QTR_FREE;
            else qtr_drop[s][q] <= 1'b1;
          end
        end
      end
      if (sched_alloc) slot_ctx[sched_alloc_slot] <= sched_kv_ctx;
    end
  end

  logic [3:0] slot_held;
  logic [2:0] bulk_slots;
  logic [3:0] ctx_holds_slot;

  always_comb begin
    bulk_slots = '0;
    ctx_holds_slot = '0;
    for (int s = 0; s < 4; s++) begin
      slot_held[s] = qtr_state[s][0] != AW_QTR_FREE || qtr_state[s][1] != AW_QTR_FREE ||
          qtr_state[s][2] != AW_QTR_FREE || qtr_state[s][3] != AW_QTR_FREE;
      if (slot_held[s]) begin
        ctx_holds_slot[slot_ctx[s]] = 1'b1;
        if (!ctx_urgent[slot_ctx[s]]) bulk_slots = bulk_slots + 3'd1;
      end
    end
  end

  a_alloc_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      sched_alloc |-> !slot_held[sched_alloc_slot] && kvbuf_slot_free[sched_alloc_slot])
  else begin
    failures++;
    $error("aw_attn: slot %0d allocated while held", $sampled(sched_alloc_slot));
  end

  a_alloc_with_command :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      sched_alloc |-> sched_kv_valid && fetch_kv_ready && sched_kv_slot == sched_alloc_slot)
  else begin
    failures++;
    $error("aw_attn: slot %0d allocated without its KV command", $sampled(sched_alloc_slot));
  end

  for (genvar s = 0; s < 4; s++) begin : g_free
    a_free_vector :
    assert property (@(posedge clk) disable iff (!rst_n_sync) kvbuf_slot_free[s] |-> !slot_held[s])
    else begin
      failures++;
      $error("aw_attn: slot %0d reported free while held", s);
    end
  end

  a_bulk_slots :
  assert property (@(posedge clk) disable iff (!rst_n_sync) bulk_slots <= 3'd3)
  else begin
    failures++;
    $error("aw_attn: bulk jobs hold %0d slots", $sampled(bulk_slots));
  end

  a_done_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      fetch_qtr_done |-> qtr_state[fetch_qtr_slot][fetch_qtr_sel] == AW_QTR_FILLING)
  else begin
    failures++;
    $error("aw_attn: slot %0d quarter %0d closed while not filling", $sampled(fetch_qtr_slot),
           $sampled(fetch_qtr_sel));
  end

  a_write_while_filling :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      fetch_buf_wr_en |-> qtr_state[fetch_buf_wr_slot][wr_qtr] == AW_QTR_FILLING)
  else begin
    failures++;
    $error("aw_attn: write into slot %0d quarter %0d while not filling",
           $sampled(fetch_buf_wr_slot), $sampled(wr_qtr));
  end

  a_k_read_while_computing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      qk_buf_rd_en |-> qtr_state[qk_buf_rd_slot][k_rd_qtr] == AW_QTR_COMPUTING &&
      !qtr_err[qk_buf_rd_slot][k_rd_qtr])
  else begin
    failures++;
    $error("aw_attn: K read of slot %0d quarter %0d while not computing or in error",
           $sampled(qk_buf_rd_slot), $sampled(k_rd_qtr));
  end

  a_v_read_while_computing :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      pv_buf_rd_en |-> qtr_state[pv_buf_rd_slot][v_rd_qtr] == AW_QTR_COMPUTING &&
      !qtr_err[pv_buf_rd_slot][v_rd_qtr])
  else begin
    failures++;
    $error("aw_attn: V read of slot %0d quarter %0d while not computing or in error",
           $sampled(pv_buf_rd_slot), $sampled(v_rd_qtr));
  end

  // A plain release frees COMPUTING quarters. A drop release names owned
  // quarters that are not yet marked dropped.
  for (genvar q = 0; q < 2; q++) begin : g_release
    a_k_release :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        qk_k_release && qk_k_release_part[q] |->
        (qk_k_release_drop ? (qtr_state[qk_k_release_slot][q] != AW_QTR_FREE &&
                              !qtr_drop[qk_k_release_slot][q]) :
                             qtr_state[qk_k_release_slot][q] == AW_QTR_COMPUTING))
    else begin
      failures++;
      $error("aw_attn: K%0d of slot %0d released in the wrong state", q, $sampled(
                                                                             qk_k_release_slot));
    end

    a_v_release :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
        pv_v_release && pv_v_release_part[q] |->
        (pv_v_release_drop ? (qtr_state[pv_v_release_slot][2+q] != AW_QTR_FREE &&
                              !qtr_drop[pv_v_release_slot][2+q]) :
                             qtr_state[pv_v_release_slot][2+q] == AW_QTR_COMPUTING))
    else begin
      failures++;
      $error("aw_attn: V%0d of slot %0d released in the wrong state", q, $sampled(
                                                                             pv_v_release_slot));
    end
  end

  // ---- Tail page held until its append responses (DR-02) ----
  logic [3:0] tail_armed;
  logic [47:0] tail_page[4];
  logic [1:0] appends_landed[4];
  logic [1:0] append_owner[$];
  logic [3:0] append_match;
  logic [1:0] append_ctx;
  logic [3:0] read_hits_tail;

  always_comb begin
    append_match = '0;
    read_hits_tail = '0;
    append_ctx = '0;
    for (int c = 0; c < 4; c++) begin
      append_match[c] = tail_armed[c] && m_axi_awaddr >= tail_page[c] &&
                        m_axi_awaddr < tail_page[c] + PAGE_BYTES;
      if (append_match[c]) append_ctx = 2'(c);
      read_hits_tail[c] = tail_armed[c] && m_axi_araddr >= tail_page[c] &&
                          m_axi_araddr < tail_page[c] + PAGE_BYTES && appends_landed[c] < 2'd2;
    end
  end

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      tail_armed <= '0;
      append_owner.delete();
      for (int c = 0; c < 4; c++) begin
        tail_page[c]      <= '0;
        appends_landed[c] <= '0;
      end
    end else begin
      if (aw_fire && m_axi_awid == AW_WID_APPEND) append_owner.push_back(append_ctx);
      if (b_fire && m_axi_bid == AW_WID_APPEND && append_owner.size() != 0) begin
        automatic logic [1:0] owner = append_owner.pop_front();
        if (m_axi_bresp == AW_RESP_OKAY && appends_landed[owner] != 2'd3)
          appends_landed[owner] <= appends_landed[owner] + 2'd1;
      end
      if (ptw_tail_valid) begin
        tail_armed[ptw_tail_ctx]     <= 1'b1;
        tail_page[ptw_tail_ctx]      <= ptw_tail_addr & ~48'(PAGE_BYTES - 1);
        appends_landed[ptw_tail_ctx] <= '0;
      end
      if (out_rec_done) tail_armed[out_rec_done_ctx] <= 1'b0;
    end
  end

  // Tail page reads that the check below has seen, for the testbench to
  // confirm that a test reached the case
  int tail_reads_checked = 0;

  always @(posedge clk) begin
    for (int c = 0; c < 4; c++)
    if (rst_n_sync && ar_fire && tail_armed[c] && m_axi_araddr >= tail_page[c] &&
          m_axi_araddr < tail_page[c] + PAGE_BYTES)
      tail_reads_checked <= tail_reads_checked + 1;
  end

  a_hold_is_tail :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      sched_kv_valid && fetch_kv_ready && sched_kv_hold |->
      tail_armed[sched_kv_ctx] && sched_kv_addr == tail_page[sched_kv_ctx])
  else begin
    failures++;
    $error("aw_attn: held page %h of context %0d is not its translated tail page",
           $sampled(sched_kv_addr), $sampled(sched_kv_ctx));
  end

  a_append_write_known :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      aw_fire && m_axi_awid == AW_WID_APPEND |-> $onehot(
      append_match
  ))
  else begin
    failures++;
    $error("aw_attn: append write at %h outside every translated tail page", $sampled(
                                                                                 m_axi_awaddr));
  end

  a_tail_read_after_append :
  assert property (@(posedge clk) disable iff (!rst_n_sync) ar_fire |-> read_hits_tail == '0)
  else begin
    failures++;
    $error("aw_attn: read at %h of a tail page before both append responses", $sampled(
                                                                                  m_axi_araddr));
  end

  // ---- Results only after the last page ----
  logic        tkt_valid          [TICKETS];
  logic [ 1:0] tkt_ctx            [TICKETS];
  logic [ 2:0] tkt_mode           [TICKETS];
  logic [47:0] tkt_out            [TICKETS];
  logic [47:0] tkt_rec            [TICKETS];
  logic        result_write_ok;
  logic        result_write_known;

  always_comb begin
    result_write_ok = 1'b0;
    result_write_known = 1'b0;
    for (int t = 0; t < TICKETS; t++) begin
      if (tkt_valid[t]) begin
        if (m_axi_awaddr[47:6] == tkt_rec[t][47:6]) begin
          result_write_known = 1'b1;
          result_write_ok = 1'b1;
        end else if (m_axi_awaddr >= tkt_out[t] && m_axi_awaddr < tkt_out[t] + 48'd4160) begin
          result_write_known = 1'b1;
          if (tkt_mode[t] == AW_MODE_ZERO || tkt_mode[t] == AW_MODE_MERGE ||
              (tkt_mode[t] == AW_MODE_PV && !ctx_holds_slot[tkt_ctx[t]]))
            result_write_ok = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      for (int t = 0; t < TICKETS; t++) tkt_valid[t] <= 1'b0;
    end else begin
      automatic int free_entry = -1;
      automatic int done_entry = -1;
      for (int t = TICKETS - 1; t >= 0; t--) begin
        if (!tkt_valid[t]) free_entry = t;
        if (tkt_valid[t] && out_rec_done && tkt_ctx[t] == out_rec_done_ctx) done_entry = t;
      end
      if (done_entry >= 0) tkt_valid[done_entry] <= 1'b0;
      if (tkt_fire && free_entry >= 0) begin
        tkt_valid[free_entry] <= 1'b1;
        tkt_ctx[free_entry]   <= csr_tkt_ctx;
        tkt_mode[free_entry]  <= csr_tkt_mode;
        tkt_out[free_entry]   <= csr_tkt_out_addr;
        tkt_rec[free_entry]   <= csr_tkt_rec_addr;
      end
    end
  end

  a_result_write_known :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      aw_fire && m_axi_awid == AW_WID_RESULT |-> result_write_known)
  else begin
    failures++;
    $error("aw_attn: result write at %h belongs to no ticket", $sampled(m_axi_awaddr));
  end

  a_result_after_last_page :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      aw_fire && m_axi_awid == AW_WID_RESULT |-> result_write_ok)
  else begin
    failures++;
    $error("aw_attn: result write at %h before the last page or for a job in error",
           $sampled(m_axi_awaddr));
  end

  // ---- Tree visibility in aw_qk and aw_smax ----
  // Both units form a token's row visibility from the same page fields, each
  // by its own logic. The vectors of aw_qk are kept with the scores of each
  // bank, copied with the page when aw_smax takes it, and compared with those
  // that aw_smax sends with the weights of the same page and token.
  typedef struct packed {
    logic [1:0]    ctx;
    logic [1:0]    slot;
    logic [63:0]   written;
    logic [1023:0] visible;
    logic [1023:0] scored;
  } vis_page_t;

  // aw_qk registers the vector one cycle ahead of the score write
  logic [15:0] qk_visible_q;

  always @(posedge clk) qk_visible_q <= qk_visible;

  // Rows whose score is not negative infinity
  logic [15:0] write_scored;

  always_comb
    for (int row = 0; row < 16; row++)
      write_scored[row] = qk_sc_wr_data[32*row+:32] != AW_FP_NEG_INF;

  logic [63:0] bank_written[3];
  logic [1023:0] bank_visible[3];
  logic [1023:0] bank_scored[3];

  // Pages taken by aw_smax whose header has not passed, oldest first. The
  // queue has no bound of its own, because aw_smax may take pages while a
  // header waits for aw_pv.
  vis_page_t vis_pending[$];
  vis_page_t vis_oldest;
  vis_page_t vis_stream;
  int vis_count;

  wire vis_page_take = qk_page_valid && smax_page_ready;
  wire vis_pg_take = smax_pg_valid && pv_pg_ready;
  wire vis_p_take = smax_p_valid && pv_p_ready;

  // Bank number 3 never occurs and is folded onto bank 2
  wire [1:0] vis_take_bank = (qk_page_bank < 2'd3) ? qk_page_bank : 2'd2;
  wire [1:0] vis_write_bank = (qk_sc_wr_bank < 2'd3) ? qk_sc_wr_bank : 2'd2;

  wire [15:0] vis_qk_token = vis_stream.visible[16*smax_p_token+:16];
  wire [15:0] vis_qk_scored = vis_stream.scored[16*smax_p_token+:16];
  wire [15:0] vis_scored_hidden = vis_qk_scored & ~smax_p_visible;

  always @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      for (int bank = 0; bank < 3; bank++) bank_written[bank] <= '0;
      vis_pending.delete();
      vis_oldest <= '0;
      vis_count  <= 0;
      vis_stream <= '0;
    end else begin
      if (qk_sc_wr_en) begin
        bank_written[vis_write_bank][qk_sc_wr_addr]        <= 1'b1;
        bank_visible[vis_write_bank][16*qk_sc_wr_addr+:16] <= qk_visible_q;
        bank_scored[vis_write_bank][16*qk_sc_wr_addr+:16]  <= write_scored;
      end

      if (vis_pg_take && vis_pending.size() != 0) begin
        if (!smax_pg_skip) vis_stream <= vis_pending[0];
        void'(vis_pending.pop_front());
      end

      if (vis_page_take) begin
        vis_pending.push_back(
            '{ctx: qk_page_ctx, slot: qk_page_slot, written: bank_written[vis_take_bank],
            visible: bank_visible[vis_take_bank], scored: bank_scored[vis_take_bank]});
        bank_written[vis_take_bank] <= '0;
      end

      vis_count  <= vis_pending.size();
      vis_oldest <= (vis_pending.size() != 0) ? vis_pending[0] : '0;
    end
  end

  // Every header of aw_smax belongs to the oldest page it took
  a_tree_page_tag :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      vis_pg_take |-> vis_count != 0 && smax_pg_ctx == vis_oldest.ctx &&
                      smax_pg_slot == vis_oldest.slot)
  else begin
    failures++;
    $error("aw_attn: page header of context %0d slot %0d matches no page taken by aw_smax",
           $sampled(smax_pg_ctx), $sampled(smax_pg_slot));
  end

  a_tree_visible_agree :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      vis_p_take |-> vis_stream.written[smax_p_token] && smax_p_visible == vis_qk_token)
  else begin
    failures++;
    $error("aw_attn: token %0d of context %0d slot %0d seen by rows %h in aw_smax, %h in aw_qk",
           $sampled(smax_p_token), $sampled(vis_stream.ctx), $sampled(vis_stream.slot),
           $sampled(smax_p_visible), $sampled(vis_qk_token));
  end

  // A row that holds a score in aw_qk must see the token in aw_smax
  a_tree_scored_rows_seen :
  assert property (@(posedge clk) disable iff (!rst_n_sync) vis_p_take |-> vis_scored_hidden == '0)
  else begin
    failures++;
    $error("aw_attn: token %0d of context %0d scored in rows %h that aw_smax hides",
           $sampled(smax_p_token), $sampled(vis_stream.ctx), $sampled(vis_scored_hidden));
  end

  c_tree_rows_split :
  cover property (@(posedge clk) disable iff (!rst_n_sync)
      vis_p_take && smax_p_visible != '0 && smax_p_visible != '1);

endmodule
