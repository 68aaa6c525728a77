// ============================================================================
// quarter.svh : Top-level tests of the quarter page buffers
// ============================================================================

  // ---------------------------------------------------------------------------
  // KV bursts at the memory port
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [47:0] addr;
    longint    issue;
    longint    last_beat;
    longint    error_beat;
  } port_burst_t;

  // Checks of the monitors below run in the tests of this file only
  bit          quarter_checks = 1'b0;

  port_burst_t port_open       [64];
  bit          port_open_valid [64];
  port_burst_t port_done       [$];

  // Write bursts between address handshake and response
  int          port_writes_open = 0;
  int          port_result_writes_open = 0;

  // Append writes: the first request, the last grant, the cycles requested
  // while result and record bursts held all 6 of their slots, and the last
  // response
  longint append_request = -1;
  longint append_grant = -1;
  int     append_full = 0;
  longint append_response = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (port_open_valid[i]) port_open_valid[i] = 1'b0;
      port_writes_open = 0;
      port_result_writes_open = 0;
    end else begin
      // Beats first, so that an ID freed at this edge may be issued again
      if (m_axi_rvalid && m_axi_rready && port_open_valid[m_axi_rid]) begin
        if (m_axi_rresp != 2'b00 && port_open[m_axi_rid].error_beat < 0)
          port_open[m_axi_rid].error_beat = tb_cycle;
        if (m_axi_rlast) begin
          port_open[m_axi_rid].last_beat = tb_cycle;
          port_done.push_back(port_open[m_axi_rid]);
          port_open_valid[m_axi_rid] = 1'b0;
        end
      end
      if (m_axi_arvalid && m_axi_arready && kv_burst(m_axi_araddr, m_axi_arlen)) begin
        if (quarter_checks && (m_axi_arlen != 8'd15 || m_axi_araddr[9:0] != 10'd0))
          env.error($sformatf("KV read of %0d beats at %h is not a whole 1 KiB burst",
                              m_axi_arlen + 1, m_axi_araddr));
        port_open[m_axi_arid] = '{m_axi_araddr, tb_cycle, -1, -1};
        port_open_valid[m_axi_arid] = 1'b1;
      end

      // Write bursts outstanding
      if (m_axi_bvalid && m_axi_bready) port_writes_open--;
      if (m_axi_awvalid && m_axi_awready) port_writes_open++;
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 6'd0) port_result_writes_open--;
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == 6'd0) port_result_writes_open++;
      if (m_axi_bvalid && m_axi_bready && m_axi_bid == 6'd1) append_response = tb_cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Quarters seen on the nets between the units
  // ---------------------------------------------------------------------------

  localparam int QUARTER_BIT = VARIANT ? AW_QTR_BIT_I8 : AW_QTR_BIT_B16;
  localparam int QUARTER_WORDS = 1 << QUARTER_BIT;

  // One allocation of a slot, in allocation order, which is also the order
  // in which the arrays take the slots
  typedef struct {
    int        slot;
    bit [47:0] addr;
    int        ctx;
    longint    alloc;
    longint    closed     [4];
    bit        close_err  [4];
    longint    released   [4];
    bit        drop       [4];
    longint    first_read [4];
    longint    last_word  [4];
    int        writes     [4];
    longint    skip;
    longint    freed;
  } slot_use_t;

  slot_use_t slot_uses[$];
  int        slot_now [4] = '{-1, -1, -1, -1};

  function automatic void use_write(int slot, int quarter);
    int u = slot_now[slot];
    if (u < 0 || slot_uses[u].closed[quarter] >= 0) begin
      if (quarter_checks)
        env.error($sformatf("KV beat written to quarter %0d of slot %0d outside its filling", quarter,
                            slot));
      return;
    end
    slot_uses[u].writes[quarter]++;
  endfunction

  // A read needs the quarter closed in an earlier cycle without an error,
  // and not yet released
  function automatic void use_read(string array, int slot, int quarter, bit last);
    int u = slot_now[slot];
    if (u < 0) begin
      if (quarter_checks)
        env.error($sformatf("%s read of slot %0d, which holds no page", array, slot));
      return;
    end
    if (quarter_checks &&
        (slot_uses[u].closed[quarter] < 0 || slot_uses[u].closed[quarter] >= tb_cycle ||
         slot_uses[u].close_err[quarter] || slot_uses[u].released[quarter] >= 0))
      env.error($sformatf(
                "%s read of quarter %0d of slot %0d (closed at %0d, error %0d, released at %0d)",
                array, quarter, slot, slot_uses[u].closed[quarter],
                slot_uses[u].close_err[quarter], slot_uses[u].released[quarter]));
    if (slot_uses[u].first_read[quarter] < 0) slot_uses[u].first_read[quarter] = tb_cycle;
    if (last) slot_uses[u].last_word[quarter] = tb_cycle;
  endfunction

  function automatic void use_close(int slot, int quarter, bit err);
    int u = slot_now[slot];
    if (u < 0 || slot_uses[u].closed[quarter] >= 0) begin
      if (quarter_checks)
        env.error($sformatf("quarter %0d of slot %0d closed twice or while free", quarter, slot));
      return;
    end
    slot_uses[u].closed[quarter] = tb_cycle;
    slot_uses[u].close_err[quarter] = err;
  endfunction

  // A plain release names only closed quarters, a drop release any
  function automatic void use_release(string array, int slot, int half, bit [1:0] parts, bit drop);
    int u = slot_now[slot];
    for (int part = 0; part < 2; part++) begin
      int quarter = 2 * half + part;
      if (!parts[part]) continue;
      if (u < 0 || slot_uses[u].released[quarter] >= 0 ||
          (!drop && slot_uses[u].closed[quarter] < 0)) begin
        if (quarter_checks)
          env.error($sformatf("%s %srelease of quarter %0d of slot %0d, released at %0d",
                              array, drop ? "drop " : "", quarter, slot,
                              u < 0 ? -1 : slot_uses[u].released[quarter]));
        continue;
      end
      slot_uses[u].released[quarter] = tb_cycle;
      slot_uses[u].drop[quarter] = drop;
    end
  endfunction

  // Every quarter closed and released once before the slot takes a page
  function automatic void use_alloc(int slot, bit [47:0] addr, int ctx);
    slot_use_t entry;
    int        u = slot_now[slot];
    if (quarter_checks && u >= 0)
      for (int quarter = 0; quarter < 4; quarter++)
        if (slot_uses[u].closed[quarter] < 0 || slot_uses[u].released[quarter] < 0)
          env.error($sformatf(
                    "slot %0d allocated at %0d with quarter %0d closed at %0d and released at %0d",
                    slot, tb_cycle, quarter, slot_uses[u].closed[quarter],
                    slot_uses[u].released[quarter]));
    entry.slot = slot;
    entry.addr = addr;
    entry.ctx = ctx;
    entry.alloc = tb_cycle;
    entry.skip = -1;
    entry.freed = -1;
    for (int quarter = 0; quarter < 4; quarter++) begin
      entry.closed[quarter] = -1;
      entry.close_err[quarter] = 1'b0;
      entry.released[quarter] = -1;
      entry.drop[quarter] = 1'b0;
      entry.first_read[quarter] = -1;
      entry.last_word[quarter] = -1;
      entry.writes[quarter] = 0;
    end
    slot_uses.push_back(entry);
    slot_now[slot] = slot_uses.size() - 1;
  endfunction

  // Urgent contexts of the jobs started, and the longest run of cycles in
  // which the bulk pause was high while every waiting urgent context had an
  // error recorded
  bit     urgent_ctx  [4];
  bit     urgent_kv   [4];
  int     pause_run = 0;
  int     pause_run_worst = 0;

`ifndef AW_TB_GLS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (slot_now[s]) slot_now[s] = -1;
      foreach (urgent_ctx[c]) urgent_ctx[c] = 1'b0;
    end else begin
      // Writes and reads against the states before this edge
      if (dut.u_attn.fetch_buf_wr_en)
        use_write(dut.u_attn.fetch_buf_wr_slot,
                  2 * dut.u_attn.fetch_buf_wr_half + dut.u_attn.fetch_buf_wr_addr[QUARTER_BIT]);
      if (dut.u_attn.qk_buf_rd_en)
        use_read("aw_qk", dut.u_attn.qk_buf_rd_slot, dut.u_attn.qk_buf_rd_addr[QUARTER_BIT],
                 dut.u_attn.qk_buf_rd_addr[QUARTER_BIT-1:0] == QUARTER_WORDS - 1);
      if (dut.u_attn.pv_buf_rd_en)
        use_read("aw_pv", dut.u_attn.pv_buf_rd_slot, 2 + dut.u_attn.pv_buf_rd_addr[QUARTER_BIT],
                 dut.u_attn.pv_buf_rd_addr[QUARTER_BIT-1:0] == QUARTER_WORDS - 1);

      // Closes, releases and skips
      if (dut.u_attn.fetch_qtr_done)
        use_close(dut.u_attn.fetch_qtr_slot, dut.u_attn.fetch_qtr_sel, dut.u_attn.fetch_qtr_err);
      if (dut.u_attn.qk_k_release)
        use_release("aw_qk", dut.u_attn.qk_k_release_slot, 0, dut.u_attn.qk_k_release_part,
                    dut.u_attn.qk_k_release_drop);
      if (dut.u_attn.pv_v_release)
        use_release("aw_pv", dut.u_attn.pv_v_release_slot, 1, dut.u_attn.pv_v_release_part,
                    dut.u_attn.pv_v_release_drop);
      if (dut.u_attn.qk_page_valid && dut.u_attn.qk_page_skip &&
          slot_now[dut.u_attn.qk_page_slot] >= 0 &&
          slot_uses[slot_now[dut.u_attn.qk_page_slot]].skip < 0)
        slot_uses[slot_now[dut.u_attn.qk_page_slot]].skip = tb_cycle;

      // Free slots, then allocation
      foreach (slot_now[s])
        if (dut.u_attn.kvbuf_slot_free[s] && slot_now[s] >= 0 &&
            slot_uses[slot_now[s]].freed < 0 && slot_uses[slot_now[s]].alloc < tb_cycle)
          slot_uses[slot_now[s]].freed = tb_cycle;
      if (dut.u_attn.sched_alloc)
        use_alloc(dut.u_attn.sched_alloc_slot, dut.u_attn.sched_kv_addr, dut.u_attn.sched_kv_ctx);

      // Bulk pause against the urgent waits
      if (dut.u_attn.csr_start_valid) begin
        urgent_ctx[dut.u_attn.csr_start_ctx] = dut.u_attn.csr_start_urgent;
        urgent_kv[dut.u_attn.csr_start_ctx]  = 1'b0;
      end
      if (dut.u_attn.fetch_kv_issue) urgent_kv[dut.u_attn.fetch_kv_issue_ctx] = 1'b1;
      begin
        automatic bit clean_wait = 1'b0;
        automatic bit failed_wait = 1'b0;
        foreach (urgent_ctx[c])
          if (urgent_ctx[c] && !urgent_kv[c]) begin
            if (dut.u_attn.sched_ctx_err[c]) failed_wait = 1'b1;
            else clean_wait = 1'b1;
          end
        pause_run = dut.u_attn.sched_bulk_pause && failed_wait && !clean_wait ? pause_run + 1 : 0;
        if (pause_run > pause_run_worst) pause_run_worst = pause_run;
      end

      // Append write waits
      if (dut.u_attn.append_wr_valid && append_request < 0) append_request = tb_cycle;
      if (dut.u_attn.append_wr_valid && port_result_writes_open >= 6)
        append_full++;
      if (dut.u_attn.append_wr_valid && dut.u_attn.out_append_wr_ready) append_grant = tb_cycle;
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic quarter_start();
`ifdef AW_TB_GLS
    env.error($sformatf("%s watches nets between the units, which a netlist does not have",
                        test_name));
`endif
    quarter_checks = 1'b1;
  endtask

  function automatic int quarter_bytes();
    return env.page_bytes() / 4;
  endfunction

  function automatic int quarter_bursts();
    return quarter_bytes() / 1024;
  endfunction

  function automatic bit [47:0] quarter_addr(aw_tb_job j, int page, int quarter);
    return env.page_addr(j.seq, page) + 48'(quarter * quarter_bytes());
  endfunction

  // Extra read latency for the first bursts of a quarter, all of them when
  // bursts is negative. The memory adds it to its smallest latency.
  function automatic void hold_quarter(aw_tb_job j, int page, int quarter, int extra,
                                       int bursts = -1);
    bit [47:0] base = quarter_addr(j, page, quarter);
    int        count = bursts < 0 ? quarter_bursts() : bursts;
    for (int b = 0; b < count; b++) tb_line_delay[(base+48'(1024*b))>>6] = extra;
  endfunction

  // A read error on one beat in the second half of a quarter
  function automatic void fail_quarter(aw_tb_job j, int page, int quarter);
    tb_mem.rd_err[(quarter_addr(j, page, quarter)+48'(quarter_bytes()/2+5*64))>>6] = 1'b1;
  endfunction

  // Cycle of the last beat of a quarter, counting the bursts issued from
  // cycle since, or -1 while one of them is missing
  function automatic longint quarter_returned(bit [47:0] base, longint since = 0);
    int     count = 0;
    longint last = -1;
    foreach (port_done[i])
      if (port_done[i].addr >= base && port_done[i].addr < base + 48'(quarter_bytes()) &&
          port_done[i].issue >= since) begin
        count++;
        if (port_done[i].last_beat > last) last = port_done[i].last_beat;
      end
    return count >= quarter_bursts() ? last : -1;
  endfunction

  // Cycle of the first beat with an error response in a quarter, or -1
  function automatic longint quarter_error(bit [47:0] base, longint since = 0);
    longint first = -1;
    foreach (port_done[i])
      if (port_done[i].addr >= base && port_done[i].addr < base + 48'(quarter_bytes()) &&
          port_done[i].issue >= since && port_done[i].error_beat >= 0 &&
          (first < 0 || port_done[i].error_beat < first))
        first = port_done[i].error_beat;
    return first;
  endfunction

  // KV bursts of a page issued from cycle since, returned or not
  function automatic int page_reads(bit [47:0] page, longint since = 0);
    int count = 0;
    foreach (port_done[i])
      if (port_done[i].addr >= page && port_done[i].addr < page + 48'(env.page_bytes()) &&
          port_done[i].issue >= since)
        count++;
    foreach (port_open_valid[i])
      if (port_open_valid[i] && port_open[i].addr >= page &&
          port_open[i].addr < page + 48'(env.page_bytes()) && port_open[i].issue >= since)
        count++;
    return count;
  endfunction

  // First allocation of a page from cycle since, or -1
  function automatic int find_use(bit [47:0] page, longint since = 0);
    foreach (slot_uses[i]) if (slot_uses[i].addr == page && slot_uses[i].alloc >= since) return i;
    return -1;
  endfunction

  // Allocations of the job's visited pages from cycle since
  function automatic int job_uses(aw_tb_job j, longint since = 0);
    int count = 0;
    foreach (j.visited[p]) if (find_use(env.page_addr(j.seq, j.visited[p]), since) >= 0) count++;
    return count;
  endfunction

  task automatic wait_use(aw_tb_job j, int page, int limit = 20000);
    longint deadline = tb_cycle + limit;
    while (find_use(env.page_addr(j.seq, page), j.doorbell_cycle) < 0 && tb_cycle < deadline)
      @(posedge clk);
    if (find_use(env.page_addr(j.seq, page), j.doorbell_cycle) < 0)
      env.error($sformatf("%s: page %0d got no slot within %0d cycles", j.name, page, limit));
  endtask

  function automatic string use_text(int u);
    if (u < 0) return "no allocation";
    return $sformatf(
        "slot %0d allocated %0d freed %0d, closed %0d/%0d/%0d/%0d, released %0d/%0d/%0d/%0d, drops %b%b%b%b",
        slot_uses[u].slot, slot_uses[u].alloc, slot_uses[u].freed, slot_uses[u].closed[0],
        slot_uses[u].closed[1], slot_uses[u].closed[2], slot_uses[u].closed[3],
        slot_uses[u].released[0], slot_uses[u].released[1], slot_uses[u].released[2],
        slot_uses[u].released[3], slot_uses[u].drop[3], slot_uses[u].drop[2],
        slot_uses[u].drop[1], slot_uses[u].drop[0]);
  endfunction

  // ---------------------------------------------------------------------------
  // Read errors and late quarters
  // ---------------------------------------------------------------------------

  // DR-14: K1 of a one-page job fails after 100 cycles while K0 is held at
  // 400. A filler job's two pages take the other two bulk slots, and a third
  // job waits for the failed page's slot, which must not be given away
  // before the last K0 beat. Their Q reads are held, so that the three jobs
  // take their slots in this order.
  task automatic test_kv_error_k1_late_k0();
    aw_tb_job  failing = window_job(64, 0, 1'b0, "k1_fails_k0_late");
    aw_tb_job  filler = window_job(2 * 64, 1, 1'b0, "slot_filler");
    aw_tb_job  second = window_job(64, 0, 1'b0, "second_in_slot");
    aw_tb_job  batch[$] = '{failing, filler, second};
    bit [47:0] page = env.page_addr(failing.seq, 0);
    int        failed_use;
    int        second_use;
    longint    k1_error;
    longint    k0_back;
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    tb_line_delay[filler.job.qaddr[47:6]] = 150;
    tb_line_delay[second.job.qaddr[47:6]] = 300;
    for (int p = 0; p < 2; p++) hold_quarter(filler, p, AW_QTR_K0, 3000, 1);
    hold_quarter(failing, 0, AW_QTR_K0, 300);
    fail_quarter(failing, 0, AW_QTR_K1);

    submit(batch, 1'b0);
    wait_idle();

    expect_outcome(failing, AW_ST_BUSERR, 0);
    expect_outcome(filler, AW_ST_OK, 2);
    expect_outcome(second, AW_ST_OK, 1);
    failed_use = find_use(page);
    second_use = find_use(env.page_addr(second.seq, 0));
    k1_error = quarter_error(page + 48'(quarter_bytes()));
    k0_back = quarter_returned(page);
    $display("K1_LATE_K0 K1 failed at %0d, last K0 beat at %0d", k1_error, k0_back);
    $display("  failed page: %s", use_text(failed_use));
    $display("  second job:  %s", use_text(second_use));
    if (k1_error < 0 || k0_back < 0 || k0_back - k1_error < 200)
      env.error("the K1 error did not return well ahead of the last K0 beat");
    if (failed_use < 0 || second_use < 0) env.error("an allocation of the case was not seen");
    else begin
      if (find_use(env.page_addr(filler.seq, 1)) < 0 ||
          find_use(env.page_addr(filler.seq, 1)) > second_use)
        env.error("the filler pages did not take their slots ahead of the second job");
      if (slot_uses[second_use].slot != slot_uses[failed_use].slot)
        env.error($sformatf("the second job took slot %0d, not slot %0d of the failed page",
                            slot_uses[second_use].slot, slot_uses[failed_use].slot));
      if (slot_uses[second_use].alloc <= k0_back)
        env.error($sformatf("slot given to the second job at %0d, before the last K0 beat at %0d",
                            slot_uses[second_use].alloc, k0_back));
      if (slot_uses[failed_use].freed < 0 ||
          slot_uses[second_use].alloc - slot_uses[failed_use].freed > 20)
        env.error("the second job was not waiting for the slot when it freed");
    end
  endtask

  // V1 fails long after V0 has returned, so aw_pv has begun the page when the
  // error arrives. Two other jobs run beside it.
  task automatic test_kv_error_v1_after_v0();
    aw_tb_job  failing = window_job(2 * 64, 1, 1'b0, "v1_error_after_v0");
    aw_tb_job  beside = window_job(3 * 64 - 10, 2, 1'b0, "bulk_beside");
    aw_tb_job  urgent = window_job(2 * 64 - 3, 1, 1'b0, "urgent_beside");
    aw_tb_job  batch[$] = '{failing, beside};
    bit [47:0] page = env.page_addr(failing.seq, 1);
    int        u;
    longint    v1_error;
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    hold_quarter(failing, 1, AW_QTR_V1, 1500);
    fail_quarter(failing, 1, AW_QTR_V1);

    submit(batch, 1'b0);
    wait_use(failing, 1);
    submit_one(urgent, 1'b1);
    wait_idle();

    expect_outcome(failing, AW_ST_BUSERR, 1);
    expect_outcome(beside, AW_ST_OK, 3);
    expect_outcome(urgent, AW_ST_OK, 2);
    u = find_use(page);
    v1_error = quarter_error(page + 48'(3 * quarter_bytes()));
    $display("V1_AFTER_V0 V1 error at %0d, %s", v1_error, use_text(u));
    if (u < 0 || v1_error < 0) env.error("the failed page or its V1 error was not seen");
    else begin
      $display("  first V0 read at %0d, last V0 word at %0d", slot_uses[u].first_read[AW_QTR_V0],
               slot_uses[u].last_word[AW_QTR_V0]);
      if (slot_uses[u].first_read[AW_QTR_V0] < 0 || slot_uses[u].first_read[AW_QTR_V0] >= v1_error)
        env.error("aw_pv had not begun V0 when the V1 error returned");
      if (!slot_uses[u].close_err[AW_QTR_V1] || !slot_uses[u].drop[AW_QTR_V1])
        env.error("V1 was not closed with its error and drop-released");
    end
  endtask

  // Page 0 closes V0, then K1, then K0, and page 1 closes V1 ahead of V0
  task automatic test_quarters_out_of_order();
    aw_tb_job j = window_job(2 * 64, 1, 1'b0, "quarters_out_of_order");
    longint   back[2][4];
    int       u;
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    hold_quarter(j, 0, AW_QTR_K0, 1100, 1);
    hold_quarter(j, 0, AW_QTR_K1, 700, 1);
    hold_quarter(j, 1, AW_QTR_V0, 700, 1);

    submit_one(j);
    wait_idle();

    expect_outcome(j, AW_ST_OK, 2);
    for (int page = 0; page < 2; page++) begin
      for (int quarter = 0; quarter < 4; quarter++)
        back[page][quarter] = quarter_returned(quarter_addr(j, page, quarter));
      u = find_use(env.page_addr(j.seq, page));
      $display("QUARTERS_OUT_OF_ORDER page %0d returned K0 %0d K1 %0d V0 %0d V1 %0d, %s", page,
               back[page][0], back[page][1], back[page][2], back[page][3], use_text(u));
      for (int quarter = 0; quarter < 4; quarter++)
        if (back[page][quarter] < 0) env.error($sformatf("quarter %0d of page %0d incomplete",
                                                         quarter, page));
      if (u >= 0 && page == 0 &&
          !(slot_uses[u].closed[AW_QTR_V0] < slot_uses[u].closed[AW_QTR_K1] &&
            slot_uses[u].closed[AW_QTR_K1] < slot_uses[u].closed[AW_QTR_K0]))
        env.error("page 0 did not close V0, K1 and K0 in that order");
      if (u >= 0 && page == 1 && !(slot_uses[u].closed[AW_QTR_V1] < slot_uses[u].closed[AW_QTR_V0]))
        env.error("page 1 did not close V1 ahead of V0");
    end
    if (!(back[0][AW_QTR_V0] < back[0][AW_QTR_K1] && back[0][AW_QTR_K1] < back[0][AW_QTR_K0]))
      env.error("page 0 did not return V0, K1 and K0 in that order");
    if (!(back[1][AW_QTR_V1] < back[1][AW_QTR_V0]))
      env.error("page 1 did not return V1 ahead of V0");
  endtask

  // DR-14: a bulk one-page append job whose K row write fails. Its query
  // page is never read and its four quarters close without a beat. A second
  // job then runs on the freed slots.
  task automatic test_append_write_error_one_page();
    aw_tb_job j = window_job(40, 0, 1'b1, "append_write_error_one_page");
    aw_tb_job after = window_job(2 * 64 - 1, 1, 1'b0, "after_append_error");
    int       row = VARIANT ? 128 : 256;
    int       u;
    quarter_start();
    tb_mem_cfg.set_random(100, 400, 20);
    tb_mem.wr_err[(env.page_addr(j.seq, 0)+48'(row*39))>>6] = 1'b1;

    submit_one(j);
    wait_idle();
    env.drain_log();
    expect_fail_op(j, AW_OP_APPEND_WRITE);
    expect_outcome(j, AW_ST_BUSERR, 0);
    u = find_use(env.page_addr(j.seq, 0));
    $display("ONE_PAGE_APPEND %0d KV reads, %0d append and %0d result writes, %s",
             page_reads(env.page_addr(j.seq, 0)), j.append_writes, j.result_writes, use_text(u));
    if (page_reads(env.page_addr(j.seq, 0)) != 0) env.error("the query page was read");
    if (j.append_writes == 0) env.error("no append write was issued");
    if (j.result_writes != 0) env.error("results written by a job in error");
    if (u < 0) env.error("the query page got no slot");
    else
      for (int quarter = 0; quarter < 4; quarter++)
        if (!slot_uses[u].close_err[quarter] || slot_uses[u].writes[quarter] != 0)
          env.error($sformatf("quarter %0d closed with error %0d after %0d beats", quarter,
                              slot_uses[u].close_err[quarter], slot_uses[u].writes[quarter]));

    submit_one(after);
    wait_idle();
    expect_outcome(after, AW_ST_OK, 2);
  endtask

  // K1 arrives 1,000 cycles late with an error, so aw_qk holds at token 32
  // until the error closes the quarter
  task automatic test_kv_error_k1_late();
    aw_tb_job  failing = window_job(2 * 64, 1, 1'b0, "k1_error_at_token_32");
    aw_tb_job  beside = window_job(2 * 64 - 9, 1, 1'b0, "bulk_beside");
    aw_tb_job  batch[$] = '{failing, beside};
    bit [47:0] page = env.page_addr(failing.seq, 1);
    int        u;
    longint    k1_back;
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    hold_quarter(failing, 1, AW_QTR_K1, 1000);
    fail_quarter(failing, 1, AW_QTR_K1);

    submit(batch, 1'b0);
    wait_idle();

    expect_outcome(failing, AW_ST_BUSERR, 1);
    expect_outcome(beside, AW_ST_OK, 2);
    u = find_use(page);
    k1_back = quarter_returned(page + 48'(quarter_bytes()));
    $display("K1_LATE K1 error at %0d, last K1 beat at %0d, %s",
             quarter_error(page + 48'(quarter_bytes())), k1_back, use_text(u));
    if (u < 0 || k1_back < 0) env.error("the failed page or its K1 bursts were not seen");
    else begin
      $display("  token 31 read at %0d, held %0d cycles for K1", slot_uses[u].last_word[AW_QTR_K0],
               slot_uses[u].closed[AW_QTR_K1] - slot_uses[u].last_word[AW_QTR_K0]);
      if (slot_uses[u].last_word[AW_QTR_K0] < 0 || slot_uses[u].last_word[AW_QTR_K0] >= k1_back)
        env.error("aw_qk had not read token 31 when K1 returned");
      if (slot_uses[u].first_read[AW_QTR_K1] >= 0) env.error("aw_qk read K1");
      if (!slot_uses[u].close_err[AW_QTR_K1] || !slot_uses[u].drop[AW_QTR_K1])
        env.error("K1 was not closed with its error and drop-released");
      if (slot_uses[u].drop[AW_QTR_K0]) env.error("K0 was dropped after its last read");
    end
  endtask

  // QR-04: page 1 fails late on V1 while pages 2 and 3 are allocated behind
  // it, page 2 fails early on K0, and page 5 is invalid. Three latency ranges
  // give one record, the model's.
  task automatic test_kv_error_pages_behind();
    aw_tb_seq s = env.new_seq(8);
    int       ranges[3][3] = '{'{100, 150, 0}, '{100, 400, 20}, '{350, 400, 40}};
    bit [127:0] first_record;
    quarter_start();
    s.invalid[5] = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      aw_tb_job j = env.make_job(s, 6 * 64, 1'b0, env.window_mask(5), 1'b0,
                                 $sformatf("pages_behind_phase%0d", phase));
      bit [47:0] failing = env.page_addr(s, 1);
      longint    v1_error;
      int        behind = 0;
      tb_mem_cfg.set_random(ranges[phase][0], ranges[phase][1], ranges[phase][2]);
      if (phase == 0) begin
        hold_quarter(j, 1, AW_QTR_V1, 600);
        fail_quarter(j, 1, AW_QTR_V1);
        fail_quarter(j, 2, AW_QTR_K0);
      end

      submit_one(j);
      wait_idle();

      expect_outcome(j, AW_ST_BUSERR, 1);
      v1_error = quarter_error(failing + 48'(3 * quarter_bytes()), j.doorbell_cycle);
      for (int page = 2; page < 5; page++) begin
        int u = find_use(env.page_addr(s, page), j.doorbell_cycle);
        if (u >= 0 && v1_error >= 0 && slot_uses[u].alloc < v1_error) behind++;
      end
      $display("PAGES_BEHIND phase %0d record %h, V1 error at %0d with %0d pages allocated behind",
               phase, j.record, v1_error, behind);
      if (behind == 0) env.error("no later page held a slot when the V1 error returned");
      if (page_reads(env.page_addr(s, 5), j.doorbell_cycle) != 0)
        env.error("page 5, whose entry is invalid, was read");
      if (phase == 0) first_record = j.record;
      else if (j.record[95:64] != first_record[95:64] || j.record[35:32] != first_record[35:32])
        env.error($sformatf("%s: record %h differs from phase 0 record %h", j.name, j.record,
                            first_record));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dropped pages among running ones
  // ---------------------------------------------------------------------------

  // An urgent page whose K1 fails early and whose first K0 burst returns
  // only after aw_qk has skipped the page, allocated behind three pages of a
  // running bulk job and ahead of the rest. A third job is rung while the
  // dropped page still holds its slot.
  task automatic test_drop_behind_running();
    aw_tb_job  running = window_job(6 * 64, 5, 1'b0, "running");
    aw_tb_job  dropped = window_job(64, 0, 1'b0, "dropped_behind");
    aw_tb_job  after = window_job(2 * 64 - 5, 1, 1'b0, "after_drop");
    bit [47:0] page = env.page_addr(dropped.seq, 0);
    longint    deadline;
    int        u;
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    fail_quarter(dropped, 0, AW_QTR_K1);
    hold_quarter(dropped, 0, AW_QTR_K0, 6000, 1);

    submit_one(running);
    deadline = tb_cycle + 20000;
    while (job_uses(running, running.doorbell_cycle) < 3 && tb_cycle < deadline) @(posedge clk);
    submit_one(dropped, 1'b1);
    deadline = tb_cycle + 20000;
    while (quarter_error(page + 48'(quarter_bytes())) < 0 && tb_cycle < deadline) @(posedge clk);
    submit_one(after, 1'b1);
    wait_idle();

    expect_outcome(running, AW_ST_OK, 6);
    expect_outcome(dropped, AW_ST_BUSERR, 0);
    expect_outcome(after, AW_ST_OK, 2);
    u = find_use(page);
    $display("DROP_BEHIND_RUNNING dropped page: %s, skipped at %0d", use_text(u),
             u < 0 ? -1 : slot_uses[u].skip);
    if (u < 1 || u + 1 >= slot_uses.size()) env.error("the dropped page was not between two others");
    else begin
      bit ahead_running = 1'b0;
      bit behind_running = 1'b0;
      foreach (running.visited[p]) begin
        if (slot_uses[u-1].addr == env.page_addr(running.seq, running.visited[p]))
          ahead_running = 1'b1;
        for (int k = u + 1; k < slot_uses.size(); k++)
          if (slot_uses[k].addr == env.page_addr(running.seq, running.visited[p]))
            behind_running = 1'b1;
      end
      $display("  page ahead: %s", use_text(u - 1));
      if (!ahead_running || !behind_running)
        env.error("the dropped page was not allocated between pages of the running job");
      if (slot_uses[u].skip < 0) env.error("the dropped page was not skipped by aw_qk");
      else if (slot_uses[u].skip >= quarter_returned(page))
        env.error("the dropped page was skipped only after its late K0 burst returned");
      else if (slot_uses[u-1].released[AW_QTR_V1] >= 0 &&
               slot_uses[u-1].released[AW_QTR_V1] <= slot_uses[u].skip)
        env.error("the page ahead had finished before the drop");
      if (slot_uses[u].freed >= 0 && slot_uses[u].freed <= quarter_returned(page))
        env.error("the dropped page's slot freed before its late K0 burst returned");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset in the page phase
  // ---------------------------------------------------------------------------

  // Reset while aw_qk holds at token 32 of a page whose K1 is filling, and
  // while a dropped page waits for a late K0 burst. Then an access in the
  // first cycle after reset and two jobs.
  task automatic test_reset_mid_page();
    aw_tb_job  held = window_job(2 * 64, 1, 1'b0, "abandoned_held");
    aw_tb_job  dropped = window_job(64, 0, 1'b0, "abandoned_drop");
    aw_tb_job  batch[$] = '{held, dropped};
    bit [47:0] held_page = env.page_addr(held.seq, 0);
    bit [47:0] dropped_page = env.page_addr(dropped.seq, 0);
    bit [31:0] id_value;
    longint    deadline;
    bit        computing_filling = 1'b0;
    bit        dropped_waiting = 1'b0;
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    hold_quarter(held, 0, AW_QTR_K1, 4000);
    fail_quarter(dropped, 0, AW_QTR_K1);
    hold_quarter(dropped, 0, AW_QTR_K0, 4000, 1);

    submit(batch, 1'b0);
    deadline = tb_cycle + 3000;
    while (!(computing_filling && dropped_waiting) && tb_cycle < deadline) begin
      int u = find_use(held_page);
      @(posedge clk);
      computing_filling = u >= 0 && slot_uses[u].last_word[AW_QTR_K0] >= 0 &&
          quarter_returned(held_page + 48'(quarter_bytes())) < 0;
      dropped_waiting = quarter_error(dropped_page + 48'(quarter_bytes())) >= 0 &&
          quarter_returned(dropped_page) < 0;
    end
    $display("RESET_MID_PAGE at %0d: K0 read while K1 fills %0d, dropped page waiting for K0 %0d",
             tb_cycle, computing_filling, dropped_waiting);
    if (!computing_filling) env.error("no page had K0 read while its K1 was filling");
    if (!dropped_waiting) env.error("no dropped page waited for a late K0 beat");

    pull_reset();
    repeat ($urandom_range(2, 10)) @(posedge clk);
    u_axil.abort = 1'b0;
    u_axil.delay_max = 0;
    @(negedge clk);
    rst_n = 1'b1;
    fork
      u_axil.read32(AW_REG_ID, id_value);
      u_axil.write32(AW_REG_INT_ENABLE, 32'h5);
    join
    u_axil.delay_max = 3;
    if (id_value !== AW_ID_RST)
      env.error($sformatf("ID reads %h in the first access after reset", id_value));
`ifndef AW_TB_GLS
    if (dut.u_attn.kvbuf_slot_free !== 4'hF || dut.u_attn.kvbuf_k_ready !== '0 ||
        dut.u_attn.kvbuf_v_ready !== '0)
      env.error($sformatf("after reset slots free %b, K ready %b, V ready %b",
                          dut.u_attn.kvbuf_slot_free, dut.u_attn.kvbuf_k_ready,
                          dut.u_attn.kvbuf_v_ready));
`endif
    expect_reg(AW_REG_INT_ENABLE, 32'h5, "INT_ENABLE written in the first cycle after reset");
    expect_reg(AW_REG_STATUS, 32'h0, "STATUS after reset");
    expect_reg(AW_REG_CRING_PROD, 32'h0, "CRING_PROD after reset");

    tb_line_delay.delete();
    init_block();
    service_on = 1'b1;
    batch = '{window_job(2 * 64, 1, 1'b1, "after_reset_append"),
              window_job(3 * 64 - 7, 2, 1'b0, "after_reset_read")};
    submit(batch, 1'b0);
    wait_idle();
    expect_outcome(batch[0], AW_ST_OK, 2);
    expect_outcome(batch[1], AW_ST_OK, 3);
  endtask

  // ---------------------------------------------------------------------------
  // Urgent jobs
  // ---------------------------------------------------------------------------

  // QR-01: a bulk job's two pages hold two slots, with only the first
  // page's bursts issued and all of them held. An urgent one-page append job
  // is accepted while two slots are free, and its append write fails. Both
  // records must follow.
  localparam int DRAIN_LIMIT = 20000;

  task automatic test_urgent_append_fail_drain();
    aw_tb_job  bulk = window_job(2 * 64, 1, 1'b0, "bulk_ahead");
    aw_tb_job  urgent = window_job(40, 0, 1'b1, "urgent_append_fail");
    int        row = VARIANT ? 128 : 256;
    int        held_bursts = 16;
    longint    deadline;
    longint    append_fail = -1;
    int        issued[2] = '{0, 0};
    quarter_start();
    tb_mem_cfg.set_random(100, 100, 0);
    for (int quarter = 0; quarter < 4; quarter++) hold_quarter(bulk, 0, quarter, 2500);
    tb_mem.wr_err[(env.page_addr(urgent.seq, 0)+48'(row*39))>>6] = 1'b1;

    submit_one(bulk);
    wait_use(bulk, 1);
    deadline = tb_cycle + DRAIN_LIMIT;
    while (page_reads(env.page_addr(bulk.seq, 0)) < held_bursts && tb_cycle < deadline)
      @(posedge clk);
    $display("URGENT_APPEND_FAIL_DRAIN urgent doorbell at %0d with %0d and %0d bursts of the bulk pages issued",
             tb_cycle, page_reads(env.page_addr(bulk.seq, 0)),
             page_reads(env.page_addr(bulk.seq, 1)));
    submit_one(urgent, 1'b1);

    deadline = tb_cycle + DRAIN_LIMIT;
    while (!(bulk.done && urgent.done) && tb_cycle < deadline) begin
      @(posedge clk);
      if (append_fail < 0 && m_axi_bvalid && m_axi_bready && m_axi_bid == 6'd1 &&
          m_axi_bresp != 2'b00) begin
        append_fail = tb_cycle;
        foreach (issued[p]) issued[p] = page_reads(env.page_addr(bulk.seq, p));
      end
    end
    $display("  append failed at %0d with %0d and %0d bulk bursts issued, bulk pause high %0d cycles after the urgent error",
             append_fail, issued[0], issued[1], pause_run_worst);
    if (!(bulk.done && urgent.done)) begin
      env.error($sformatf("%s within %0d cycles of the urgent doorbell",
                          bulk.done ? "no urgent record" : urgent.done ? "no bulk record" :
                          "no bulk or urgent record", DRAIN_LIMIT));
      return;
    end

    expect_fail_op(urgent, AW_OP_APPEND_WRITE);
    expect_outcome(urgent, AW_ST_BUSERR, 0);
    expect_outcome(bulk, AW_ST_OK, 2);
    if (page_reads(env.page_addr(urgent.seq, 0)) != 0) env.error("the urgent query page was read");
    if (append_fail < 0) env.error("no failed append write response seen");
    else if (issued[0] + issued[1] >= 2 * env.page_bytes() / 1024)
      env.error("every bulk burst was issued before the append failed");
    if (pause_run_worst > 2)
      env.error($sformatf("bulk pause high %0d cycles for an urgent job in error",
                          pause_run_worst));
  endtask

  // Urgent append jobs, whose first KV read waits for their append
  // responses, in the measurement mode. First three bulk jobs stream and an
  // urgent one-page append job is rung at three points of their first page.
  // Then one bulk job streams, two bulk jobs without visited pages write their
  // zero results, and the urgent doorbell is swept across their starts and
  // ends, so that the append write meets their reads and their result write
  // bursts at the ID 0 limit of 6.
  task automatic test_urgent_slot_sweep_append();
    aw_tb_job bulk[$];
    int       points[3] = '{0, 16, 200};
    int       offsets[$] = '{-150, -120, -90, -60, -30, 0, 30, 60, 90, 120, 150};
    longint   worst = 0;
    int       behind_full = 0;
    tb_mem_cfg.set_measure();

    // Three bulk jobs streaming
    for (int i = 0; i < 3; i++)
      bulk.push_back(window_job(16 * 64, 15, 1'b0, $sformatf("bulk_loaded_%0d", i)));
    submit(bulk, 1'b0);
    while (bulk[2].accept_cycle < 0) begin
      @(posedge clk);
      env.drain_log();
    end
    foreach (points[n]) begin
      aw_tb_job urgent = window_job(40, 0, 1'b1, $sformatf("urgent_append_loaded_%0d", n));
      longint   start;
      int       in_flight = 0;
      while (bulk[0].kv_reads < points[n] && !bulk[0].done) begin
        @(posedge clk);
        env.drain_log();
      end
      foreach (bulk[i]) if (!bulk[i].done && bulk[i].accept_cycle >= 0) in_flight++;
      if (in_flight != 3)
        env.error($sformatf("%0d bulk jobs in flight at urgent doorbell %0d", in_flight, n));
      append_request = -1;
      append_grant = -1;
      append_full = 0;
      append_response = -1;
      submit_one(urgent, 1'b1);
      wait_first_kv(urgent);
      start = urgent.first_kv_cycle - urgent.doorbell_cycle;
      $display("URGENT_START append bulk_bursts=%0d cycles=%0d append request=%0d grant=%0d response=%0d, budget=1000",
               bulk[0].kv_reads, start, append_request - urgent.doorbell_cycle,
               append_grant - urgent.doorbell_cycle, append_response - urgent.doorbell_cycle);
      if (start > worst) worst = start;
      if (start > 1000) env.error($sformatf("urgent append start of %0d cycles with three bulk jobs streaming", start));
      wait_job(urgent);
    end
    wait_idle();

    // Bulk reads and result writes meeting the append
    foreach (offsets[n]) begin
      aw_tb_job stream = window_job(4 * 64, 3, 1'b0, $sformatf("sweep_stream_%0d", n));
      aw_tb_job zeros[$];
      aw_tb_job urgent = window_job(40, 0, 1'b1, $sformatf("sweep_urgent_append_%0d", n));
      longint   start;
      for (int i = 0; i < 2; i++)
        zeros.push_back(env.make_job(env.new_seq(2), 64, 1'b0, empty_mask(), 1'b0,
                                     $sformatf("sweep_zero_%0d_%0d", n, i)));
      submit_one(stream);
      wait_first_kv(stream);
      append_request = -1;
      append_grant = -1;
      append_full = 0;
      append_response = -1;
      if (offsets[n] < 0) begin
        submit_one(urgent, 1'b1);
        repeat (-offsets[n]) @(posedge clk);
        submit(zeros, 1'b0);
      end else begin
        submit(zeros, 1'b0);
        repeat (offsets[n]) @(posedge clk);
        submit_one(urgent, 1'b1);
      end
      wait_first_kv(urgent);
      wait_idle();

      start = urgent.first_kv_cycle - urgent.doorbell_cycle;
      $display("URGENT_START append offset=%0d cycles=%0d append request=%0d grant=%0d response=%0d, %0d cycles beside 6 result bursts, budget=1000",
               offsets[n], start, append_request - urgent.doorbell_cycle,
               append_grant - urgent.doorbell_cycle, append_response - urgent.doorbell_cycle,
               append_full);
      if (append_full != 0) behind_full++;
      if (start > worst) worst = start;
      if (start > 1000) env.error($sformatf("urgent append start of %0d cycles at offset %0d", start,
                                            offsets[n]));
    end
    $display("URGENT_START append worst=%0d budget=1000, %0d of %0d points beside 6 result bursts",
             worst, behind_full, offsets.size());
    if (behind_full == 0) env.error("no append write met 6 outstanding result bursts");
  endtask

  // ---------------------------------------------------------------------------
  // Early start of aw_qk
  // ---------------------------------------------------------------------------

  // Jobs of one to three pages in the measurement mode, one at a time. For
  // each page the log gives how many cycles before the close of K1 aw_qk
  // read the page's first K word. In -B16 the first page of every job must
  // start before K1 is complete. In -I8 a quarter fills in 64 cycles, which
  // the Q load of a job's first page can outlast, so the figure is printed
  // only.
  task automatic test_qk_early_start();
    longint least = 0;
    longint most = 0;
    int     measured = 0;
    quarter_start();
    tb_mem_cfg.set_measure();
    for (int n = 0; n < 3; n++) begin
      aw_tb_job j = window_job(64 * (n + 1), n, 1'b0, $sformatf("early_start_%0d", n));
      submit_one(j);
      wait_idle();
      expect_outcome(j, AW_ST_OK, n + 1);
      foreach (j.visited[p]) begin
        int     u = find_use(env.page_addr(j.seq, j.visited[p]), j.doorbell_cycle);
        longint lead;
        if (u < 0 || slot_uses[u].first_read[AW_QTR_K0] < 0 || slot_uses[u].closed[AW_QTR_K1] < 0)
        begin
          env.error($sformatf("%s page %0d: start or K1 close not seen", j.name, j.visited[p]));
          continue;
        end
        lead = slot_uses[u].closed[AW_QTR_K1] - slot_uses[u].first_read[AW_QTR_K0];
        $display("QK_EARLY_START %s page %0d first K read %0d, K1 closed %0d, lead %0d cycles",
                 j.name, j.visited[p], slot_uses[u].first_read[AW_QTR_K0],
                 slot_uses[u].closed[AW_QTR_K1], lead);
        if (p != 0) continue;
        if (measured == 0 || lead < least) least = lead;
        if (measured == 0 || lead > most) most = lead;
        measured++;
        if (VARIANT == 0 && lead <= 0)
          env.error($sformatf("%s: aw_qk started its first page %0d cycles after K1 closed",
                              j.name, -lead));
      end
    end
    $display("QK_EARLY_START first pages=%0d lead min=%0d max=%0d cycles", measured, least, most);
    if (measured == 0) env.error("no first page measured");
  endtask
