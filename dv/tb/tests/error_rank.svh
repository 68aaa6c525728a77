// ============================================================================
// error_rank.svh : Two errors of one job, in either order
// ============================================================================

  // Two jobs with two errors each. In the first, pages 0 and 1 both fail
  // their last K burst, and page 1's burst is issued after page 0's has
  // returned, so the second error ranks above the one already recorded. In
  // the second, page 0 has an invalid entry and the last Q line fails after
  // a long extra latency, so the page fault is recorded first and the Q
  // error, earlier in program order, comes later. Both jobs must end with
  // the status of their earlier operation.
  localparam int RANK_Q_DELAY = 1500;

  bit [47:0] rank_first_burst;
  bit [47:0] rank_second_burst;
  longint    rank_first_cycle;
  longint    rank_second_cycle;

  always @(posedge clk)
    if (m_axi_arvalid && m_axi_arready) begin
      if (m_axi_araddr == rank_first_burst) rank_first_cycle <= tb_cycle;
      if (m_axi_araddr == rank_second_burst) rank_second_cycle <= tb_cycle;
    end

  task automatic test_error_rank();
    aw_tb_job  j;
    aw_tb_seq  s;
    int        half = env.page_bytes() / 2;
    bit [47:0] q_line;

    tb_mem_cfg.set_measure();

    // K read errors on pages 0 and 1
    j = window_job(3 * 64, 2, 1'b0, "kv_errors_pages_0_1");
    rank_first_burst  = env.page_addr(j.seq, 0) + half - 1024;
    rank_second_burst = env.page_addr(j.seq, 1) + half - 1024;
    kv_error(j, 0, half - 64);
    kv_error(j, 1, half - 64);
    rank_first_cycle  = -1;
    rank_second_cycle = -1;
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_BUSERR, 0);
    $display("RANK_ORDER failing K bursts of pages 0 and 1 issued at %0d and %0d",
             rank_first_cycle, rank_second_cycle);
    if (rank_first_cycle < 0 || rank_second_cycle < rank_first_cycle + 200 + 16)
      env.error("page 1's failing K burst was not issued after page 0's returned");

    // Page fault first, then the Q error below it
    s = env.new_seq(4);
    s.invalid[0] = 1'b1;
    j = env.make_job(s, 2 * 64, 1'b0, env.window_mask(1), 1'b0, "fault_then_late_q_error");
    q_line = j.job.qaddr[47:0] + 4096 - 64;
    tb_mem.rd_err[q_line>>6] = 1'b1;
    tb_line_delay[q_line>>6] = RANK_Q_DELAY;
    submit_one(j);
    wait_idle();
    tb_line_delay.delete(q_line >> 6);
    expect_outcome(j, AW_ST_BUSERR, 0);
  endtask
