// ============================================================================
// aw_pv_bind.sv : Checker bind for aw_pv
// ============================================================================

bind aw_pv aw_pv_sva #(
    .VARIANT(VARIANT)
) u_aw_pv_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .smax_pg_valid    (smax_pg_valid),
    .pv_pg_ready      (pv_pg_ready),
    .smax_pg_skip     (smax_pg_skip),
    .smax_pg_slot     (smax_pg_slot),
    .smax_pg_ctx      (smax_pg_ctx),
    .smax_pg_last     (smax_pg_last),
    .smax_p_valid     (smax_p_valid),
    .pv_p_ready       (pv_p_ready),
    .smax_p_token     (smax_p_token),
    .smax_p_visible   (smax_p_visible),
    .kvbuf_v_ready    (kvbuf_v_ready),
    .kvbuf_v_err      (kvbuf_v_err),
    .page_skip_q      (page_skip_q),
    .pv_buf_rd_en     (pv_buf_rd_en),
    .pv_buf_rd_slot   (pv_buf_rd_slot),
    .pv_buf_rd_addr   (pv_buf_rd_addr),
    .pv_v_release     (pv_v_release),
    .pv_v_release_slot(pv_v_release_slot),
    .pv_v_release_part(pv_v_release_part),
    .pv_v_release_drop(pv_v_release_drop),
    .pv_acc_en        (pv_acc_en),
    .pv_acc_we        (pv_acc_we),
    .pv_acc_addr      (pv_acc_addr),
    .pv_out_valid     (pv_out_valid),
    .out_pv_ready     (out_pv_ready),
    .pv_out_ctx       (pv_out_ctx),
    .pv_out_row       (pv_out_row),
    .pv_out_chunk     (pv_out_chunk),
    .pv_out_data      (pv_out_data),
    .pv_out_last      (pv_out_last),
    .pv_out_m         (pv_out_m),
    .pv_out_l         (pv_out_l),
    .array_addend     (u_array.addend)
);
