// ============================================================================
// aw_sched_merge.v : merge job hand-off and end order
// ============================================================================

module aw_sched_merge (
    clk,
    rst_n,
    csr_start_valid,
    csr_start_ctx,
    csr_start_urgent,
    csr_start_merge,
    start_count,
    start_list,
    sched_merge_valid,
    sched_merge_ctx,
    sched_merge_urgent,
    sched_merge_count,
    sched_merge_list,
    merge_done,
    merge_done_ctx,
    merge_done_ok,
    merge_end_pop,
    ctx_merge,
    merge_end_ok,
    merge_ok
);

  `include "aw_params.vh"

  localparam ORDER_ADDR_W = $clog2(AW_CTX_NUM);

  // ---- Ports ----
  input wire clk;
  input wire rst_n;
  input wire csr_start_valid;
  input wire [AW_CTX_W-1:0] csr_start_ctx;
  input wire csr_start_urgent;
  input wire csr_start_merge;
  input wire [AW_MERGE_K_W-1:0] start_count;
  input wire [AW_ADDR_W-1:0] start_list;
  output wire sched_merge_valid;
  output wire [AW_CTX_W-1:0] sched_merge_ctx;
  output wire sched_merge_urgent;
  output wire [AW_MERGE_K_W-1:0] sched_merge_count;
  output wire [AW_ADDR_W-1:0] sched_merge_list;
  input wire merge_done;
  input wire [AW_CTX_W-1:0] merge_done_ctx;
  input wire merge_done_ok;
  input wire merge_end_pop;
  output wire [AW_CTX_NUM-1:0] ctx_merge;
  output wire [AW_CTX_NUM-1:0] merge_end_ok;
  output wire [AW_CTX_NUM-1:0] merge_ok;

  // ---- Hand-off ----
  // The start is registered once and leaves as a pulse in the next cycle.
  // aw_merge holds an entry per context, so it never refuses one.
  reg                     handoff_valid_q;
  reg  [    AW_CTX_W-1:0] handoff_ctx_q;
  reg                     handoff_urgent_q;
  reg  [AW_MERGE_K_W-1:0] handoff_count_q;
  reg  [   AW_ADDR_W-1:0] handoff_list_q;

  wire                    merge_start = csr_start_valid && csr_start_merge;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handoff_valid_q <= 1'b0;
    end else begin
      handoff_valid_q <= merge_start;
    end
  end

  always @(posedge clk) begin
    if (merge_start) begin
      handoff_ctx_q    <= csr_start_ctx;
      handoff_urgent_q <= csr_start_urgent;
      handoff_count_q  <= start_count;
      handoff_list_q   <= start_list;
    end
  end

  assign sched_merge_valid  = handoff_valid_q;
  assign sched_merge_ctx    = handoff_ctx_q;
  assign sched_merge_urgent = handoff_urgent_q;
  assign sched_merge_count  = handoff_count_q;
  assign sched_merge_list   = handoff_list_q;

  // ---- Context kind and outcome ----
  reg [AW_CTX_NUM-1:0] merge_q;
  reg [AW_CTX_NUM-1:0] ok_q;

  genvar ctx;
  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_ctx
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          merge_q[ctx] <= 1'b0;
          ok_q[ctx]    <= 1'b0;
        end else if (csr_start_valid && (csr_start_ctx == ctx)) begin
          merge_q[ctx] <= csr_start_merge;
          ok_q[ctx]    <= 1'b0;
        end else if (merge_done && (merge_done_ctx == ctx)) begin
          ok_q[ctx] <= merge_done_ok;
        end
      end
    end
  endgenerate

  // ---- End order ----
  // aw_merge streams its jobs in the order of their done pulses, so merge
  // ends leave in that order, failed ones included.
  wire                  order_valid;
  wire [  AW_CTX_W-1:0] order_head;
  wire                  order_push_ready;
  wire [ORDER_ADDR_W:0] order_count;

  aw_lib_fifo #(
      .WIDTH(AW_CTX_W),
      .DEPTH(AW_CTX_NUM)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(merge_done),
      .push_ready(order_push_ready),
      .push_data (merge_done_ctx),
      .pop_valid (order_valid),
      .pop_ready (merge_end_pop),
      .pop_data  (order_head),
      .count     (order_count)
  );

  // verilator lint_off UNUSEDSIGNAL
  // Each context has at most one entry, so the queue never fills.
  wire                  unused_order_ready = order_push_ready;
  wire [ORDER_ADDR_W:0] unused_order_count = order_count;
  // verilator lint_on UNUSEDSIGNAL

  generate
    for (ctx = 0; ctx < AW_CTX_NUM; ctx = ctx + 1) begin : g_end
      assign merge_end_ok[ctx] = order_valid && (order_head == ctx);
    end
  endgenerate

  assign ctx_merge = merge_q;
  assign merge_ok  = ok_q;

endmodule
