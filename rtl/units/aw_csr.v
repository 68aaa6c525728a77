// ============================================================================
// aw_csr.v : control registers, rings and completion records
// ============================================================================

module aw_csr #(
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
    irq,
    csr_rd_valid,
    fetch_rd_ready,
    csr_rd_addr,
    csr_rd_beats,
    csr_rd_ctx,
    csr_rd_urgent,
    csr_rd_user,
    fetch_rd_valid,
    fetch_rd_data,
    fetch_rd_err,
    fetch_rd_last,
    fetch_rd_ctx,
    fetch_rd_user,
    fetch_rd_beat,
    csr_kv_base,
    csr_kv_heads,
    csr_kv_inflight,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_desc,
    sched_end_valid,
    csr_end_ready,
    sched_end_ctx,
    sched_end_status,
    sched_end_pages,
    sched_end_mode,
    append_sat_count,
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
    out_rec_done_rewritten
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AW_CSR_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [AW_CSR_DATA_W-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AW_CSR_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [AW_CSR_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire irq;
  output wire csr_rd_valid;
  input wire fetch_rd_ready;
  output wire [AW_ADDR_W-1:0] csr_rd_addr;
  output wire [AW_BEATS_W-1:0] csr_rd_beats;
  output wire [AW_CTX_W-1:0] csr_rd_ctx;
  output wire csr_rd_urgent;
  output wire [AW_USER_W-1:0] csr_rd_user;
  input wire fetch_rd_valid;
  input wire [AW_DATA_W-1:0] fetch_rd_data;
  input wire fetch_rd_err;
  input wire fetch_rd_last;
  input wire [AW_CTX_W-1:0] fetch_rd_ctx;
  input wire [AW_USER_W-1:0] fetch_rd_user;
  input wire [AW_BEAT_IDX_W-1:0] fetch_rd_beat;
  output wire [AW_ADDR_W-1:0] csr_kv_base;
  output wire [AW_KV_HEADS_W-1:0] csr_kv_heads;
  output wire [AW_KV_INFLIGHT_W-1:0] csr_kv_inflight;
  output wire csr_start_valid;
  output wire [AW_CTX_W-1:0] csr_start_ctx;
  output wire csr_start_urgent;
  output wire [AW_DATA_W-1:0] csr_start_desc;
  input wire sched_end_valid;
  output wire csr_end_ready;
  input wire [AW_CTX_W-1:0] sched_end_ctx;
  input wire [AW_STATUS_W-1:0] sched_end_status;
  input wire [AW_IDX_W-1:0] sched_end_pages;
  input wire [AW_MODE_W-1:0] sched_end_mode;
  input wire [AW_CTX_NUM*AW_SAT_W-1:0] append_sat_count;
  output wire csr_tkt_valid;
  input wire out_tkt_ready;
  output wire [AW_CTX_W-1:0] csr_tkt_ctx;
  output wire [AW_MODE_W-1:0] csr_tkt_mode;
  output wire [AW_ADDR_W-1:0] csr_tkt_out_addr;
  output wire [AW_ADDR_W-1:0] csr_tkt_rec_addr;
  output wire [AW_REC_W-1:0] csr_tkt_record;
  input wire out_rec_done;
  input wire [AW_CTX_W-1:0] out_rec_done_ctx;
  input wire out_rec_done_err;
  input wire out_rec_done_rewritten;

  // ---- Placeholder outputs ----
  assign s_axil_awready = 1'b0;
  assign s_axil_wready = 1'b0;
  assign s_axil_bvalid = 1'b0;
  assign s_axil_bresp = {2{1'b0}};
  assign s_axil_arready = 1'b0;
  assign s_axil_rvalid = 1'b0;
  assign s_axil_rdata = {(AW_CSR_DATA_W) {1'b0}};
  assign s_axil_rresp = {2{1'b0}};
  assign irq = 1'b0;
  assign csr_rd_valid = 1'b0;
  assign csr_rd_addr = {(AW_ADDR_W) {1'b0}};
  assign csr_rd_beats = {(AW_BEATS_W) {1'b0}};
  assign csr_rd_ctx = {(AW_CTX_W) {1'b0}};
  assign csr_rd_urgent = 1'b0;
  assign csr_rd_user = {(AW_USER_W) {1'b0}};
  assign csr_kv_base = {(AW_ADDR_W) {1'b0}};
  assign csr_kv_heads = {(AW_KV_HEADS_W) {1'b0}};
  assign csr_kv_inflight = {(AW_KV_INFLIGHT_W) {1'b0}};
  assign csr_start_valid = 1'b0;
  assign csr_start_ctx = {(AW_CTX_W) {1'b0}};
  assign csr_start_urgent = 1'b0;
  assign csr_start_desc = {(AW_DATA_W) {1'b0}};
  assign csr_end_ready = 1'b0;
  assign csr_tkt_valid = 1'b0;
  assign csr_tkt_ctx = {(AW_CTX_W) {1'b0}};
  assign csr_tkt_mode = {(AW_MODE_W) {1'b0}};
  assign csr_tkt_out_addr = {(AW_ADDR_W) {1'b0}};
  assign csr_tkt_rec_addr = {(AW_ADDR_W) {1'b0}};
  assign csr_tkt_record = {(AW_REC_W) {1'b0}};

endmodule
