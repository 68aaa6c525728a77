// ============================================================================
// aw_append_bind.sv : Checker bind for aw_append
// ============================================================================

bind aw_append aw_append_sva #(
    .VARIANT(VARIANT)
) u_aw_append_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .append_rd_valid       (append_rd_valid),
    .fetch_rd_ready        (fetch_rd_ready),
    .append_rd_addr        (append_rd_addr),
    .append_rd_beats       (append_rd_beats),
    .append_rd_ctx         (append_rd_ctx),
    .append_rd_user        (append_rd_user),
    .append_wr_valid       (append_wr_valid),
    .out_append_wr_ready   (out_append_wr_ready),
    .append_wr_ctx         (append_wr_ctx),
    .append_wr_addr        (append_wr_addr),
    .append_wr_beats       (append_wr_beats),
    .append_wd_valid       (append_wd_valid),
    .out_append_wd_ready   (out_append_wd_ready),
    .append_wd_data        (append_wd_data),
    .append_wd_strb        (append_wd_strb),
    .append_wd_last        (append_wd_last),
    .out_append_bresp_valid(out_append_bresp_valid),
    .mask_setup_done       (mask_setup_done),
    .sched_q_done          (sched_q_done),
    .sched_abort           (sched_abort),
    .append_ok             (append_ok),
    .append_fail           (append_fail),
    .append_err_valid      (append_err_valid),
    .append_err_code       (append_err_code),
    .append_err_rank       (append_err_rank),
    .eng_start             (eng_start),
    .queued_ctx            (queued_ctx),
    .tail_seen_q           (tail_seen_q),
    .resp_pop_valid        (resp_pop_valid),
    .resp_push_ready       (resp_push_ready),
    .wd_push_ready         (wd_push_ready),
    .buf_rd_pend_q         (buf_rd_pend_q),
    .quant_src_ready       (quant_src_ready),
    .append_sat_count      (append_sat_count)
);
