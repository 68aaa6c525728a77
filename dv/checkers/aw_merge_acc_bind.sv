// ============================================================================
// aw_merge_acc_bind.sv : Checker bind for aw_merge_acc
// ============================================================================

bind aw_merge_acc aw_merge_acc_sva u_aw_merge_acc_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_cmd_valid      (ctl_cmd_valid),
    .acc_cmd_ready      (acc_cmd_ready),
    .ctl_cmd_end        (ctl_cmd_end),
    .ctl_cmd_ok         (ctl_cmd_ok),
    .ctl_cmd_buf        (ctl_cmd_buf),
    .acc_buf_rd_en      (acc_buf_rd_en),
    .acc_buf_rd_buf     (acc_buf_rd_buf),
    .acc_buf_rd_addr    (acc_buf_rd_addr),
    .ctl_buf_computing  (ctl_buf_computing),
    .acc_buf_release    (acc_buf_release),
    .acc_buf_release_buf(acc_buf_release_buf),
    .acc_done           (acc_done),
    .merge_out_valid    (merge_out_valid),
    .out_merge_ready    (out_merge_ready),
    .merge_out_last     (merge_out_last),
    .row_busy_q         (row_busy_q),
    .read_now           (read_now),
    .read_bank          (read_bank),
    .read_addr          (read_addr),
    .write_now          (write_now),
    .write_bank         (write_bank),
    .write_addr         (write_addr),
    .m_q                (m_q),
    .l_q                (l_q),
    .nan_q              (nan_q)
);
