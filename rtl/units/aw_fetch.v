// ============================================================================
// aw_fetch.v : AXI read issue and tag-ordered return
// ============================================================================

module aw_fetch #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    csr_kv_inflight,
    csr_rd_valid,
    csr_rd_addr,
    csr_rd_beats,
    csr_rd_ctx,
    csr_rd_urgent,
    csr_rd_user,
    mask_rd_valid,
    mask_rd_addr,
    mask_rd_beats,
    mask_rd_ctx,
    mask_rd_urgent,
    mask_rd_user,
    mask_rd_ahead,
    ptw_rd_valid,
    ptw_rd_addr,
    ptw_rd_beats,
    ptw_rd_ctx,
    ptw_rd_urgent,
    ptw_rd_user,
    append_rd_valid,
    append_rd_addr,
    append_rd_beats,
    append_rd_ctx,
    append_rd_urgent,
    append_rd_user,
    sched_rd_valid,
    sched_rd_addr,
    sched_rd_beats,
    sched_rd_ctx,
    sched_rd_urgent,
    sched_rd_user,
    merge_rd_valid,
    merge_rd_addr,
    merge_rd_beats,
    merge_rd_ctx,
    merge_rd_urgent,
    merge_rd_user,
    fetch_rd_ready,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
    sched_kv_valid,
    fetch_kv_ready,
    sched_kv_slot,
    sched_kv_ctx,
    sched_kv_addr,
    sched_kv_urgent,
    sched_kv_hold,
    sched_bulk_pause,
    append_ok,
    append_fail,
    fetch_kv_issue,
    fetch_kv_issue_ctx,
    merge_dr_valid,
    fetch_dr_ready,
    merge_dr_addr,
    merge_dr_beats,
    merge_dr_ctx,
    merge_dr_urgent,
    merge_dr_buf,
    merge_dr_offset,
    fetch_buf_wr_en,
    fetch_buf_wr_slot,
    fetch_buf_wr_half,
    fetch_buf_wr_addr,
    fetch_buf_wr_data,
    fetch_qtr_done,
    fetch_qtr_slot,
    fetch_qtr_sel,
    fetch_qtr_err,
    fetch_mbuf_wr_en,
    fetch_mbuf_wr_buf,
    fetch_mbuf_wr_addr,
    fetch_mbuf_wr_data,
    fetch_mbuf_wr_err,
    fetch_ctx_busy
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [AW_ID_W-1:0] m_axi_arid;
  output wire [AW_ADDR_W-1:0] m_axi_araddr;
  output wire [AW_LEN_W-1:0] m_axi_arlen;
  output wire [AW_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [AW_AXI_BURST_W-1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [AW_AXI_CACHE_W-1:0] m_axi_arcache;
  output wire [AW_AXI_PROT_W-1:0] m_axi_arprot;
  output wire [AW_AXI_QOS_W-1:0] m_axi_arqos;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AW_ID_W-1:0] m_axi_rid;
  input wire [AW_DATA_W-1:0] m_axi_rdata;
  input wire [AW_AXI_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire [AW_KV_INFLIGHT_W-1:0] csr_kv_inflight;
  input wire csr_rd_valid;
  input wire [AW_ADDR_W-1:0] csr_rd_addr;
  input wire [AW_BEATS_W-1:0] csr_rd_beats;
  input wire [AW_CTX_W-1:0] csr_rd_ctx;
  input wire csr_rd_urgent;
  input wire [AW_USER_W-1:0] csr_rd_user;
  input wire mask_rd_valid;
  input wire [AW_ADDR_W-1:0] mask_rd_addr;
  input wire [AW_BEATS_W-1:0] mask_rd_beats;
  input wire [AW_CTX_W-1:0] mask_rd_ctx;
  input wire mask_rd_urgent;
  input wire [AW_USER_W-1:0] mask_rd_user;
  input wire mask_rd_ahead;
  input wire ptw_rd_valid;
  input wire [AW_ADDR_W-1:0] ptw_rd_addr;
  input wire [AW_BEATS_W-1:0] ptw_rd_beats;
  input wire [AW_CTX_W-1:0] ptw_rd_ctx;
  input wire ptw_rd_urgent;
  input wire [AW_USER_W-1:0] ptw_rd_user;
  input wire append_rd_valid;
  input wire [AW_ADDR_W-1:0] append_rd_addr;
  input wire [AW_BEATS_W-1:0] append_rd_beats;
  input wire [AW_CTX_W-1:0] append_rd_ctx;
  input wire append_rd_urgent;
  input wire [AW_USER_W-1:0] append_rd_user;
  input wire sched_rd_valid;
  input wire [AW_ADDR_W-1:0] sched_rd_addr;
  input wire [AW_BEATS_W-1:0] sched_rd_beats;
  input wire [AW_CTX_W-1:0] sched_rd_ctx;
  input wire sched_rd_urgent;
  input wire [AW_USER_W-1:0] sched_rd_user;
  input wire merge_rd_valid;
  input wire [AW_ADDR_W-1:0] merge_rd_addr;
  input wire [AW_BEATS_W-1:0] merge_rd_beats;
  input wire [AW_CTX_W-1:0] merge_rd_ctx;
  input wire merge_rd_urgent;
  input wire [AW_USER_W-1:0] merge_rd_user;
  output wire [AW_CLIENTS-1:0] fetch_rd_ready;
  output wire [AW_CLIENTS-1:0] fetch_rd_valid;
  output wire [AW_DATA_W-1:0] fetch_rd_data;
  output wire fetch_rd_err;
  output wire fetch_rd_last;
  output wire [AW_CTX_W-1:0] fetch_rd_ctx;
  output wire [AW_USER_W-1:0] fetch_rd_user;
  output wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  input wire sched_kv_valid;
  output wire fetch_kv_ready;
  input wire [AW_SLOT_W-1:0] sched_kv_slot;
  input wire [AW_CTX_W-1:0] sched_kv_ctx;
  input wire [AW_ADDR_W-1:0] sched_kv_addr;
  input wire sched_kv_urgent;
  input wire sched_kv_hold;
  input wire sched_bulk_pause;
  input wire [AW_CTX_NUM-1:0] append_ok;
  input wire [AW_CTX_NUM-1:0] append_fail;
  output wire fetch_kv_issue;
  output wire [AW_CTX_W-1:0] fetch_kv_issue_ctx;
  input wire merge_dr_valid;
  output wire fetch_dr_ready;
  input wire [AW_ADDR_W-1:0] merge_dr_addr;
  input wire [AW_BEATS_W-1:0] merge_dr_beats;
  input wire [AW_CTX_W-1:0] merge_dr_ctx;
  input wire merge_dr_urgent;
  input wire [AW_MERGE_BUF_W-1:0] merge_dr_buf;
  input wire [AW_MERGE_BUF_ADDR_W-1:0] merge_dr_offset;
  output wire fetch_buf_wr_en;
  output wire [AW_SLOT_W-1:0] fetch_buf_wr_slot;
  output wire fetch_buf_wr_half;
  output wire [AW_BUF_ADDR_W-1:0] fetch_buf_wr_addr;
  output wire [AW_DATA_W-1:0] fetch_buf_wr_data;
  output wire fetch_qtr_done;
  output wire [AW_SLOT_W-1:0] fetch_qtr_slot;
  output wire [AW_QTR_W-1:0] fetch_qtr_sel;
  output wire fetch_qtr_err;
  output wire fetch_mbuf_wr_en;
  output wire [AW_MERGE_BUF_W-1:0] fetch_mbuf_wr_buf;
  output wire [AW_MERGE_BUF_ADDR_W-1:0] fetch_mbuf_wr_addr;
  output wire [AW_DATA_W-1:0] fetch_mbuf_wr_data;
  output wire fetch_mbuf_wr_err;
  output wire [AW_CTX_NUM-1:0] fetch_ctx_busy;

  // ---- Variant shape ----
  localparam HALF_BURSTS = (VARIANT != AW_VARIANT_B16) ? AW_HALF_BURSTS_I8 : AW_HALF_BURSTS_B16;
  localparam QTR_BURSTS = (VARIANT != AW_VARIANT_B16) ? AW_QTR_BURSTS_I8 : AW_QTR_BURSTS_B16;
  localparam HALF_SHIFT = (VARIANT != AW_VARIANT_B16) ? 3 : 4;
  localparam PAGE_BURSTS = 2 * HALF_BURSTS;
  localparam IDX_W = 6;
  localparam QCNT_W = 4;
  localparam QTRS = AW_QTRS * AW_SLOTS;
  localparam QTR_INDEX_W = AW_SLOT_W + AW_QTR_W;
  localparam [IDX_W-1:0] IDX_END = PAGE_BURSTS;
  localparam [QCNT_W-1:0] QCNT_LAST = QTR_BURSTS - 1;
  localparam [AW_KV_INFLIGHT_W-1:0] KV_ONE = 1;

  // ---- Fixed read attributes ----
  localparam [AW_AXI_SIZE_W-1:0] AR_SIZE = AW_BEAT_SHIFT;
  localparam [AW_AXI_BURST_W-1:0] AR_BURST_INCR = 1;
  localparam [AW_AXI_CACHE_W-1:0] AR_CACHE = 4'b0011;
  localparam [AW_LEN_W-1:0] AR_LEN_KV = AW_BURST_BEATS - 1;
  localparam AXI_RESP_ERR_BIT = 1;

  // ---- KV read user field: slot, half, burst ----
  localparam KV_HALF_BIT = AW_BEAT_IDX_W;
  localparam KV_SLOT_LSB = AW_BEAT_IDX_W + 1;
  localparam BURST_BYTES_SHIFT = AW_BEAT_SHIFT + AW_BEAT_IDX_W;

  // ---- Result burst user field: buffer, first word ----
  localparam MBUF_BUF_LSB = AW_MERGE_BUF_ADDR_W;
  localparam [AW_MERGE_BUF_ADDR_W-AW_BEAT_IDX_W-1:0] MBUF_BEAT_PAD = 0;

  integer i;
  integer j;

  // ---- Run enable ----
  // Held low through reset so that no request or command is taken until
  // the first edge after release.
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // ==========================================================================
  // ---- Tag table ----
  // ==========================================================================
  // A KV tag keeps {slot, half, burst} in its user field, and a merge
  // result tag {buffer, first word}.
  reg  [   AW_RD_TAGS-1:0] tag_busy_q;
  reg  [   AW_RD_TAGS-1:0] tag_kv_q;
  reg  [   AW_RD_TAGS-1:0] tag_merge_q;
  reg  [  AW_CLIENT_W-1:0] tag_client_q             [0:AW_RD_TAGS-1];
  reg  [     AW_CTX_W-1:0] tag_ctx_q                [0:AW_RD_TAGS-1];
  reg  [    AW_USER_W-1:0] tag_user_q               [0:AW_RD_TAGS-1];
  reg  [AW_BEAT_IDX_W-1:0] tag_beat_q               [0:AW_RD_TAGS-1];

  // ---- Free tag ----
  reg  [  AW_RD_TAG_W-1:0] free_tag;
  wire                     tag_avail = ~&tag_busy_q;

  always @(*) begin
    free_tag = {AW_RD_TAG_W{1'b0}};
    for (i = AW_RD_TAGS - 1; i >= 0; i = i - 1) begin
      if (!tag_busy_q[i]) begin
        free_tag = i[AW_RD_TAG_W-1:0];
      end
    end
  end

  // ==========================================================================
  // ---- KV slots ----
  // ==========================================================================
  reg [AW_SLOTS-1:0] slot_active_q;
  reg [AW_SLOTS-1:0] slot_urgent_q;
  reg [AW_SLOTS-1:0] slot_hold_q;
  reg [AW_CTX_W-1:0] slot_ctx_q[0:AW_SLOTS-1];
  reg [AW_ADDR_W-1:0] slot_addr_q[0:AW_SLOTS-1];
  reg [IDX_W-1:0] slot_idx_q[0:AW_SLOTS-1];
  reg [AW_SLOTS-1:0] slot_older_q[0:AW_SLOTS-1];

  // ---- Quarter state, index {slot, half, part} ----
  reg [QCNT_W-1:0] qtr_count_q[0:QTRS-1];
  reg [QTRS-1:0] qtr_err_q;
  reg [QTRS-1:0] qtr_pend_q;
  reg [QTRS-1:0] qtr_sent_q;

  // ---- Command accept ----
  wire kv_take = sched_kv_valid && fetch_kv_ready;

  // Ready is a level that depends on no input, because the scheduler's
  // valid waits on it. A slot is always released here before its buffer
  // quarters are free again, so a command always names a free slot.
  assign fetch_kv_ready = run_q && !(&slot_active_q);

  // ---- Slot eligibility ----
  reg [AW_SLOTS-1:0] slot_elig;
  reg [AW_SLOTS-1:0] slot_fail;

  always @(*) begin
    for (i = 0; i < AW_SLOTS; i = i + 1) begin
      slot_elig[i] = slot_active_q[i] && (slot_idx_q[i] != IDX_END) &&
          (!slot_hold_q[i] || append_ok[slot_ctx_q[i]]) && (slot_urgent_q[i] || !sched_bulk_pause);
      slot_fail[i] = slot_active_q[i] && slot_hold_q[i] && (slot_idx_q[i] == {IDX_W{1'b0}}) &&
          !append_ok[slot_ctx_q[i]] && append_fail[slot_ctx_q[i]];
    end
  end

  // ---- Slot pick: urgent first, then oldest ----
  reg [AW_SLOTS-1:0] slot_pick;

  always @(*) begin
    for (i = 0; i < AW_SLOTS; i = i + 1) begin
      slot_pick[i] = slot_elig[i];
      for (j = 0; j < AW_SLOTS; j = j + 1) begin
        if ((j != i) && slot_elig[j] && ((slot_urgent_q[j] && !slot_urgent_q[i]) ||
            ((slot_urgent_q[j] == slot_urgent_q[i]) && slot_older_q[j][i]))) begin
          slot_pick[i] = 1'b0;
        end
      end
    end
  end

  reg [AW_SLOT_W-1:0] pick_slot;

  always @(*) begin
    pick_slot = {AW_SLOT_W{1'b0}};
    for (i = AW_SLOTS - 1; i >= 0; i = i - 1) begin
      if (slot_pick[i]) begin
        pick_slot = i[AW_SLOT_W-1:0];
      end
    end
  end

  // ==========================================================================
  // ---- Arbitration ----
  // ==========================================================================
  // One address register, loaded only when empty. A burst therefore leaves
  // at most every second cycle, which is far above the data rate, and no
  // ready output depends on arready.
  reg ar_valid_q;
  reg [AW_RD_TAG_W-1:0] ar_tag_q;
  reg [AW_ADDR_W-1:0] ar_addr_q;
  reg [AW_LEN_W-1:0] ar_len_q;
  reg ar_kv_q;
  reg [AW_CTX_W-1:0] ar_ctx_q;

  reg [AW_KV_INFLIGHT_W-1:0] data_count_q;

  wire issue_ok = run_q && !ar_valid_q && tag_avail;
  wire data_room = data_count_q < csr_kv_inflight;

  // ---- Control clients ----
  wire [AW_CL_MERGE-1:0] attn_client_valid = {
    sched_rd_valid, append_rd_valid, ptw_rd_valid, mask_rd_valid, csr_rd_valid
  };
  wire [AW_CL_MERGE-1:0] attn_client_urgent = {
    sched_rd_urgent, append_rd_urgent, ptw_rd_urgent, mask_rd_urgent, csr_rd_urgent
  };
  wire [AW_CLIENTS-1:0] client_valid = {merge_rd_valid, attn_client_valid};
  wire [AW_CLIENTS-1:0] client_urgent = {merge_rd_urgent, attn_client_urgent};
  wire [AW_CLIENTS-1:0] client_want = (|(client_valid & client_urgent)) ?
      (client_valid & client_urgent) : client_valid;

  // ---- Later mask bursts ----
  // A mask burst that does not start at line 0 waits for aw_ptw and
  // aw_append, and with mask_rd_ahead low also for every other client. It
  // goes ahead of Q otherwise, because its leaf lines hold up the first page
  // token and so the first translation. The wait is found from the valids
  // beside client_want, to keep it off the grant path. When it holds, a
  // request of the mask's urgency stands, so the pick is never empty.
  localparam [AW_CLIENTS-1:0] CLIENT_MASK = 1 << AW_CL_MASK;
  localparam [AW_CLIENTS-1:0] CLIENT_FIRST = (1 << AW_CL_PTW) | (1 << AW_CL_APPEND);
  wire [AW_CLIENTS-1:0] mask_waits_for = (mask_rd_ahead ? CLIENT_FIRST : ~CLIENT_MASK) &
      (mask_rd_urgent ? client_urgent : {AW_CLIENTS{1'b1}});
  wire mask_behind = (mask_rd_user != {AW_USER_W{1'b0}}) && (|(client_valid & mask_waits_for));
  wire [AW_CLIENTS-1:0] client_pick = client_want & ~(mask_behind ? CLIENT_MASK : {AW_CLIENTS{1'b0}});

  reg [AW_CLIENTS-1:0] client_grant;
  reg [AW_CLIENT_W-1:0] grant_client;

  always @(*) begin
    client_grant = {AW_CLIENTS{1'b0}};
    grant_client = {AW_CLIENT_W{1'b0}};
    for (i = AW_CLIENTS - 1; i >= 0; i = i - 1) begin
      if (client_pick[i]) begin
        client_grant = {AW_CLIENTS{1'b0}};
        client_grant[i] = 1'b1;
        grant_client = i[AW_CLIENT_W-1:0];
      end
    end
  end

  // ---- Data bursts: KV and merge results ----
  // Urgent bursts go first. Within one urgency a slot and aw_merge take
  // turns, so that neither a streaming page nor a merge holds the other off.
  reg merge_turn_q;

  wire slot_any = |slot_pick;
  wire slot_any_urgent = |(slot_pick & slot_urgent_q);
  wire merge_elig = merge_dr_valid && (merge_dr_urgent || !sched_bulk_pause);
  wire merge_first = merge_elig && (!slot_any || (merge_dr_urgent && !slot_any_urgent) ||
      ((merge_dr_urgent == slot_any_urgent) && merge_turn_q));

  wire ctrl_issue = issue_ok && (|client_valid);
  wire data_issue_ok = issue_ok && !(|client_valid) && data_room;
  wire kv_issue = data_issue_ok && slot_any && !merge_first;
  wire merge_issue = data_issue_ok && merge_first;

  assign fetch_rd_ready = ctrl_issue ? client_grant : {AW_CLIENTS{1'b0}};
  assign fetch_dr_ready = merge_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_turn_q <= 1'b0;
    end else if (kv_issue) begin
      merge_turn_q <= 1'b1;
    end else if (merge_issue) begin
      merge_turn_q <= 1'b0;
    end
  end

  // ---- Granted request ----
  reg [ AW_ADDR_W-1:0] grant_addr;
  reg [AW_BEATS_W-1:0] grant_beats;
  reg [  AW_CTX_W-1:0] grant_ctx;
  reg [ AW_USER_W-1:0] grant_user;

  always @(*) begin
    case (grant_client)
      AW_CL_MASK: begin
        grant_addr  = mask_rd_addr;
        grant_beats = mask_rd_beats;
        grant_ctx   = mask_rd_ctx;
        grant_user  = mask_rd_user;
      end
      AW_CL_PTW: begin
        grant_addr  = ptw_rd_addr;
        grant_beats = ptw_rd_beats;
        grant_ctx   = ptw_rd_ctx;
        grant_user  = ptw_rd_user;
      end
      AW_CL_APPEND: begin
        grant_addr  = append_rd_addr;
        grant_beats = append_rd_beats;
        grant_ctx   = append_rd_ctx;
        grant_user  = append_rd_user;
      end
      AW_CL_SCHED: begin
        grant_addr  = sched_rd_addr;
        grant_beats = sched_rd_beats;
        grant_ctx   = sched_rd_ctx;
        grant_user  = sched_rd_user;
      end
      AW_CL_MERGE: begin
        grant_addr  = merge_rd_addr;
        grant_beats = merge_rd_beats;
        grant_ctx   = merge_rd_ctx;
        grant_user  = merge_rd_user;
      end
      default: begin
        grant_addr  = csr_rd_addr;
        grant_beats = csr_rd_beats;
        grant_ctx   = csr_rd_ctx;
        grant_user  = csr_rd_user;
      end
    endcase
  end

  // ---- Picked KV burst ----
  wire [IDX_W-1:0] pick_idx = slot_idx_q[pick_slot];
  wire pick_half = pick_idx[HALF_SHIFT];
  wire [AW_BEAT_IDX_W-1:0] pick_burst = {
    {(AW_BEAT_IDX_W - HALF_SHIFT) {1'b0}}, pick_idx[HALF_SHIFT-1:0]
  };
  wire [AW_USER_W-1:0] pick_user = {1'b0, pick_slot, pick_half, pick_burst};

  // ---- Address register ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_kv_q    <= 1'b0;
    end else if (ctrl_issue || kv_issue || merge_issue) begin
      ar_valid_q <= 1'b1;
      ar_kv_q    <= kv_issue;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  // The ID and length are reset because they reach the AXI ports and must
  // be known from reset on, not only after the first burst.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_tag_q <= {AW_RD_TAG_W{1'b0}};
      ar_len_q <= {AW_LEN_W{1'b0}};
    end else if (ctrl_issue) begin
      ar_tag_q <= free_tag;
      ar_len_q <= {{(AW_LEN_W - AW_BEATS_W) {1'b0}}, grant_beats - 1'b1};
    end else if (kv_issue) begin
      ar_tag_q <= free_tag;
      ar_len_q <= AR_LEN_KV;
    end else if (merge_issue) begin
      ar_tag_q <= free_tag;
      ar_len_q <= {{(AW_LEN_W - AW_BEATS_W) {1'b0}}, merge_dr_beats - 1'b1};
    end
  end

  always @(posedge clk) begin
    if (ctrl_issue) begin
      ar_addr_q <= grant_addr;
      ar_ctx_q  <= grant_ctx;
    end else if (kv_issue) begin
      ar_addr_q <= slot_addr_q[pick_slot];
      ar_ctx_q  <= slot_ctx_q[pick_slot];
    end else if (merge_issue) begin
      ar_addr_q <= merge_dr_addr;
      ar_ctx_q  <= merge_dr_ctx;
    end
  end

  assign m_axi_arvalid      = ar_valid_q;
  assign m_axi_arid         = {1'b0, ar_tag_q};
  assign m_axi_araddr       = ar_addr_q;
  assign m_axi_arlen        = ar_len_q;
  assign m_axi_arsize       = AR_SIZE;
  assign m_axi_arburst      = AR_BURST_INCR;
  assign m_axi_arlock       = 1'b0;
  assign m_axi_arcache      = AR_CACHE;
  assign m_axi_arprot       = {AW_AXI_PROT_W{1'b0}};
  assign m_axi_arqos        = {AW_AXI_QOS_W{1'b0}};

  assign fetch_kv_issue     = ar_valid_q && m_axi_arready && ar_kv_q;
  assign fetch_kv_issue_ctx = ar_ctx_q;

  // ==========================================================================
  // ---- Read data ----
  // ==========================================================================
  // rready follows the synchronized reset itself, so it is high in the
  // first cycle after release. No burst can be outstanding then.
  assign m_axi_rready       = rst_n;

  wire                   beat_fire = m_axi_rvalid && rst_n;
  wire [AW_RD_TAG_W-1:0] beat_tag = m_axi_rid[AW_RD_TAG_W-1:0];
  wire                   beat_kv = tag_kv_q[beat_tag];
  wire                   beat_merge = tag_merge_q[beat_tag];
  wire                   beat_err = m_axi_rresp[AXI_RESP_ERR_BIT];
  wire                   data_done = beat_fire && m_axi_rlast && (beat_kv || beat_merge);

  // ID bit 5 is always 0, and SLVERR and DECERR are treated alike
  wire                   unused_resp = &{1'b0, m_axi_rid[AW_ID_W-1], m_axi_rresp[0]};

  // ---- Tag table update ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_busy_q  <= {AW_RD_TAGS{1'b0}};
      tag_kv_q    <= {AW_RD_TAGS{1'b0}};
      tag_merge_q <= {AW_RD_TAGS{1'b0}};
      for (i = 0; i < AW_RD_TAGS; i = i + 1) begin
        tag_beat_q[i] <= {AW_BEAT_IDX_W{1'b0}};
      end
    end else begin
      if (beat_fire) begin
        tag_beat_q[beat_tag] <= tag_beat_q[beat_tag] + 1'b1;
        if (m_axi_rlast) begin
          tag_busy_q[beat_tag] <= 1'b0;
        end
      end
      if (ctrl_issue || kv_issue || merge_issue) begin
        tag_busy_q[free_tag]  <= 1'b1;
        tag_kv_q[free_tag]    <= kv_issue;
        tag_merge_q[free_tag] <= merge_issue;
        tag_beat_q[free_tag]  <= {AW_BEAT_IDX_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (ctrl_issue) begin
      tag_client_q[free_tag] <= grant_client;
      tag_ctx_q[free_tag]    <= grant_ctx;
      tag_user_q[free_tag]   <= grant_user;
    end else if (kv_issue) begin
      tag_client_q[free_tag] <= {AW_CLIENT_W{1'b0}};
      tag_ctx_q[free_tag]    <= slot_ctx_q[pick_slot];
      tag_user_q[free_tag]   <= pick_user;
    end else if (merge_issue) begin
      tag_client_q[free_tag] <= {AW_CLIENT_W{1'b0}};
      tag_ctx_q[free_tag]    <= merge_dr_ctx;
      tag_user_q[free_tag]   <= {merge_dr_buf, merge_dr_offset};
    end
  end

  // ---- Data bursts outstanding ----
  wire data_issue = kv_issue || merge_issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_count_q <= {AW_KV_INFLIGHT_W{1'b0}};
    end else if (data_issue && !data_done) begin
      data_count_q <= data_count_q + KV_ONE;
    end else if (data_done && !data_issue) begin
      data_count_q <= data_count_q - KV_ONE;
    end
  end

  // ---- Return register ----
  reg [   AW_CLIENTS-1:0] rd_valid_s1;
  reg                     kv_valid_s1;
  reg                     merge_valid_s1;
  reg [    AW_DATA_W-1:0] data_s1;
  reg                     err_s1;
  reg                     last_s1;
  reg [     AW_CTX_W-1:0] ctx_s1;
  reg [    AW_USER_W-1:0] user_s1;
  reg [AW_BEAT_IDX_W-1:0] beat_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1    <= {AW_CLIENTS{1'b0}};
      kv_valid_s1    <= 1'b0;
      merge_valid_s1 <= 1'b0;
    end else begin
      for (i = 0; i < AW_CLIENTS; i = i + 1) begin
        rd_valid_s1[i] <= beat_fire && !beat_kv && !beat_merge &&
            (tag_client_q[beat_tag] == i[AW_CLIENT_W-1:0]);
      end
      kv_valid_s1    <= beat_fire && beat_kv;
      merge_valid_s1 <= beat_fire && beat_merge;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      data_s1 <= m_axi_rdata;
      err_s1  <= beat_err;
      last_s1 <= m_axi_rlast;
      ctx_s1  <= tag_ctx_q[beat_tag];
      user_s1 <= tag_user_q[beat_tag];
      beat_s1 <= tag_beat_q[beat_tag];
    end
  end

  assign fetch_rd_valid = rd_valid_s1;
  assign fetch_rd_data  = data_s1;
  assign fetch_rd_err   = err_s1;
  assign fetch_rd_last  = last_s1;
  assign fetch_rd_ctx   = ctx_s1;
  assign fetch_rd_user  = user_s1;
  assign fetch_rd_beat  = beat_s1;

  // ---- Buffer write ----
  wire [  AW_SLOT_W-1:0] s1_slot = user_s1[KV_SLOT_LSB+:AW_SLOT_W];
  wire                   s1_half = user_s1[KV_HALF_BIT];
  wire                   s1_part = user_s1[HALF_SHIFT-1];
  wire [QTR_INDEX_W-1:0] s1_qtr_index = {s1_slot, s1_half, s1_part};

  assign fetch_buf_wr_en    = kv_valid_s1;
  assign fetch_buf_wr_slot  = s1_slot;
  assign fetch_buf_wr_half  = s1_half;
  assign fetch_buf_wr_addr  = {user_s1[3:0], beat_s1};
  assign fetch_buf_wr_data  = data_s1;

  // ---- Merge buffer write ----
  assign fetch_mbuf_wr_en   = merge_valid_s1;
  assign fetch_mbuf_wr_buf  = user_s1[MBUF_BUF_LSB+:AW_MERGE_BUF_W];
  assign fetch_mbuf_wr_addr = user_s1[AW_MERGE_BUF_ADDR_W-1:0] + {MBUF_BEAT_PAD, beat_s1};
  assign fetch_mbuf_wr_data = data_s1;
  assign fetch_mbuf_wr_err  = err_s1;

  // ==========================================================================
  // ---- Quarter close ----
  // ==========================================================================
  // Closed quarters are reported one a cycle, lowest index first.
  reg [QTR_INDEX_W-1:0] emit_index;

  always @(*) begin
    emit_index = {QTR_INDEX_W{1'b0}};
    for (i = QTRS - 1; i >= 0; i = i - 1) begin
      if (qtr_pend_q[i]) begin
        emit_index = i[QTR_INDEX_W-1:0];
      end
    end
  end

  wire                 emit = |qtr_pend_q;
  wire [AW_SLOT_W-1:0] emit_slot = emit_index[QTR_INDEX_W-1:AW_QTR_W];
  wire [  AW_QTRS-1:0] emit_slot_sent = qtr_sent_q[emit_slot*AW_QTRS+:AW_QTRS];
  wire [  AW_QTRS-1:0] emit_onehot = 1'b1 << emit_index[AW_QTR_W-1:0];

  reg                  qtr_done_q;
  reg  [AW_SLOT_W-1:0] qtr_slot_q;
  reg  [ AW_QTR_W-1:0] qtr_sel_q;
  reg                  qtr_err_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qtr_done_q    <= 1'b0;
      qtr_slot_q    <= {AW_SLOT_W{1'b0}};
      qtr_sel_q     <= {AW_QTR_W{1'b0}};
      qtr_err_out_q <= 1'b0;
    end else begin
      qtr_done_q <= emit;
      if (emit) begin
        qtr_slot_q    <= emit_slot;
        qtr_sel_q     <= emit_index[AW_QTR_W-1:0];
        qtr_err_out_q <= qtr_err_q[emit_index];
      end
    end
  end

  assign fetch_qtr_done = qtr_done_q;
  assign fetch_qtr_slot = qtr_slot_q;
  assign fetch_qtr_sel  = qtr_sel_q;
  assign fetch_qtr_err  = qtr_err_out_q;

  // ---- Slot and quarter state ----
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_active_q <= {AW_SLOTS{1'b0}};
      slot_urgent_q <= {AW_SLOTS{1'b0}};
      slot_hold_q   <= {AW_SLOTS{1'b0}};
      qtr_err_q     <= {QTRS{1'b0}};
      qtr_pend_q    <= {QTRS{1'b0}};
      qtr_sent_q    <= {QTRS{1'b0}};
      for (i = 0; i < AW_SLOTS; i = i + 1) begin
        slot_ctx_q[i]   <= {AW_CTX_W{1'b0}};
        slot_idx_q[i]   <= {IDX_W{1'b0}};
        slot_older_q[i] <= {AW_SLOTS{1'b0}};
      end
      for (i = 0; i < QTRS; i = i + 1) begin
        qtr_count_q[i] <= {QCNT_W{1'b0}};
      end
    end else begin

      // burst issue
      if (kv_issue) begin
        slot_idx_q[pick_slot] <= pick_idx + 1'b1;
      end

      // append failed, nothing is read and all four quarters close
      for (i = 0; i < AW_SLOTS; i = i + 1) begin
        if (slot_fail[i]) begin
          slot_idx_q[i] <= IDX_END;
          for (j = 0; j < AW_QTRS; j = j + 1) begin
            qtr_err_q[i*AW_QTRS+j]  <= 1'b1;
            qtr_pend_q[i*AW_QTRS+j] <= 1'b1;
          end
        end
      end

      // beats back
      if (kv_valid_s1) begin
        if (err_s1) begin
          qtr_err_q[s1_qtr_index] <= 1'b1;
        end
        if (last_s1) begin
          qtr_count_q[s1_qtr_index] <= qtr_count_q[s1_qtr_index] + 1'b1;
          if (qtr_count_q[s1_qtr_index] == QCNT_LAST) begin
            qtr_pend_q[s1_qtr_index] <= 1'b1;
          end
        end
      end

      // quarter reported, the slot ends with its fourth
      if (emit) begin
        qtr_pend_q[emit_index] <= 1'b0;
        qtr_sent_q[emit_index] <= 1'b1;
        if (&(emit_slot_sent | emit_onehot)) begin
          slot_active_q[emit_slot] <= 1'b0;
        end
      end

      // new command
      if (kv_take) begin
        slot_active_q[sched_kv_slot] <= 1'b1;
        slot_urgent_q[sched_kv_slot] <= sched_kv_urgent;
        slot_hold_q[sched_kv_slot]   <= sched_kv_hold;
        slot_ctx_q[sched_kv_slot]    <= sched_kv_ctx;
        slot_idx_q[sched_kv_slot]    <= {IDX_W{1'b0}};
        for (j = 0; j < AW_QTRS; j = j + 1) begin
          qtr_count_q[{sched_kv_slot, j[AW_QTR_W-1:0]}] <= {QCNT_W{1'b0}};
          qtr_err_q[{sched_kv_slot, j[AW_QTR_W-1:0]}]   <= 1'b0;
          qtr_pend_q[{sched_kv_slot, j[AW_QTR_W-1:0]}]  <= 1'b0;
          qtr_sent_q[{sched_kv_slot, j[AW_QTR_W-1:0]}]  <= 1'b0;
        end
        for (i = 0; i < AW_SLOTS; i = i + 1) begin
          slot_older_q[sched_kv_slot][i] <= 1'b0;
          slot_older_q[i][sched_kv_slot] <= (i[AW_SLOT_W-1:0] != sched_kv_slot) && slot_active_q[i];
        end
      end
    end
  end

  // ---- Next burst address ----
  // Every slot steps its own address, so the pick selects only which
  // register loads and no adder follows the slot pick.
  always @(posedge clk) begin
    for (i = 0; i < AW_SLOTS; i = i + 1) begin
      if (kv_take && (sched_kv_slot == i[AW_SLOT_W-1:0])) begin
        slot_addr_q[i] <= sched_kv_addr;
      end
      if (kv_issue && (pick_slot == i[AW_SLOT_W-1:0])) begin
        slot_addr_q[i] <= {
          slot_addr_q[i][AW_ADDR_W-1:BURST_BYTES_SHIFT] + 1'b1,
          slot_addr_q[i][BURST_BYTES_SHIFT-1:0]
        };
      end
    end
  end

  // ==========================================================================
  // ---- Context busy ----
  // ==========================================================================
  reg [AW_CTX_NUM-1:0] ctx_busy;

  always @(*) begin
    ctx_busy = {AW_CTX_NUM{1'b0}};
    for (i = 0; i < AW_RD_TAGS; i = i + 1) begin
      if (tag_busy_q[i]) begin
        ctx_busy[tag_ctx_q[i]] = 1'b1;
      end
    end
    for (i = 0; i < AW_SLOTS; i = i + 1) begin
      if (slot_active_q[i]) begin
        ctx_busy[slot_ctx_q[i]] = 1'b1;
      end
    end
    if ((|rd_valid_s1) || merge_valid_s1) begin
      ctx_busy[ctx_s1] = 1'b1;
    end
    if (qtr_done_q) begin
      ctx_busy[slot_ctx_q[qtr_slot_q]] = 1'b1;
    end
  end

  assign fetch_ctx_busy = ctx_busy;

endmodule
