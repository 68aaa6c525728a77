// ============================================================================
// aw_pv.v : value array and accumulator merge
// ============================================================================

module aw_pv #(
    parameter VARIANT = 0
) (
    clk,
    rst_n,
    smax_pg_valid,
    pv_pg_ready,
    smax_pg_slot,
    smax_pg_ctx,
    smax_pg_first,
    smax_pg_last,
    smax_pg_count,
    smax_pg_alpha,
    smax_pg_m,
    smax_p_valid,
    pv_p_ready,
    smax_p_data,
    smax_p_token,
    smax_p_l,
    kvbuf_v_ready,
    pv_buf_rd_en,
    pv_buf_rd_slot,
    pv_buf_rd_addr,
    kvbuf_v_rdata,
    pv_v_release,
    pv_v_release_slot,
    pv_acc_en,
    pv_acc_we,
    pv_acc_addr,
    pv_acc_wdata,
    sched_acc_rdata,
    pv_out_valid,
    out_pv_ready,
    pv_out_ctx,
    pv_out_row,
    pv_out_chunk,
    pv_out_data,
    pv_out_last,
    pv_out_m,
    pv_out_l
);

  `include "aw_params.vh"
  `include "aw_codes.vh"
  `include "aw_formats.vh"

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire smax_pg_valid;
  output wire pv_pg_ready;
  input wire [AW_SLOT_W-1:0] smax_pg_slot;
  input wire [AW_CTX_W-1:0] smax_pg_ctx;
  input wire smax_pg_first;
  input wire smax_pg_last;
  input wire [AW_COUNT_W-1:0] smax_pg_count;
  input wire [AW_ROW_FP_W-1:0] smax_pg_alpha;
  input wire [AW_ROW_FP_W-1:0] smax_pg_m;
  input wire smax_p_valid;
  output wire pv_p_ready;
  input wire [AW_ROW_BF_W-1:0] smax_p_data;
  input wire [AW_TOKEN_W-1:0] smax_p_token;
  input wire [AW_ROW_FP_W-1:0] smax_p_l;
  input wire [AW_SLOTS-1:0] kvbuf_v_ready;
  output wire pv_buf_rd_en;
  output wire [AW_SLOT_W-1:0] pv_buf_rd_slot;
  output wire [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  input wire [AW_DATA_W-1:0] kvbuf_v_rdata;
  output wire pv_v_release;
  output wire [AW_SLOT_W-1:0] pv_v_release_slot;
  output wire pv_acc_en;
  output wire pv_acc_we;
  output wire [AW_ACC_ADDR_W-1:0] pv_acc_addr;
  output wire [AW_ACC_W-1:0] pv_acc_wdata;
  input wire [AW_ACC_W-1:0] sched_acc_rdata;
  output wire pv_out_valid;
  input wire out_pv_ready;
  output wire [AW_CTX_W-1:0] pv_out_ctx;
  output wire [AW_ROW_W-1:0] pv_out_row;
  output wire [1:0] pv_out_chunk;
  output wire [AW_ACC_W-1:0] pv_out_data;
  output wire pv_out_last;
  output wire [AW_ROW_FP_W-1:0] pv_out_m;
  output wire [AW_ROW_FP_W-1:0] pv_out_l;

  // ---- Placeholder outputs ----
  assign pv_pg_ready = 1'b0;
  assign pv_p_ready = 1'b0;
  assign pv_buf_rd_en = 1'b0;
  assign pv_buf_rd_slot = {(AW_SLOT_W) {1'b0}};
  assign pv_buf_rd_addr = {(AW_BUF_ADDR_W) {1'b0}};
  assign pv_v_release = 1'b0;
  assign pv_v_release_slot = {(AW_SLOT_W) {1'b0}};
  assign pv_acc_en = 1'b0;
  assign pv_acc_we = 1'b0;
  assign pv_acc_addr = {(AW_ACC_ADDR_W) {1'b0}};
  assign pv_acc_wdata = {(AW_ACC_W) {1'b0}};
  assign pv_out_valid = 1'b0;
  assign pv_out_ctx = {(AW_CTX_W) {1'b0}};
  assign pv_out_row = {(AW_ROW_W) {1'b0}};
  assign pv_out_chunk = {2{1'b0}};
  assign pv_out_data = {(AW_ACC_W) {1'b0}};
  assign pv_out_last = 1'b0;
  assign pv_out_m = {(AW_ROW_FP_W) {1'b0}};
  assign pv_out_l = {(AW_ROW_FP_W) {1'b0}};

endmodule
