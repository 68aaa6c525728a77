// ============================================================================
// aw_kvbuf.v : page buffers and half ownership
// ============================================================================

module aw_kvbuf #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    sched_alloc,
    sched_alloc_slot,
    kvbuf_slot_free,
    fetch_buf_wr_en,
    fetch_buf_wr_slot,
    fetch_buf_wr_half,
    fetch_buf_wr_addr,
    fetch_buf_wr_data,
    fetch_half_done,
    fetch_half_slot,
    fetch_half_sel,
    fetch_half_err,
    kvbuf_k_ready,
    kvbuf_v_ready,
    qk_buf_rd_en,
    qk_buf_rd_slot,
    qk_buf_rd_addr,
    kvbuf_k_rdata,
    qk_k_release,
    qk_k_release_slot,
    pv_buf_rd_en,
    pv_buf_rd_slot,
    pv_buf_rd_addr,
    kvbuf_v_rdata,
    pv_v_release,
    pv_v_release_slot
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire sched_alloc;
  input wire [AW_SLOT_W-1:0] sched_alloc_slot;
  output wire [AW_SLOTS-1:0] kvbuf_slot_free;
  input wire fetch_buf_wr_en;
  input wire [AW_SLOT_W-1:0] fetch_buf_wr_slot;
  input wire fetch_buf_wr_half;
  input wire [AW_BUF_ADDR_W-1:0] fetch_buf_wr_addr;
  input wire [AW_DATA_W-1:0] fetch_buf_wr_data;
  input wire fetch_half_done;
  input wire [AW_SLOT_W-1:0] fetch_half_slot;
  input wire fetch_half_sel;
  input wire fetch_half_err;
  output wire [AW_SLOTS-1:0] kvbuf_k_ready;
  output wire [AW_SLOTS-1:0] kvbuf_v_ready;
  input wire qk_buf_rd_en;
  input wire [AW_SLOT_W-1:0] qk_buf_rd_slot;
  input wire [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  output wire [AW_DATA_W-1:0] kvbuf_k_rdata;
  input wire qk_k_release;
  input wire [AW_SLOT_W-1:0] qk_k_release_slot;
  input wire pv_buf_rd_en;
  input wire [AW_SLOT_W-1:0] pv_buf_rd_slot;
  input wire [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  output wire [AW_DATA_W-1:0] kvbuf_v_rdata;
  input wire pv_v_release;
  input wire [AW_SLOT_W-1:0] pv_v_release_slot;

  // ---- Placeholder outputs ----
  assign kvbuf_slot_free = {(AW_SLOTS) {1'b0}};
  assign kvbuf_k_ready   = {(AW_SLOTS) {1'b0}};
  assign kvbuf_v_ready   = {(AW_SLOTS) {1'b0}};
  assign kvbuf_k_rdata   = {(AW_DATA_W) {1'b0}};
  assign kvbuf_v_rdata   = {(AW_DATA_W) {1'b0}};

endmodule
