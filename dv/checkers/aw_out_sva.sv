// ============================================================================
// aw_out_sva.sv : AXI write channel and ticket order checker
// ============================================================================

module aw_out_sva (
    input logic         clk,
    input logic         rst_n,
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
    input logic         csr_tkt_valid,
    input logic         out_tkt_ready,
    input logic [  1:0] csr_tkt_ctx,
    input logic [  2:0] csr_tkt_mode,
    input logic         out_rec_done,
    input logic [  1:0] out_rec_done_ctx,
    input logic         pv_out_valid,
    input logic         out_pv_ready,
    input logic [  1:0] pv_out_ctx,
    input logic         merge_out_valid,
    input logic         out_merge_ready,
    input logic [  1:0] merge_out_ctx,
    input logic         append_wr_valid,
    input logic         out_append_wr_ready,
    input logic [  4:0] append_wr_beats,
    input logic         append_wd_valid,
    input logic         out_append_wd_ready,
    input logic         append_wd_last,
    input logic         out_append_bresp_valid,
    // Internal events
    input logic         ticket_q,
    input logic [  2:0] ticket_mode_q,
    input logic [  1:0] ticket_ctx_q,
    input logic         burst_fire,
    input logic         record_fire,
    input logic [  6:0] assigned_q,
    input logic         fifo_push,
    input logic         fifo_push_ready
);

  localparam logic [2:0] MODE_NONE = 3'd0;
  localparam logic [2:0] MODE_ZERO = 3'd1;
  localparam logic [2:0] MODE_PV = 3'd2;
  localparam logic [2:0] MODE_DROP = 3'd3;
  localparam logic [2:0] MODE_MERGE = 3'd4;
  localparam logic [5:0] ID_RESULT = 6'd0;
  localparam logic [5:0] ID_APPEND = 6'd1;
  localparam int WRITES_MAX = 8;
  localparam int APPEND_RESERVED = 2;

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire tkt_fire = csr_tkt_valid && out_tkt_ready;

  // ---- Control known ----
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_bready,
        out_tkt_ready,
        out_rec_done,
        out_pv_ready,
        out_merge_ready,
        out_append_wr_ready,
        out_append_wd_ready,
        out_append_bresp_valid
      }
  ))
  else $error("aw_out: unknown control");

  // ---- Ticket handshake ----
  // The unit holds a ticket only when the port shows the transfer, so aw_csr
  // and aw_out never disagree about which ticket is taken.
  a_ticket_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ticket_q) |-> $past(tkt_fire))
  else $error("aw_out: ticket taken without a handshake on the ticket port");

  // ---- Reset ----
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) started && !rst_n |->
      !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !out_tkt_ready && !out_pv_ready &&
      !out_merge_ready && !out_append_wr_ready && !out_append_wd_ready)
  else $error("aw_out: channel active in reset");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready)
  else $error("aw_out: bready low outside reset");

  // ---- AXI stability ----
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache}
  ))
  else $error("aw_out: AW changed before awready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("aw_out: W changed before wready");

  // ---- Burst shape ----
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awsize == 3'd6) && (m_axi_awburst == 2'b01) &&
                        (m_axi_awcache == 4'b0011) && (m_axi_awlen < 16) &&
                        (m_axi_awaddr[5:0] == 6'd0))
  else $error("aw_out: burst attributes");

  a_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]}) < 7'd64)
  else $error("aw_out: burst crosses 4 KiB at %h", m_axi_awaddr);

  // ---- Write data follows the addresses ----
  int unsigned w_lens             [$];
  int unsigned w_beat;
  int          outstanding;
  int          result_outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_lens.delete();
      w_beat             <= 0;
      outstanding        <= 0;
      result_outstanding <= 0;
    end else begin
      if (aw_fire) w_lens.push_back(m_axi_awlen + 1);
      if (w_fire && w_lens.size() != 0) begin
        if (w_beat + 1 == w_lens[0]) begin
          void'(w_lens.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      outstanding <= outstanding + int'(aw_fire) - int'(b_fire);
      result_outstanding <= result_outstanding + int'(aw_fire && (m_axi_awid == ID_RESULT)) -
                            int'(b_fire && (m_axi_bid == ID_RESULT));
    end
  end

  a_w_has_address :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_lens.size() != 0)
  else $error("aw_out: write data ahead of its address");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && (w_lens.size() != 0) |-> m_axi_wlast == (w_beat + 1 == w_lens[0]))
  else $error("aw_out: wlast does not match awlen");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= WRITES_MAX)
  else $error("aw_out: %0d write bursts outstanding", outstanding);

  // Results and records leave two bursts free for an append's K and V rows
  a_append_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_outstanding <= WRITES_MAX - APPEND_RESERVED)
  else $error("aw_out: %0d result and record bursts outstanding", result_outstanding);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding > 0)
  else $error("aw_out: write response without a burst");

  // ---- Tickets, results and records ----
  wire writes_results = (ticket_mode_q == MODE_PV) || (ticket_mode_q == MODE_ZERO) ||
      (ticket_mode_q == MODE_MERGE);

  a_result_mode :
  assert property (@(posedge clk) disable iff (!rst_n) burst_fire |-> ticket_q && writes_results)
  else $error("aw_out: result burst for ticket mode %0d", ticket_mode_q);

  a_record_after_results :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_fire && writes_results |-> assigned_q == 7'd65)
  else $error("aw_out: record issued before the last result burst");

  a_stream_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      pv_out_valid && out_pv_ready |-> ticket_q && (pv_out_ctx == ticket_ctx_q) &&
                                       ((ticket_mode_q == MODE_PV) || (ticket_mode_q == MODE_DROP)))
  else $error("aw_out: stream of context %0d taken for ticket %0d", pv_out_ctx, ticket_ctx_q);

  // A MERGE ticket reads aw_merge only, and every other ticket aw_pv only
  a_merge_stream_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_out_valid && out_merge_ready |-> ticket_q && (merge_out_ctx == ticket_ctx_q) &&
                                             (ticket_mode_q == MODE_MERGE))
  else
    $error(
        "aw_out: merge stream of context %0d taken for ticket %0d mode %0d",
        merge_out_ctx,
        ticket_ctx_q,
        ticket_mode_q
    );

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_pv_ready && out_merge_ready))
  else $error("aw_out: both final stream sources taken at once");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_push_ready)
  else $error("aw_out: result FIFO pushed while full");

  // One completion per ticket, in ticket order
  logic [1:0] tickets[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tickets.delete();
    end else begin
      if (tkt_fire) tickets.push_back(csr_tkt_ctx);
      if (out_rec_done && tickets.size() != 0) void'(tickets.pop_front());
    end
  end

  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rec_done |-> (tickets.size() != 0) && (out_rec_done_ctx == tickets[0]))
  else $error("aw_out: completion for context %0d out of ticket order", out_rec_done_ctx);

  // ---- Append ----
  int append_bursts;
  int append_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_bursts <= 0;
      append_beat   <= 0;
    end else begin
      append_bursts <= append_bursts + int'(aw_fire && (m_axi_awid == ID_APPEND)) -
                       int'(out_append_bresp_valid);
      if (append_wd_valid && out_append_wd_ready)
        append_beat <= append_wd_last ? 0 : append_beat + 1;
    end
  end

  a_append_response :
  assert property (@(posedge clk) disable iff (!rst_n) out_append_bresp_valid |-> append_bursts > 0)
  else $error("aw_out: append response without an append burst");

  a_append_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_wr_valid |-> (append_wr_beats != 0) && (append_wr_beats <= 16))
  else $error("aw_out: append burst of %0d beats", append_wr_beats);

  // ---- Coverage ----
  c_mode_none :
  cover property (@(posedge clk) tkt_fire && csr_tkt_mode == MODE_NONE);
  c_mode_zero :
  cover property (@(posedge clk) tkt_fire && csr_tkt_mode == MODE_ZERO);
  c_mode_pv :
  cover property (@(posedge clk) tkt_fire && csr_tkt_mode == MODE_PV);
  c_mode_drop :
  cover property (@(posedge clk) tkt_fire && csr_tkt_mode == MODE_DROP);
  c_mode_merge :
  cover property (@(posedge clk) tkt_fire && csr_tkt_mode == MODE_MERGE);
  c_full_window :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == WRITES_MAX);
  c_append_beside_results :
  cover property (@(posedge clk) disable iff (!rst_n)
      append_wr_valid && (result_outstanding == WRITES_MAX - APPEND_RESERVED));

endmodule
