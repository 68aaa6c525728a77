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
    csr_start_merge,
    csr_start_alone,
    csr_start_desc,
    csr_urgent_accept,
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
  output wire csr_start_merge;
  output wire csr_start_alone;
  output wire [AW_DATA_W-1:0] csr_start_desc;
  output wire [AW_CTX_NUM-1:0] csr_urgent_accept;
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

  // ---- Internal buses ----
  wire regs_enable;
  wire [AW_ADDR_W-1:0] regs_kv_base;
  wire [AW_KV_HEADS_W-1:0] regs_kv_heads;
  wire [AW_KV_INFLIGHT_W-1:0] regs_kv_inflight;
  wire [AW_ADDR_W-1:0] regs_uring_base;
  wire [AW_RING_SIZE_W-1:0] regs_uring_size;
  wire [AW_RING_IDX_W-1:0] regs_uring_prod;
  wire [AW_ADDR_W-1:0] regs_bring_base;
  wire [AW_RING_SIZE_W-1:0] regs_bring_size;
  wire [AW_RING_IDX_W-1:0] regs_bring_prod;
  wire [AW_ADDR_W-1:0] regs_cring_base;
  wire [AW_RING_SIZE_W-1:0] regs_cring_size;
  wire [AW_RING_IDX_W-1:0] regs_cring_cons;
  wire [AW_RING_IDX_W-1:0] ring_uring_cons;
  wire [AW_RING_IDX_W-1:0] ring_bring_cons;
  wire ring_accept;
  wire [AW_CTX_NUM-1:0] ring_busy;
  wire [AW_CTX_NUM-1:0] ring_urgent;
  wire [AW_CTX_NUM-1:0] ring_parked;
  wire ring_end_valid;
  wire [AW_CTX_W-1:0] ring_end_ctx;
  wire [AW_STATUS_W-1:0] ring_end_status;
  wire [AW_CTX_NUM*AW_TAG_W-1:0] ring_ctx_tag;
  wire [AW_CTX_NUM-1:0] ring_ctx_merge;
  wire [AW_CTX_NUM*AW_RING_IDX_W-1:0] ring_ctx_index;
  wire [AW_CTX_NUM*AW_CYCLES_W-1:0] ring_ctx_age;
  wire [AW_CTX_NUM*AW_ADDR_W-1:0] ring_ctx_out_addr;
  wire cring_free;
  wire [AW_CTX_W-1:0] cring_free_ctx;
  wire [AW_RING_IDX_W-1:0] cring_prod;
  wire [AW_RING_IDX_W-1:0] cring_reserved;
  wire cring_post;
  wire cring_post_failed;
  wire cring_post_recerr;
  wire [AW_REC_PAGES_W-1:0] cring_post_pages;
  wire [AW_REC_SAT_W-1:0] cring_post_sat;
  wire [AW_RING_IDX_W-1:0] cring_post_index;

  // Byte offsets, awprot and arprot are ignored, and a descriptor read is
  // one beat. The reserved index is read only by the bound checker.
  wire unused_inputs = &{1'b0, s_axil_awaddr[AW_CSR_BYTE_W-1:0], s_axil_araddr[AW_CSR_BYTE_W-1:0], s_axil_awprot,
      s_axil_arprot, fetch_rd_last, fetch_rd_user, fetch_rd_beat};
  wire unused_checker = &{1'b0, cring_reserved};

  // ---- Register file ----
  aw_csr_regs #(
      .VARIANT(VARIANT)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr[AW_CSR_ADDR_W-1:AW_CSR_BYTE_W]),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr[AW_CSR_ADDR_W-1:AW_CSR_BYTE_W]),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .regs_enable(regs_enable),
      .regs_kv_base(regs_kv_base),
      .regs_kv_heads(regs_kv_heads),
      .regs_kv_inflight(regs_kv_inflight),
      .regs_uring_base(regs_uring_base),
      .regs_uring_size(regs_uring_size),
      .regs_uring_prod(regs_uring_prod),
      .regs_bring_base(regs_bring_base),
      .regs_bring_size(regs_bring_size),
      .regs_bring_prod(regs_bring_prod),
      .regs_cring_base(regs_cring_base),
      .regs_cring_size(regs_cring_size),
      .regs_cring_cons(regs_cring_cons),
      .ring_uring_cons(ring_uring_cons),
      .ring_bring_cons(ring_bring_cons),
      .ring_accept(ring_accept),
      .ring_busy(ring_busy),
      .ring_urgent(ring_urgent),
      .ring_parked(ring_parked),
      .cring_prod(cring_prod),
      .cring_post(cring_post),
      .cring_post_failed(cring_post_failed),
      .cring_post_recerr(cring_post_recerr),
      .cring_post_pages(cring_post_pages),
      .cring_post_sat(cring_post_sat),
      .cring_post_index(cring_post_index)
  );

  // ---- Submission rings ----
  aw_csr_ring #(
      .VARIANT(VARIANT)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .regs_enable(regs_enable),
      .regs_kv_heads(regs_kv_heads),
      .regs_uring_base(regs_uring_base),
      .regs_uring_size(regs_uring_size),
      .regs_uring_prod(regs_uring_prod),
      .regs_bring_base(regs_bring_base),
      .regs_bring_size(regs_bring_size),
      .regs_bring_prod(regs_bring_prod),
      .csr_rd_valid(csr_rd_valid),
      .fetch_rd_ready(fetch_rd_ready),
      .csr_rd_addr(csr_rd_addr),
      .csr_rd_beats(csr_rd_beats),
      .csr_rd_ctx(csr_rd_ctx),
      .csr_rd_urgent(csr_rd_urgent),
      .csr_rd_user(csr_rd_user),
      .fetch_rd_valid(fetch_rd_valid),
      .fetch_rd_data(fetch_rd_data),
      .fetch_rd_err(fetch_rd_err),
      .fetch_rd_ctx(fetch_rd_ctx),
      .csr_start_valid(csr_start_valid),
      .csr_start_ctx(csr_start_ctx),
      .csr_start_urgent(csr_start_urgent),
      .csr_start_merge(csr_start_merge),
      .csr_start_alone(csr_start_alone),
      .csr_start_desc(csr_start_desc),
      .csr_urgent_accept(csr_urgent_accept),
      .cring_free(cring_free),
      .cring_free_ctx(cring_free_ctx),
      .ring_uring_cons(ring_uring_cons),
      .ring_bring_cons(ring_bring_cons),
      .ring_accept(ring_accept),
      .ring_busy(ring_busy),
      .ring_urgent(ring_urgent),
      .ring_parked(ring_parked),
      .ring_end_valid(ring_end_valid),
      .ring_end_ctx(ring_end_ctx),
      .ring_end_status(ring_end_status),
      .ring_ctx_tag(ring_ctx_tag),
      .ring_ctx_merge(ring_ctx_merge),
      .ring_ctx_index(ring_ctx_index),
      .ring_ctx_age(ring_ctx_age),
      .ring_ctx_out_addr(ring_ctx_out_addr)
  );

  // ---- Completion ring ----
  aw_csr_cring #(
      .VARIANT(VARIANT)
  ) u_cring (
      .clk(clk),
      .rst_n(rst_n),
      .regs_cring_base(regs_cring_base),
      .regs_cring_size(regs_cring_size),
      .regs_cring_cons(regs_cring_cons),
      .ring_end_valid(ring_end_valid),
      .ring_end_ctx(ring_end_ctx),
      .ring_end_status(ring_end_status),
      .ring_ctx_tag(ring_ctx_tag),
      .ring_ctx_urgent(ring_urgent),
      .ring_ctx_merge(ring_ctx_merge),
      .ring_ctx_index(ring_ctx_index),
      .ring_ctx_age(ring_ctx_age),
      .ring_ctx_out_addr(ring_ctx_out_addr),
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
      .out_rec_done_rewritten(out_rec_done_rewritten),
      .cring_free(cring_free),
      .cring_free_ctx(cring_free_ctx),
      .cring_prod(cring_prod),
      .cring_reserved(cring_reserved),
      .cring_post(cring_post),
      .cring_post_failed(cring_post_failed),
      .cring_post_recerr(cring_post_recerr),
      .cring_post_pages(cring_post_pages),
      .cring_post_sat(cring_post_sat),
      .cring_post_index(cring_post_index)
  );

  // ---- Shared settings ----
  assign csr_kv_base = regs_kv_base;
  assign csr_kv_heads = regs_kv_heads;
  assign csr_kv_inflight = regs_kv_inflight;

endmodule
