// ============================================================================
// aw_attn.v : decode-attention engine top level
// ============================================================================

module aw_attn #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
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
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    irq
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  localparam CHUNK_W = $clog2(AW_HEAD_DIM * AW_FP_W / AW_ACC_W);

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AW_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire [AW_AXI_PROT_W-1:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AW_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [AW_CSR_STRB_W-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [AW_AXI_RESP_W-1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AW_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire [AW_AXI_PROT_W-1:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AW_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [AW_AXI_RESP_W-1:0] s_axil_rresp;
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
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AW_ID_W-1:0] m_axi_awid;
  output wire [AW_ADDR_W-1:0] m_axi_awaddr;
  output wire [AW_LEN_W-1:0] m_axi_awlen;
  output wire [AW_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [AW_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [AW_AXI_CACHE_W-1:0] m_axi_awcache;
  output wire [AW_AXI_PROT_W-1:0] m_axi_awprot;
  output wire [AW_AXI_QOS_W-1:0] m_axi_awqos;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [AW_DATA_W-1:0] m_axi_wdata;
  output wire [AW_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AW_ID_W-1:0] m_axi_bid;
  input wire [AW_AXI_RESP_W-1:0] m_axi_bresp;
  output wire irq;

  // ---- Variant check ----
  // Verilog-2005 has no elaboration error, so an illegal VARIANT selects an
  // instance of a module that does not exist, which fails to elaborate.
  generate
    if ((VARIANT != AW_VARIANT_B16) && (VARIANT != AW_VARIANT_I8) &&
        (VARIANT != AW_VARIANT_F8)) begin : g_illegal_variant
      aw_attn_illegal_variant u_illegal_variant ();
    end
  endgenerate

  // ---- Reset ----
  wire rst_n_sync;

  aw_lib_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // ---- Unit interconnect ----
  wire csr_rd_valid;
  wire [AW_ADDR_W-1:0] csr_rd_addr;
  wire [AW_BEATS_W-1:0] csr_rd_beats;
  wire [AW_CTX_W-1:0] csr_rd_ctx;
  wire csr_rd_urgent;
  wire [AW_USER_W-1:0] csr_rd_user;
  wire [AW_ADDR_W-1:0] csr_kv_base;
  wire [AW_KV_HEADS_W-1:0] csr_kv_heads;
  wire [AW_KV_INFLIGHT_W-1:0] csr_kv_inflight;
  wire csr_start_valid;
  wire [AW_CTX_W-1:0] csr_start_ctx;
  wire csr_start_urgent;
  wire [AW_DATA_W-1:0] csr_start_desc;
  wire [AW_CTX_NUM-1:0] csr_urgent_accept;
  wire csr_end_ready;
  wire csr_tkt_valid;
  wire [AW_CTX_W-1:0] csr_tkt_ctx;
  wire [AW_MODE_W-1:0] csr_tkt_mode;
  wire [AW_ADDR_W-1:0] csr_tkt_out_addr;
  wire [AW_ADDR_W-1:0] csr_tkt_rec_addr;
  wire [AW_REC_W-1:0] csr_tkt_record;
  wire sched_end_valid;
  wire [AW_CTX_W-1:0] sched_end_ctx;
  wire [AW_STATUS_W-1:0] sched_end_status;
  wire [AW_IDX_W-1:0] sched_end_pages;
  wire [AW_MODE_W-1:0] sched_end_mode;
  wire sched_rd_valid;
  wire [AW_ADDR_W-1:0] sched_rd_addr;
  wire [AW_BEATS_W-1:0] sched_rd_beats;
  wire [AW_CTX_W-1:0] sched_rd_ctx;
  wire sched_rd_urgent;
  wire [AW_USER_W-1:0] sched_rd_user;
  wire sched_pg_ready;
  wire sched_pgq_pop;
  wire [AW_CTX_W-1:0] sched_pgq_pop_ctx;
  wire [AW_CTX_NUM-1:0] sched_abort;
  wire [AW_CTX_NUM-1:0] sched_ctx_err;
  wire [AW_CTX_NUM-1:0] sched_q_done;
  wire sched_alloc;
  wire [AW_SLOT_W-1:0] sched_alloc_slot;
  wire sched_kv_valid;
  wire [AW_SLOT_W-1:0] sched_kv_slot;
  wire [AW_CTX_W-1:0] sched_kv_ctx;
  wire [AW_ADDR_W-1:0] sched_kv_addr;
  wire sched_kv_urgent;
  wire sched_kv_hold;
  wire sched_bulk_pause;
  wire sched_slot_valid;
  wire [AW_SLOT_W-1:0] sched_slot_id;
  wire [AW_CTX_W-1:0] sched_slot_ctx;
  wire sched_slot_first;
  wire sched_slot_last;
  wire [AW_COUNT_W-1:0] sched_slot_count;
  wire [AW_TREE_J0_W-1:0] sched_slot_j0;
  wire sched_slot_block_only;
  wire [AW_FP_W-1:0] sched_slot_scale;
  wire [AW_FP_W-1:0] sched_slot_kscale;
  wire [AW_FP_W-1:0] sched_slot_vscale;
  wire sched_q_rd_gnt;
  wire sched_q_rd_valid;
  wire [AW_DATA_W-1:0] sched_q_rd_data;
  wire [AW_ACC_W-1:0] sched_acc_rdata;
  wire mask_rd_valid;
  wire [AW_ADDR_W-1:0] mask_rd_addr;
  wire [AW_BEATS_W-1:0] mask_rd_beats;
  wire [AW_CTX_W-1:0] mask_rd_ctx;
  wire mask_rd_urgent;
  wire [AW_USER_W-1:0] mask_rd_user;
  wire mask_rd_ahead;
  wire mask_pg_valid;
  wire [AW_CTX_W-1:0] mask_pg_ctx;
  wire [AW_PAGE_W-1:0] mask_pg_page;
  wire [AW_IDX_W-1:0] mask_pg_idx;
  wire [AW_COUNT_W-1:0] mask_pg_count;
  wire mask_pg_visit;
  wire mask_pg_last;
  wire mask_pg_tail;
  wire mask_pg_end;
  wire [AW_TREE_J0_W-1:0] mask_pg_j0;
  wire mask_pg_block_only;
  wire [AW_CTX_NUM-1:0] mask_hint_valid;
  wire [AW_CTX_NUM*AW_PAGE_W-1:0] mask_hint_page;
  wire mask_tree_valid;
  wire [AW_CTX_W-1:0] mask_tree_ctx;
  wire [AW_TREE_ROWS_W-1:0] mask_tree_rows;
  wire mask_err_valid;
  wire [AW_CTX_W-1:0] mask_err_ctx;
  wire [AW_STATUS_W-1:0] mask_err_code;
  wire [AW_RANK_W-1:0] mask_err_rank;
  wire [AW_CTX_NUM-1:0] mask_setup_done;
  wire [AW_CTX_NUM-1:0] mask_ctx_busy;
  wire ptw_rd_valid;
  wire [AW_ADDR_W-1:0] ptw_rd_addr;
  wire [AW_BEATS_W-1:0] ptw_rd_beats;
  wire [AW_CTX_W-1:0] ptw_rd_ctx;
  wire ptw_rd_urgent;
  wire [AW_USER_W-1:0] ptw_rd_user;
  wire ptw_pg_ready;
  wire ptw_pg_valid;
  wire [AW_CTX_W-1:0] ptw_pg_ctx;
  wire [AW_PAGE_W-1:0] ptw_pg_page;
  wire [AW_IDX_W-1:0] ptw_pg_idx;
  wire [AW_COUNT_W-1:0] ptw_pg_count;
  wire ptw_pg_visit;
  wire ptw_pg_last;
  wire ptw_pg_tail;
  wire ptw_pg_end;
  wire [AW_TREE_J0_W-1:0] ptw_pg_j0;
  wire ptw_pg_block_only;
  wire [AW_ADDR_W-1:0] ptw_pg_addr;
  wire [AW_FP_W-1:0] ptw_pg_kscale;
  wire [AW_FP_W-1:0] ptw_pg_vscale;
  wire [AW_FAULT_W-1:0] ptw_pg_fault;
  wire ptw_tail_valid;
  wire [AW_CTX_W-1:0] ptw_tail_ctx;
  wire [AW_IDX_W-1:0] ptw_tail_idx;
  wire [AW_ADDR_W-1:0] ptw_tail_addr;
  wire [AW_FP_W-1:0] ptw_tail_kscale;
  wire [AW_FP_W-1:0] ptw_tail_vscale;
  wire [AW_CTX_NUM-1:0] ptw_ctx_busy;
  wire [AW_CLIENTS-1:0] fetch_rd_ready;
  wire [AW_CLIENTS-1:0] fetch_rd_valid;
  wire [AW_DATA_W-1:0] fetch_rd_data;
  wire fetch_rd_err;
  wire fetch_rd_last;
  wire [AW_CTX_W-1:0] fetch_rd_ctx;
  wire [AW_USER_W-1:0] fetch_rd_user;
  wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  wire fetch_kv_ready;
  wire fetch_kv_issue;
  wire [AW_CTX_W-1:0] fetch_kv_issue_ctx;
  wire fetch_buf_wr_en;
  wire [AW_SLOT_W-1:0] fetch_buf_wr_slot;
  wire fetch_buf_wr_half;
  wire [AW_BUF_ADDR_W-1:0] fetch_buf_wr_addr;
  wire [AW_DATA_W-1:0] fetch_buf_wr_data;
  wire fetch_qtr_done;
  wire [AW_SLOT_W-1:0] fetch_qtr_slot;
  wire [AW_QTR_W-1:0] fetch_qtr_sel;
  wire fetch_qtr_err;
  wire [AW_CTX_NUM-1:0] fetch_ctx_busy;
  wire [AW_SLOTS-1:0] kvbuf_slot_free;
  wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_ready;
  wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_ready;
  wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_k_err;
  wire [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_err;
  wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  wire [AW_DATA_W-1:0] kvbuf_v_rdata;
  wire qk_slot_ready;
  wire qk_buf_rd_en;
  wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  wire qk_k_release;
  wire [AW_SLOT_W-1:0] qk_k_release_slot;
  wire [AW_PARTS-1:0] qk_k_release_part;
  wire qk_k_release_drop;
  wire qk_q_rd_en;
  wire [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  wire qk_sc_wr_en;
  wire [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank;
  wire [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  wire [AW_ROW_FP_W-1:0] qk_sc_wr_data;
  wire qk_page_valid;
  wire [AW_SCORE_BANK_W-1:0] qk_page_bank;
  wire qk_page_skip;
  wire [AW_SLOT_W-1:0] qk_page_slot;
  wire [AW_CTX_W-1:0] qk_page_ctx;
  wire qk_page_first;
  wire qk_page_last;
  wire [AW_COUNT_W-1:0] qk_page_count;
  wire [AW_FP_W-1:0] qk_page_vscale;
  wire [AW_TREE_ROWS_W-1:0] qk_page_tree_rows;
  wire [AW_TREE_J0_W-1:0] qk_page_j0;
  wire qk_page_block_only;
  wire [AW_ROW_FP_W-1:0] qk_page_max;
  wire smax_page_ready;
  wire smax_bank_free;
  wire [AW_SCORE_BANK_W-1:0] smax_bank_free_id;
  wire smax_pg_valid;
  wire smax_pg_skip;
  wire [AW_SLOT_W-1:0] smax_pg_slot;
  wire [AW_CTX_W-1:0] smax_pg_ctx;
  wire smax_pg_first;
  wire smax_pg_last;
  wire [AW_COUNT_W-1:0] smax_pg_count;
  wire [AW_ROW_FP_W-1:0] smax_pg_alpha;
  wire [AW_ROW_FP_W-1:0] smax_pg_m;
  wire smax_p_valid;
  wire [AW_ROW_BF_W-1:0] smax_p_data;
  wire [AW_ROWS-1:0] smax_p_visible;
  wire [AW_TOKEN_W-1:0] smax_p_token;
  wire [AW_ROW_FP_W-1:0] smax_p_l;
  wire pv_pg_ready;
  wire pv_p_ready;
  wire pv_buf_rd_en;
  wire [AW_SLOT_W-1:0] pv_buf_rd_slot;
  wire [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  wire pv_v_release;
  wire [AW_SLOT_W-1:0] pv_v_release_slot;
  wire [AW_PARTS-1:0] pv_v_release_part;
  wire pv_v_release_drop;
  wire pv_acc_en;
  wire pv_acc_we;
  wire [AW_ACC_ADDR_W-1:0] pv_acc_addr;
  wire [AW_ACC_W-1:0] pv_acc_wdata;
  wire pv_out_valid;
  wire [AW_CTX_W-1:0] pv_out_ctx;
  wire [AW_ROW_W-1:0] pv_out_row;
  wire [CHUNK_W-1:0] pv_out_chunk;
  wire [AW_ACC_W-1:0] pv_out_data;
  wire pv_out_last;
  wire [AW_ROW_FP_W-1:0] pv_out_m;
  wire [AW_ROW_FP_W-1:0] pv_out_l;
  wire out_tkt_ready;
  wire out_rec_done;
  wire [AW_CTX_W-1:0] out_rec_done_ctx;
  wire out_rec_done_err;
  wire out_rec_done_rewritten;
  wire out_pv_ready;
  wire out_append_wr_ready;
  wire out_append_wd_ready;
  wire out_append_bresp_valid;
  wire out_append_bresp_err;
  wire append_rd_valid;
  wire [AW_ADDR_W-1:0] append_rd_addr;
  wire [AW_BEATS_W-1:0] append_rd_beats;
  wire [AW_CTX_W-1:0] append_rd_ctx;
  wire append_rd_urgent;
  wire [AW_USER_W-1:0] append_rd_user;
  wire append_wr_valid;
  wire [AW_CTX_W-1:0] append_wr_ctx;
  wire [AW_ADDR_W-1:0] append_wr_addr;
  wire [AW_BEATS_W-1:0] append_wr_beats;
  wire append_wd_valid;
  wire [AW_DATA_W-1:0] append_wd_data;
  wire [AW_STRB_W-1:0] append_wd_strb;
  wire append_wd_last;
  wire [AW_CTX_NUM-1:0] append_ok;
  wire [AW_CTX_NUM-1:0] append_fail;
  wire [AW_CTX_NUM-1:0] append_src_done;
  wire append_err_valid;
  wire [AW_CTX_W-1:0] append_err_ctx;
  wire [AW_STATUS_W-1:0] append_err_code;
  wire [AW_RANK_W-1:0] append_err_rank;
  wire [AW_CTX_NUM-1:0] append_ctx_busy;
  wire [AW_CTX_NUM*AW_SAT_W-1:0] append_sat_count;
  wire csr_start_merge;
  wire csr_start_alone;
  wire sched_merge_valid;
  wire [AW_CTX_W-1:0] sched_merge_ctx;
  wire sched_merge_urgent;
  wire [AW_MERGE_K_W-1:0] sched_merge_count;
  wire [AW_ADDR_W-1:0] sched_merge_list;
  wire merge_rd_valid;
  wire [AW_ADDR_W-1:0] merge_rd_addr;
  wire [AW_BEATS_W-1:0] merge_rd_beats;
  wire [AW_CTX_W-1:0] merge_rd_ctx;
  wire merge_rd_urgent;
  wire [AW_USER_W-1:0] merge_rd_user;
  wire merge_dr_valid;
  wire fetch_dr_ready;
  wire [AW_ADDR_W-1:0] merge_dr_addr;
  wire [AW_BEATS_W-1:0] merge_dr_beats;
  wire [AW_CTX_W-1:0] merge_dr_ctx;
  wire merge_dr_urgent;
  wire [AW_MERGE_BUF_W-1:0] merge_dr_buf;
  wire [AW_MERGE_BUF_ADDR_W-1:0] merge_dr_offset;
  wire fetch_mbuf_wr_en;
  wire [AW_MERGE_BUF_W-1:0] fetch_mbuf_wr_buf;
  wire [AW_MERGE_BUF_ADDR_W-1:0] fetch_mbuf_wr_addr;
  wire [AW_DATA_W-1:0] fetch_mbuf_wr_data;
  wire fetch_mbuf_wr_err;
  wire merge_err_valid;
  wire [AW_CTX_W-1:0] merge_err_ctx;
  wire [AW_STATUS_W-1:0] merge_err_code;
  wire [AW_RANK_W-1:0] merge_err_rank;
  wire merge_done;
  wire [AW_CTX_W-1:0] merge_done_ctx;
  wire merge_done_ok;
  wire merge_out_valid;
  wire out_merge_ready;
  wire [AW_CTX_W-1:0] merge_out_ctx;
  wire [AW_ROW_W-1:0] merge_out_row;
  wire [CHUNK_W-1:0] merge_out_chunk;
  wire [AW_ACC_W-1:0] merge_out_data;
  wire merge_out_last;
  wire [AW_ROW_FP_W-1:0] merge_out_m;
  wire [AW_ROW_FP_W-1:0] merge_out_l;

  // ---- Attention job start ----
  // Merge starts are kept from aw_mask, aw_ptw and aw_append
  wire attn_start_valid = csr_start_valid & ~csr_start_merge;

  // ---- Control registers, rings and completion records ----
  aw_csr #(
      .VARIANT(VARIANT)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n_sync),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .csr_rd_valid(csr_rd_valid),
      .fetch_rd_ready(fetch_rd_ready[AW_CL_CSR]),
      .csr_rd_addr(csr_rd_addr),
      .csr_rd_beats(csr_rd_beats),
      .csr_rd_ctx(csr_rd_ctx),
      .csr_rd_urgent(csr_rd_urgent),
      .csr_rd_user(csr_rd_user),
      .fetch_rd_valid(fetch_rd_valid[AW_CL_CSR]),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .csr_kv_base(csr_kv_base),
      .csr_kv_heads(csr_kv_heads),
      .csr_kv_inflight(csr_kv_inflight),
      .csr_start_valid(csr_start_valid),
      .csr_start_ctx(csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .csr_start_desc(csr_start_desc),
      .csr_start_merge(csr_start_merge),
      .csr_start_alone(csr_start_alone),
      .csr_urgent_accept(csr_urgent_accept),
      .sched_end_valid(sched_end_valid),
      .csr_end_ready(csr_end_ready),
      .sched_end_ctx(sched_end_ctx),
      .sched_end_status(sched_end_status),
      .sched_end_pages(sched_end_pages),
      .sched_end_mode(sched_end_mode),
      .append_sat_count(append_sat_count),
      .csr_tkt_valid(csr_tkt_valid),
      .out_tkt_ready(out_tkt_ready),
      .csr_tkt_ctx(csr_tkt_ctx),
      .csr_tkt_mode(csr_tkt_mode),
      .csr_tkt_out_addr(csr_tkt_out_addr),
      .csr_tkt_rec_addr(csr_tkt_rec_addr),
      .csr_tkt_record(csr_tkt_record),
      .out_rec_done(out_rec_done),
      .out_rec_done_ctx(out_rec_done_ctx),
      .out_rec_done_err(out_rec_done_err),
      .out_rec_done_rewritten(out_rec_done_rewritten)
  );

  // ---- Job contexts, page slots and context storage ----
  aw_sched #(
      .VARIANT(VARIANT)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_start_valid(csr_start_valid),
      .csr_start_ctx(csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .csr_start_desc(csr_start_desc),
      .csr_start_merge(csr_start_merge),
      .csr_urgent_accept(csr_urgent_accept),
      .sched_end_valid(sched_end_valid),
      .csr_end_ready(csr_end_ready),
      .sched_end_ctx(sched_end_ctx),
      .sched_end_status(sched_end_status),
      .sched_end_pages(sched_end_pages),
      .sched_end_mode(sched_end_mode),
      .sched_merge_valid(sched_merge_valid),
      .sched_merge_ctx(sched_merge_ctx),
      .sched_merge_urgent(sched_merge_urgent),
      .sched_merge_count(sched_merge_count),
      .sched_merge_list(sched_merge_list),
      .merge_err_valid(merge_err_valid),
      .merge_err_ctx(merge_err_ctx),
      .merge_err_code(merge_err_code),
      .merge_err_rank(merge_err_rank),
      .merge_done(merge_done),
      .merge_done_ctx(merge_done_ctx),
      .merge_done_ok(merge_done_ok),
      .sched_rd_valid(sched_rd_valid),
      .fetch_rd_ready(fetch_rd_ready[AW_CL_SCHED]),
      .sched_rd_addr(sched_rd_addr),
      .sched_rd_beats(sched_rd_beats),
      .sched_rd_ctx(sched_rd_ctx),
      .sched_rd_urgent(sched_rd_urgent),
      .sched_rd_user(sched_rd_user),
      .fetch_rd_valid(fetch_rd_valid[AW_CL_SCHED]),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .ptw_pg_valid(ptw_pg_valid),
      .sched_pg_ready(sched_pg_ready),
      .ptw_pg_ctx(ptw_pg_ctx),
      .ptw_pg_page(ptw_pg_page),
      .ptw_pg_idx(ptw_pg_idx),
      .ptw_pg_count(ptw_pg_count),
      .ptw_pg_visit(ptw_pg_visit),
      .ptw_pg_last(ptw_pg_last),
      .ptw_pg_tail(ptw_pg_tail),
      .ptw_pg_end(ptw_pg_end),
      .ptw_pg_j0(ptw_pg_j0),
      .ptw_pg_block_only(ptw_pg_block_only),
      .ptw_pg_addr(ptw_pg_addr),
      .ptw_pg_kscale(ptw_pg_kscale),
      .ptw_pg_vscale(ptw_pg_vscale),
      .ptw_pg_fault(ptw_pg_fault),
      .sched_pgq_pop(sched_pgq_pop),
      .sched_pgq_pop_ctx(sched_pgq_pop_ctx),
      .mask_err_valid(mask_err_valid),
      .mask_err_ctx(mask_err_ctx),
      .mask_err_code(mask_err_code),
      .mask_err_rank(mask_err_rank),
      .append_err_valid(append_err_valid),
      .append_err_ctx(append_err_ctx),
      .append_err_code(append_err_code),
      .append_err_rank(append_err_rank),
      .mask_setup_done(mask_setup_done),
      .append_src_done(append_src_done),
      .mask_ctx_busy(mask_ctx_busy),
      .ptw_ctx_busy(ptw_ctx_busy),
      .fetch_ctx_busy(fetch_ctx_busy),
      .append_ctx_busy(append_ctx_busy),
      .sched_abort(sched_abort),
      .sched_ctx_err(sched_ctx_err),
      .sched_q_done(sched_q_done),
      .kvbuf_slot_free(kvbuf_slot_free),
      .sched_alloc(sched_alloc),
      .sched_alloc_slot(sched_alloc_slot),
      .sched_kv_valid(sched_kv_valid),
      .fetch_kv_ready(fetch_kv_ready),
      .sched_kv_slot(sched_kv_slot),
      .sched_kv_ctx(sched_kv_ctx),
      .sched_kv_addr(sched_kv_addr),
      .sched_kv_urgent(sched_kv_urgent),
      .sched_kv_hold(sched_kv_hold),
      .fetch_kv_issue(fetch_kv_issue),
      .fetch_kv_issue_ctx(fetch_kv_issue_ctx),
      .fetch_qtr_done(fetch_qtr_done),
      .fetch_qtr_slot(fetch_qtr_slot),
      .fetch_qtr_sel(fetch_qtr_sel),
      .fetch_qtr_err(fetch_qtr_err),
      .sched_bulk_pause(sched_bulk_pause),
      .sched_slot_valid(sched_slot_valid),
      .qk_slot_ready(qk_slot_ready),
      .sched_slot_id(sched_slot_id),
      .sched_slot_ctx(sched_slot_ctx),
      .sched_slot_first(sched_slot_first),
      .sched_slot_last(sched_slot_last),
      .sched_slot_count(sched_slot_count),
      .sched_slot_j0(sched_slot_j0),
      .sched_slot_block_only(sched_slot_block_only),
      .sched_slot_scale(sched_slot_scale),
      .sched_slot_kscale(sched_slot_kscale),
      .sched_slot_vscale(sched_slot_vscale),
      .qk_q_rd_en(qk_q_rd_en),
      .qk_q_rd_addr(qk_q_rd_addr),
      .sched_q_rd_gnt(sched_q_rd_gnt),
      .sched_q_rd_valid(sched_q_rd_valid),
      .sched_q_rd_data(sched_q_rd_data),
      .pv_acc_en(pv_acc_en),
      .pv_acc_we(pv_acc_we),
      .pv_acc_addr(pv_acc_addr),
      .pv_acc_wdata(pv_acc_wdata),
      .sched_acc_rdata(sched_acc_rdata)
  );

  // ---- Visited-page generator ----
  aw_mask #(
      .VARIANT(VARIANT)
  ) u_mask (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_start_valid(attn_start_valid),
      .csr_start_ctx(csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .csr_start_alone(csr_start_alone),
      .csr_start_desc(csr_start_desc),
      .mask_rd_valid(mask_rd_valid),
      .fetch_rd_ready(fetch_rd_ready[AW_CL_MASK]),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_beats(mask_rd_beats),
      .mask_rd_ctx(mask_rd_ctx),
      .mask_rd_urgent(mask_rd_urgent),
      .mask_rd_user(mask_rd_user),
      .mask_rd_ahead(mask_rd_ahead),
      .fetch_rd_valid(fetch_rd_valid[AW_CL_MASK]),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .mask_pg_valid(mask_pg_valid),
      .ptw_pg_ready(ptw_pg_ready),
      .mask_pg_ctx(mask_pg_ctx),
      .mask_pg_page(mask_pg_page),
      .mask_pg_idx(mask_pg_idx),
      .mask_pg_count(mask_pg_count),
      .mask_pg_visit(mask_pg_visit),
      .mask_pg_last(mask_pg_last),
      .mask_pg_tail(mask_pg_tail),
      .mask_pg_end(mask_pg_end),
      .mask_pg_j0(mask_pg_j0),
      .mask_pg_block_only(mask_pg_block_only),
      .mask_hint_valid(mask_hint_valid),
      .mask_hint_page(mask_hint_page),
      .sched_pgq_pop(sched_pgq_pop),
      .sched_pgq_pop_ctx(sched_pgq_pop_ctx),
      .sched_abort(sched_abort),
      .mask_err_valid(mask_err_valid),
      .mask_err_ctx(mask_err_ctx),
      .mask_err_code(mask_err_code),
      .mask_err_rank(mask_err_rank),
      .mask_tree_valid(mask_tree_valid),
      .mask_tree_ctx(mask_tree_ctx),
      .mask_tree_rows(mask_tree_rows),
      .mask_setup_done(mask_setup_done),
      .mask_ctx_busy(mask_ctx_busy)
  );

  // ---- Block-table walk and translation ----
  aw_ptw #(
      .VARIANT(VARIANT)
  ) u_ptw (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_start_valid(attn_start_valid),
      .csr_start_ctx(csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .csr_start_desc(csr_start_desc),
      .csr_kv_base(csr_kv_base),
      .csr_kv_heads(csr_kv_heads),
      .ptw_rd_valid(ptw_rd_valid),
      .fetch_rd_ready(fetch_rd_ready[AW_CL_PTW]),
      .ptw_rd_addr(ptw_rd_addr),
      .ptw_rd_beats(ptw_rd_beats),
      .ptw_rd_ctx(ptw_rd_ctx),
      .ptw_rd_urgent(ptw_rd_urgent),
      .ptw_rd_user(ptw_rd_user),
      .fetch_rd_valid(fetch_rd_valid[AW_CL_PTW]),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .mask_pg_valid(mask_pg_valid),
      .ptw_pg_ready(ptw_pg_ready),
      .mask_pg_ctx(mask_pg_ctx),
      .mask_pg_page(mask_pg_page),
      .mask_pg_idx(mask_pg_idx),
      .mask_pg_count(mask_pg_count),
      .mask_pg_visit(mask_pg_visit),
      .mask_pg_last(mask_pg_last),
      .mask_pg_tail(mask_pg_tail),
      .mask_pg_end(mask_pg_end),
      .mask_pg_j0(mask_pg_j0),
      .mask_pg_block_only(mask_pg_block_only),
      .mask_hint_valid(mask_hint_valid),
      .mask_hint_page(mask_hint_page),
      .ptw_pg_valid(ptw_pg_valid),
      .sched_pg_ready(sched_pg_ready),
      .ptw_pg_ctx(ptw_pg_ctx),
      .ptw_pg_page(ptw_pg_page),
      .ptw_pg_idx(ptw_pg_idx),
      .ptw_pg_count(ptw_pg_count),
      .ptw_pg_visit(ptw_pg_visit),
      .ptw_pg_last(ptw_pg_last),
      .ptw_pg_tail(ptw_pg_tail),
      .ptw_pg_end(ptw_pg_end),
      .ptw_pg_j0(ptw_pg_j0),
      .ptw_pg_block_only(ptw_pg_block_only),
      .ptw_pg_addr(ptw_pg_addr),
      .ptw_pg_kscale(ptw_pg_kscale),
      .ptw_pg_vscale(ptw_pg_vscale),
      .ptw_pg_fault(ptw_pg_fault),
      .ptw_tail_valid(ptw_tail_valid),
      .ptw_tail_ctx(ptw_tail_ctx),
      .ptw_tail_idx(ptw_tail_idx),
      .ptw_tail_addr(ptw_tail_addr),
      .ptw_tail_kscale(ptw_tail_kscale),
      .ptw_tail_vscale(ptw_tail_vscale),
      .sched_abort(sched_abort),
      .ptw_ctx_busy(ptw_ctx_busy)
  );

  // ---- Axi read issue and tag-ordered return ----
  aw_fetch #(
      .VARIANT(VARIANT)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n_sync),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .csr_kv_inflight(csr_kv_inflight),
      .csr_rd_valid(csr_rd_valid),
      .csr_rd_addr(csr_rd_addr),
      .csr_rd_beats(csr_rd_beats),
      .csr_rd_ctx(csr_rd_ctx),
      .csr_rd_urgent(csr_rd_urgent),
      .csr_rd_user(csr_rd_user),
      .mask_rd_valid(mask_rd_valid),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_beats(mask_rd_beats),
      .mask_rd_ctx(mask_rd_ctx),
      .mask_rd_urgent(mask_rd_urgent),
      .mask_rd_user(mask_rd_user),
      .mask_rd_ahead(mask_rd_ahead),
      .ptw_rd_valid(ptw_rd_valid),
      .ptw_rd_addr(ptw_rd_addr),
      .ptw_rd_beats(ptw_rd_beats),
      .ptw_rd_ctx(ptw_rd_ctx),
      .ptw_rd_urgent(ptw_rd_urgent),
      .ptw_rd_user(ptw_rd_user),
      .append_rd_valid(append_rd_valid),
      .append_rd_addr(append_rd_addr),
      .append_rd_beats(append_rd_beats),
      .append_rd_ctx(append_rd_ctx),
      .append_rd_urgent(append_rd_urgent),
      .append_rd_user(append_rd_user),
      .sched_rd_valid(sched_rd_valid),
      .sched_rd_addr(sched_rd_addr),
      .sched_rd_beats(sched_rd_beats),
      .sched_rd_ctx(sched_rd_ctx),
      .sched_rd_urgent(sched_rd_urgent),
      .sched_rd_user(sched_rd_user),
      .merge_rd_valid(merge_rd_valid),
      .merge_rd_addr(merge_rd_addr),
      .merge_rd_beats(merge_rd_beats),
      .merge_rd_ctx(merge_rd_ctx),
      .merge_rd_urgent(merge_rd_urgent),
      .merge_rd_user(merge_rd_user),
      .fetch_rd_ready(fetch_rd_ready),
      .fetch_rd_valid(fetch_rd_valid),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .sched_kv_valid(sched_kv_valid),
      .fetch_kv_ready(fetch_kv_ready),
      .sched_kv_slot(sched_kv_slot),
      .sched_kv_ctx(sched_kv_ctx),
      .sched_kv_addr(sched_kv_addr),
      .sched_kv_urgent(sched_kv_urgent),
      .sched_kv_hold(sched_kv_hold),
      .sched_bulk_pause(sched_bulk_pause),
      .append_ok(append_ok),
      .append_fail(append_fail),
      .fetch_kv_issue(fetch_kv_issue),
      .fetch_kv_issue_ctx(fetch_kv_issue_ctx),
      .merge_dr_valid(merge_dr_valid),
      .fetch_dr_ready(fetch_dr_ready),
      .merge_dr_addr(merge_dr_addr),
      .merge_dr_beats(merge_dr_beats),
      .merge_dr_ctx(merge_dr_ctx),
      .merge_dr_urgent(merge_dr_urgent),
      .merge_dr_buf(merge_dr_buf),
      .merge_dr_offset(merge_dr_offset),
      .fetch_buf_wr_en(fetch_buf_wr_en),
      .fetch_buf_wr_slot(fetch_buf_wr_slot),
      .fetch_buf_wr_half(fetch_buf_wr_half),
      .fetch_buf_wr_addr(fetch_buf_wr_addr),
      .fetch_buf_wr_data(fetch_buf_wr_data),
      .fetch_qtr_done(fetch_qtr_done),
      .fetch_qtr_slot(fetch_qtr_slot),
      .fetch_qtr_sel(fetch_qtr_sel),
      .fetch_qtr_err(fetch_qtr_err),
      .fetch_mbuf_wr_en(fetch_mbuf_wr_en),
      .fetch_mbuf_wr_buf(fetch_mbuf_wr_buf),
      .fetch_mbuf_wr_addr(fetch_mbuf_wr_addr),
      .fetch_mbuf_wr_data(fetch_mbuf_wr_data),
      .fetch_mbuf_wr_err(fetch_mbuf_wr_err),
      .fetch_ctx_busy(fetch_ctx_busy)
  );

  // ---- Page buffer quarters and ownership ----
  aw_kvbuf #(
      .VARIANT(VARIANT)
  ) u_kvbuf (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sched_alloc(sched_alloc),
      .sched_alloc_slot(sched_alloc_slot),
      .kvbuf_slot_free(kvbuf_slot_free),
      .fetch_buf_wr_en(fetch_buf_wr_en),
      .fetch_buf_wr_slot(fetch_buf_wr_slot),
      .fetch_buf_wr_half(fetch_buf_wr_half),
      .fetch_buf_wr_addr(fetch_buf_wr_addr),
      .fetch_buf_wr_data(fetch_buf_wr_data),
      .fetch_qtr_done(fetch_qtr_done),
      .fetch_qtr_slot(fetch_qtr_slot),
      .fetch_qtr_sel(fetch_qtr_sel),
      .fetch_qtr_err(fetch_qtr_err),
      .kvbuf_k_ready(kvbuf_k_ready),
      .kvbuf_v_ready(kvbuf_v_ready),
      .kvbuf_k_err(kvbuf_k_err),
      .kvbuf_v_err(kvbuf_v_err),
      .qk_buf_rd_en(qk_buf_rd_en),
      .qk_buf_rd_slot(qk_buf_rd_slot),
      .qk_buf_rd_addr(qk_buf_rd_addr),
      .kvbuf_k_rdata(kvbuf_k_rdata),
      .qk_k_release(qk_k_release),
      .qk_k_release_slot(qk_k_release_slot),
      .qk_k_release_part(qk_k_release_part),
      .qk_k_release_drop(qk_k_release_drop),
      .pv_buf_rd_en(pv_buf_rd_en),
      .pv_buf_rd_slot(pv_buf_rd_slot),
      .pv_buf_rd_addr(pv_buf_rd_addr),
      .kvbuf_v_rdata(kvbuf_v_rdata),
      .pv_v_release(pv_v_release),
      .pv_v_release_slot(pv_v_release_slot),
      .pv_v_release_part(pv_v_release_part),
      .pv_v_release_drop(pv_v_release_drop)
  );

  // ---- Score array and adder trees ----
  aw_qk #(
      .VARIANT(VARIANT)
  ) u_qk (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sched_slot_valid(sched_slot_valid),
      .qk_slot_ready(qk_slot_ready),
      .sched_slot_id(sched_slot_id),
      .sched_slot_ctx(sched_slot_ctx),
      .sched_slot_first(sched_slot_first),
      .sched_slot_last(sched_slot_last),
      .sched_slot_count(sched_slot_count),
      .sched_slot_j0(sched_slot_j0),
      .sched_slot_block_only(sched_slot_block_only),
      .sched_slot_scale(sched_slot_scale),
      .sched_slot_kscale(sched_slot_kscale),
      .sched_slot_vscale(sched_slot_vscale),
      .kvbuf_k_ready(kvbuf_k_ready),
      .kvbuf_k_err(kvbuf_k_err),
      .sched_ctx_err(sched_ctx_err),
      .mask_tree_valid(mask_tree_valid),
      .mask_tree_ctx(mask_tree_ctx),
      .mask_tree_rows(mask_tree_rows),
      .qk_buf_rd_en(qk_buf_rd_en),
      .qk_buf_rd_slot(qk_buf_rd_slot),
      .qk_buf_rd_addr(qk_buf_rd_addr),
      .kvbuf_k_rdata(kvbuf_k_rdata),
      .qk_k_release(qk_k_release),
      .qk_k_release_slot(qk_k_release_slot),
      .qk_k_release_part(qk_k_release_part),
      .qk_k_release_drop(qk_k_release_drop),
      .qk_q_rd_en(qk_q_rd_en),
      .qk_q_rd_addr(qk_q_rd_addr),
      .sched_q_rd_gnt(sched_q_rd_gnt),
      .sched_q_rd_valid(sched_q_rd_valid),
      .sched_q_rd_data(sched_q_rd_data),
      .qk_sc_wr_en(qk_sc_wr_en),
      .qk_sc_wr_bank(qk_sc_wr_bank),
      .qk_sc_wr_addr(qk_sc_wr_addr),
      .qk_sc_wr_data(qk_sc_wr_data),
      .qk_page_valid(qk_page_valid),
      .smax_page_ready(smax_page_ready),
      .qk_page_bank(qk_page_bank),
      .qk_page_skip(qk_page_skip),
      .qk_page_slot(qk_page_slot),
      .qk_page_ctx(qk_page_ctx),
      .qk_page_first(qk_page_first),
      .qk_page_last(qk_page_last),
      .qk_page_count(qk_page_count),
      .qk_page_vscale(qk_page_vscale),
      .qk_page_tree_rows(qk_page_tree_rows),
      .qk_page_j0(qk_page_j0),
      .qk_page_block_only(qk_page_block_only),
      .qk_page_max(qk_page_max),
      .smax_bank_free(smax_bank_free),
      .smax_bank_free_id(smax_bank_free_id)
  );

  // ---- Online softmax and exp2 lanes ----
  aw_smax #(
      .VARIANT(VARIANT)
  ) u_smax (
      .clk(clk),
      .rst_n(rst_n_sync),
      .qk_sc_wr_en(qk_sc_wr_en),
      .qk_sc_wr_bank(qk_sc_wr_bank),
      .qk_sc_wr_addr(qk_sc_wr_addr),
      .qk_sc_wr_data(qk_sc_wr_data),
      .qk_page_valid(qk_page_valid),
      .smax_page_ready(smax_page_ready),
      .qk_page_bank(qk_page_bank),
      .qk_page_skip(qk_page_skip),
      .qk_page_slot(qk_page_slot),
      .qk_page_ctx(qk_page_ctx),
      .qk_page_first(qk_page_first),
      .qk_page_last(qk_page_last),
      .qk_page_count(qk_page_count),
      .qk_page_vscale(qk_page_vscale),
      .qk_page_tree_rows(qk_page_tree_rows),
      .qk_page_j0(qk_page_j0),
      .qk_page_block_only(qk_page_block_only),
      .qk_page_max(qk_page_max),
      .sched_ctx_err(sched_ctx_err),
      .smax_bank_free(smax_bank_free),
      .smax_bank_free_id(smax_bank_free_id),
      .smax_pg_valid(smax_pg_valid),
      .pv_pg_ready(pv_pg_ready),
      .smax_pg_skip(smax_pg_skip),
      .smax_pg_slot(smax_pg_slot),
      .smax_pg_ctx(smax_pg_ctx),
      .smax_pg_first(smax_pg_first),
      .smax_pg_last(smax_pg_last),
      .smax_pg_count(smax_pg_count),
      .smax_pg_alpha(smax_pg_alpha),
      .smax_pg_m(smax_pg_m),
      .smax_p_valid(smax_p_valid),
      .pv_p_ready(pv_p_ready),
      .smax_p_data(smax_p_data),
      .smax_p_visible(smax_p_visible),
      .smax_p_token(smax_p_token),
      .smax_p_l(smax_p_l)
  );

  // ---- Value array and accumulator merge ----
  aw_pv #(
      .VARIANT(VARIANT)
  ) u_pv (
      .clk(clk),
      .rst_n(rst_n_sync),
      .smax_pg_valid(smax_pg_valid),
      .pv_pg_ready(pv_pg_ready),
      .smax_pg_skip(smax_pg_skip),
      .smax_pg_slot(smax_pg_slot),
      .smax_pg_ctx(smax_pg_ctx),
      .smax_pg_first(smax_pg_first),
      .smax_pg_last(smax_pg_last),
      .smax_pg_count(smax_pg_count),
      .smax_pg_alpha(smax_pg_alpha),
      .smax_pg_m(smax_pg_m),
      .smax_p_valid(smax_p_valid),
      .pv_p_ready(pv_p_ready),
      .smax_p_data(smax_p_data),
      .smax_p_visible(smax_p_visible),
      .smax_p_token(smax_p_token),
      .smax_p_l(smax_p_l),
      .kvbuf_v_ready(kvbuf_v_ready),
      .kvbuf_v_err(kvbuf_v_err),
      .sched_ctx_err(sched_ctx_err),
      .pv_buf_rd_en(pv_buf_rd_en),
      .pv_buf_rd_slot(pv_buf_rd_slot),
      .pv_buf_rd_addr(pv_buf_rd_addr),
      .kvbuf_v_rdata(kvbuf_v_rdata),
      .pv_v_release(pv_v_release),
      .pv_v_release_slot(pv_v_release_slot),
      .pv_v_release_part(pv_v_release_part),
      .pv_v_release_drop(pv_v_release_drop),
      .pv_acc_en(pv_acc_en),
      .pv_acc_we(pv_acc_we),
      .pv_acc_addr(pv_acc_addr),
      .pv_acc_wdata(pv_acc_wdata),
      .sched_acc_rdata(sched_acc_rdata),
      .pv_out_valid(pv_out_valid),
      .out_pv_ready(out_pv_ready),
      .pv_out_ctx(pv_out_ctx),
      .pv_out_row(pv_out_row),
      .pv_out_chunk(pv_out_chunk),
      .pv_out_data(pv_out_data),
      .pv_out_last(pv_out_last),
      .pv_out_m(pv_out_m),
      .pv_out_l(pv_out_l)
  );

  // ---- Normalization and axi write channel ----
  aw_out #(
      .VARIANT(VARIANT)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n_sync),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .csr_tkt_valid(csr_tkt_valid),
      .out_tkt_ready(out_tkt_ready),
      .csr_tkt_ctx(csr_tkt_ctx),
      .csr_tkt_mode(csr_tkt_mode),
      .csr_tkt_out_addr(csr_tkt_out_addr),
      .csr_tkt_rec_addr(csr_tkt_rec_addr),
      .csr_tkt_record(csr_tkt_record),
      .out_rec_done(out_rec_done),
      .out_rec_done_ctx(out_rec_done_ctx),
      .out_rec_done_err(out_rec_done_err),
      .out_rec_done_rewritten(out_rec_done_rewritten),
      .pv_out_valid(pv_out_valid),
      .out_pv_ready(out_pv_ready),
      .pv_out_ctx(pv_out_ctx),
      .pv_out_row(pv_out_row),
      .pv_out_chunk(pv_out_chunk),
      .pv_out_data(pv_out_data),
      .pv_out_last(pv_out_last),
      .pv_out_m(pv_out_m),
      .pv_out_l(pv_out_l),
      .merge_out_valid(merge_out_valid),
      .out_merge_ready(out_merge_ready),
      .merge_out_ctx(merge_out_ctx),
      .merge_out_row(merge_out_row),
      .merge_out_chunk(merge_out_chunk),
      .merge_out_data(merge_out_data),
      .merge_out_last(merge_out_last),
      .merge_out_m(merge_out_m),
      .merge_out_l(merge_out_l),
      .append_wr_valid(append_wr_valid),
      .out_append_wr_ready(out_append_wr_ready),
      .append_wr_ctx(append_wr_ctx),
      .append_wr_addr(append_wr_addr),
      .append_wr_beats(append_wr_beats),
      .append_wd_valid(append_wd_valid),
      .out_append_wd_ready(out_append_wd_ready),
      .append_wd_data(append_wd_data),
      .append_wd_strb(append_wd_strb),
      .append_wd_last(append_wd_last),
      .out_append_bresp_valid(out_append_bresp_valid),
      .out_append_bresp_err(out_append_bresp_err)
  );

  // ---- New-token append into the tail page ----
  aw_append #(
      .VARIANT(VARIANT)
  ) u_append (
      .clk(clk),
      .rst_n(rst_n_sync),
      .csr_start_valid(attn_start_valid),
      .csr_start_ctx(csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .csr_start_desc(csr_start_desc),
      .append_rd_valid(append_rd_valid),
      .fetch_rd_ready(fetch_rd_ready[AW_CL_APPEND]),
      .append_rd_addr(append_rd_addr),
      .append_rd_beats(append_rd_beats),
      .append_rd_ctx(append_rd_ctx),
      .append_rd_urgent(append_rd_urgent),
      .append_rd_user(append_rd_user),
      .fetch_rd_valid(fetch_rd_valid[AW_CL_APPEND]),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .ptw_tail_valid(ptw_tail_valid),
      .ptw_tail_ctx(ptw_tail_ctx),
      .ptw_tail_idx(ptw_tail_idx),
      .ptw_tail_addr(ptw_tail_addr),
      .ptw_tail_kscale(ptw_tail_kscale),
      .ptw_tail_vscale(ptw_tail_vscale),
      .mask_setup_done(mask_setup_done),
      .sched_q_done(sched_q_done),
      .sched_abort(sched_abort),
      .append_wr_valid(append_wr_valid),
      .out_append_wr_ready(out_append_wr_ready),
      .append_wr_ctx(append_wr_ctx),
      .append_wr_addr(append_wr_addr),
      .append_wr_beats(append_wr_beats),
      .append_wd_valid(append_wd_valid),
      .out_append_wd_ready(out_append_wd_ready),
      .append_wd_data(append_wd_data),
      .append_wd_strb(append_wd_strb),
      .append_wd_last(append_wd_last),
      .out_append_bresp_valid(out_append_bresp_valid),
      .out_append_bresp_err(out_append_bresp_err),
      .append_ok(append_ok),
      .append_fail(append_fail),
      .append_src_done(append_src_done),
      .append_err_valid(append_err_valid),
      .append_err_ctx(append_err_ctx),
      .append_err_code(append_err_code),
      .append_err_rank(append_err_rank),
      .append_ctx_busy(append_ctx_busy),
      .append_sat_count(append_sat_count)
  );

  // ---- Merge jobs ----
  aw_merge u_merge (
      .clk(clk),
      .rst_n(rst_n_sync),
      .sched_merge_valid(sched_merge_valid),
      .sched_merge_ctx(sched_merge_ctx),
      .sched_merge_urgent(sched_merge_urgent),
      .sched_merge_count(sched_merge_count),
      .sched_merge_list(sched_merge_list),
      .merge_rd_valid(merge_rd_valid),
      .fetch_rd_ready(fetch_rd_ready[AW_CL_MERGE]),
      .merge_rd_addr(merge_rd_addr),
      .merge_rd_beats(merge_rd_beats),
      .merge_rd_ctx(merge_rd_ctx),
      .merge_rd_urgent(merge_rd_urgent),
      .merge_rd_user(merge_rd_user),
      .fetch_rd_valid(fetch_rd_valid[AW_CL_MERGE]),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_last(fetch_rd_last),
      .fetch_rd_ctx(fetch_rd_ctx),
      .fetch_rd_user(fetch_rd_user),
      .fetch_rd_beat(fetch_rd_beat),
      .merge_dr_valid(merge_dr_valid),
      .fetch_dr_ready(fetch_dr_ready),
      .merge_dr_addr(merge_dr_addr),
      .merge_dr_beats(merge_dr_beats),
      .merge_dr_ctx(merge_dr_ctx),
      .merge_dr_urgent(merge_dr_urgent),
      .merge_dr_buf(merge_dr_buf),
      .merge_dr_offset(merge_dr_offset),
      .fetch_mbuf_wr_en(fetch_mbuf_wr_en),
      .fetch_mbuf_wr_buf(fetch_mbuf_wr_buf),
      .fetch_mbuf_wr_addr(fetch_mbuf_wr_addr),
      .fetch_mbuf_wr_data(fetch_mbuf_wr_data),
      .fetch_mbuf_wr_err(fetch_mbuf_wr_err),
      .merge_err_valid(merge_err_valid),
      .merge_err_ctx(merge_err_ctx),
      .merge_err_code(merge_err_code),
      .merge_err_rank(merge_err_rank),
      .merge_done(merge_done),
      .merge_done_ctx(merge_done_ctx),
      .merge_done_ok(merge_done_ok),
      .merge_out_valid(merge_out_valid),
      .out_merge_ready(out_merge_ready),
      .merge_out_ctx(merge_out_ctx),
      .merge_out_row(merge_out_row),
      .merge_out_chunk(merge_out_chunk),
      .merge_out_data(merge_out_data),
      .merge_out_last(merge_out_last),
      .merge_out_m(merge_out_m),
      .merge_out_l(merge_out_l)
  );

endmodule
