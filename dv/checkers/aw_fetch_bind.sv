// ============================================================================
// aw_fetch_bind.sv : Checker bind for aw_fetch
// ============================================================================

bind aw_fetch aw_fetch_sva #(
    .VARIANT(VARIANT)
) u_aw_fetch_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_arid     (m_axi_arid),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_arsize   (m_axi_arsize),
    .m_axi_arburst  (m_axi_arburst),
    .m_axi_arlock   (m_axi_arlock),
    .m_axi_arcache  (m_axi_arcache),
    .m_axi_arprot   (m_axi_arprot),
    .m_axi_arqos    (m_axi_arqos),
    .m_axi_rvalid   (m_axi_rvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_rid      (m_axi_rid),
    .m_axi_rlast    (m_axi_rlast),
    .csr_kv_inflight(csr_kv_inflight),
    .client_valid   (client_valid),
    .fetch_rd_ready (fetch_rd_ready),
    .fetch_rd_valid (fetch_rd_valid),
    .sched_kv_valid (sched_kv_valid),
    .fetch_kv_ready (fetch_kv_ready),
    .sched_kv_slot  (sched_kv_slot),
    .sched_kv_ctx   (sched_kv_ctx),
    .sched_kv_addr  (sched_kv_addr),
    .sched_kv_hold  (sched_kv_hold),
    .sched_kv_urgent(sched_kv_urgent),
    .sched_bulk_pause(sched_bulk_pause),
    .append_ok      (append_ok),
    .fetch_kv_issue (fetch_kv_issue),
    .fetch_buf_wr_en(fetch_buf_wr_en),
    .fetch_half_done(fetch_half_done),
    .fetch_half_slot(fetch_half_slot),
    .fetch_half_sel (fetch_half_sel),
    .kv_issue       (kv_issue),
    .pick_slot      (pick_slot),
    .kv_count_q     (kv_count_q)
);
