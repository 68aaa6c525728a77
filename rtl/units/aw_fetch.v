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
    fetch_buf_wr_en,
    fetch_buf_wr_slot,
    fetch_buf_wr_half,
    fetch_buf_wr_addr,
    fetch_buf_wr_data,
    fetch_half_done,
    fetch_half_slot,
    fetch_half_sel,
    fetch_half_err,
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
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [AW_ID_W-1:0] m_axi_rid;
  input wire [AW_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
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
  output wire fetch_buf_wr_en;
  output wire [AW_SLOT_W-1:0] fetch_buf_wr_slot;
  output wire fetch_buf_wr_half;
  output wire [AW_BUF_ADDR_W-1:0] fetch_buf_wr_addr;
  output wire [AW_DATA_W-1:0] fetch_buf_wr_data;
  output wire fetch_half_done;
  output wire [AW_SLOT_W-1:0] fetch_half_slot;
  output wire fetch_half_sel;
  output wire fetch_half_err;
  output wire [AW_CTX_NUM-1:0] fetch_ctx_busy;

  // ---- Placeholder outputs ----
  assign m_axi_arvalid = 1'b0;
  assign m_axi_arid = {(AW_ID_W) {1'b0}};
  assign m_axi_araddr = {(AW_ADDR_W) {1'b0}};
  assign m_axi_arlen = {(AW_LEN_W) {1'b0}};
  assign m_axi_arsize = {3{1'b0}};
  assign m_axi_arburst = {2{1'b0}};
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = {4{1'b0}};
  assign m_axi_arprot = {3{1'b0}};
  assign m_axi_arqos = {4{1'b0}};
  assign m_axi_rready = 1'b0;
  assign fetch_rd_ready = {(AW_CLIENTS) {1'b0}};
  assign fetch_rd_valid = {(AW_CLIENTS) {1'b0}};
  assign fetch_rd_data = {(AW_DATA_W) {1'b0}};
  assign fetch_rd_err = 1'b0;
  assign fetch_rd_last = 1'b0;
  assign fetch_rd_ctx = {(AW_CTX_W) {1'b0}};
  assign fetch_rd_user = {(AW_USER_W) {1'b0}};
  assign fetch_rd_beat = {(AW_BEAT_IDX_W) {1'b0}};
  assign fetch_kv_ready = 1'b0;
  assign fetch_kv_issue = 1'b0;
  assign fetch_kv_issue_ctx = {(AW_CTX_W) {1'b0}};
  assign fetch_buf_wr_en = 1'b0;
  assign fetch_buf_wr_slot = {(AW_SLOT_W) {1'b0}};
  assign fetch_buf_wr_half = 1'b0;
  assign fetch_buf_wr_addr = {(AW_BUF_ADDR_W) {1'b0}};
  assign fetch_buf_wr_data = {(AW_DATA_W) {1'b0}};
  assign fetch_half_done = 1'b0;
  assign fetch_half_slot = {(AW_SLOT_W) {1'b0}};
  assign fetch_half_sel = 1'b0;
  assign fetch_half_err = 1'b0;
  assign fetch_ctx_busy = {(AW_CTX_NUM) {1'b0}};

endmodule
