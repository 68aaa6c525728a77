// ============================================================================
// aw_out.v : normalization and AXI write channel
// ============================================================================

module aw_out #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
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
    csr_tkt_valid,
    out_tkt_ready,
    csr_tkt_ctx,
    csr_tkt_mode,
    csr_tkt_out_addr,
    csr_tkt_rec_addr,
    csr_tkt_record,
    out_rec_done,
    out_rec_done_ctx,
    out_rec_done_err,
    out_rec_done_rewritten,
    pv_out_valid,
    out_pv_ready,
    pv_out_ctx,
    pv_out_row,
    pv_out_chunk,
    pv_out_data,
    pv_out_last,
    pv_out_m,
    pv_out_l,
    append_wr_valid,
    out_append_wr_ready,
    append_wr_ctx,
    append_wr_addr,
    append_wr_beats,
    append_wd_valid,
    out_append_wd_ready,
    append_wd_data,
    append_wd_strb,
    append_wd_last,
    out_append_bresp_valid,
    out_append_bresp_err
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [AW_ID_W-1:0] m_axi_awid;
  output wire [AW_ADDR_W-1:0] m_axi_awaddr;
  output wire [AW_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [AW_DATA_W-1:0] m_axi_wdata;
  output wire [AW_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [AW_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire csr_tkt_valid;
  output wire out_tkt_ready;
  input wire [AW_CTX_W-1:0] csr_tkt_ctx;
  input wire [AW_MODE_W-1:0] csr_tkt_mode;
  input wire [AW_ADDR_W-1:0] csr_tkt_out_addr;
  input wire [AW_ADDR_W-1:0] csr_tkt_rec_addr;
  input wire [AW_REC_W-1:0] csr_tkt_record;
  output wire out_rec_done;
  output wire [AW_CTX_W-1:0] out_rec_done_ctx;
  output wire out_rec_done_err;
  output wire out_rec_done_rewritten;
  input wire pv_out_valid;
  output wire out_pv_ready;
  input wire [AW_CTX_W-1:0] pv_out_ctx;
  input wire [AW_ROW_W-1:0] pv_out_row;
  input wire [1:0] pv_out_chunk;
  input wire [AW_ACC_W-1:0] pv_out_data;
  input wire pv_out_last;
  input wire [AW_ROW_FP_W-1:0] pv_out_m;
  input wire [AW_ROW_FP_W-1:0] pv_out_l;
  input wire append_wr_valid;
  output wire out_append_wr_ready;
  input wire [AW_CTX_W-1:0] append_wr_ctx;
  input wire [AW_ADDR_W-1:0] append_wr_addr;
  input wire [AW_BEATS_W-1:0] append_wr_beats;
  input wire append_wd_valid;
  output wire out_append_wd_ready;
  input wire [AW_DATA_W-1:0] append_wd_data;
  input wire [AW_STRB_W-1:0] append_wd_strb;
  input wire append_wd_last;
  output wire out_append_bresp_valid;
  output wire out_append_bresp_err;

  // ---- Placeholder outputs ----
  assign m_axi_awvalid = 1'b0;
  assign m_axi_awid = {(AW_ID_W) {1'b0}};
  assign m_axi_awaddr = {(AW_ADDR_W) {1'b0}};
  assign m_axi_awlen = {(AW_LEN_W) {1'b0}};
  assign m_axi_awsize = {3{1'b0}};
  assign m_axi_awburst = {2{1'b0}};
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = {4{1'b0}};
  assign m_axi_awprot = {3{1'b0}};
  assign m_axi_awqos = {4{1'b0}};
  assign m_axi_wvalid = 1'b0;
  assign m_axi_wdata = {(AW_DATA_W) {1'b0}};
  assign m_axi_wstrb = {(AW_STRB_W) {1'b0}};
  assign m_axi_wlast = 1'b0;
  assign m_axi_bready = 1'b0;
  assign out_tkt_ready = 1'b0;
  assign out_rec_done = 1'b0;
  assign out_rec_done_ctx = {(AW_CTX_W) {1'b0}};
  assign out_rec_done_err = 1'b0;
  assign out_rec_done_rewritten = 1'b0;
  assign out_pv_ready = 1'b0;
  assign out_append_wr_ready = 1'b0;
  assign out_append_wd_ready = 1'b0;
  assign out_append_bresp_valid = 1'b0;
  assign out_append_bresp_err = 1'b0;

endmodule
