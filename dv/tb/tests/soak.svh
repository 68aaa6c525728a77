// ============================================================================
// soak.svh : Random soak of the top level over many jobs
// ============================================================================

  // ---------------------------------------------------------------------------
  // Soak
  // ---------------------------------------------------------------------------

  // Faults that a job is built with. The first six touch only the job's
  // own descriptor, mask, append source, Q and result area, so a job on the
  // sequence of a job in flight can take them too. A failed descriptor or
  // mask check is left to jobs on a sequence of their own, because the
  // scoreboard would count the reads of a job in flight on the same pages
  // against them.
  typedef enum int {
    SOAK_NONE,
    SOAK_DESC_READ,
    SOAK_MASK_READ,
    SOAK_LEAF_READ,
    SOAK_APPEND_SOURCE,
    SOAK_Q_READ,
    SOAK_RESULT_WRITE,
    SOAK_DESC_CHECK,
    SOAK_MASK_CHECK,
    SOAK_PAGE_FAULT,
    SOAK_TABLE_LINE,
    SOAK_SCALE_LINE,
    SOAK_KV_READ,
    SOAK_APPEND_WRITE
  } soak_fault_e;

  localparam int SOAK_CHAINS = 6;
  localparam int SOAK_RECORD_WINDOW = 8;

  aw_tb_job    soak_jobs           [$];
  aw_tb_job    soak_chains         [$];
  int unsigned soak_seq_len        [bit [31:0]];
  bit          soak_abandoned      [bit [31:0]];
  bit          soak_dependent      [bit [31:0]];
  int          soak_injected       [SOAK_APPEND_WRITE + 1];
  int          soak_kv_value = AW_KV_INFLIGHT_RST;
  int          soak_kv_writes;
  int          soak_pauses;
  int          soak_resets;
  int          soak_trees;
  int          soak_record_windows;
  bit          soak_armed;
  aw_line_t    soak_armed_line;
  int          soak_armed_records;
  int          soak_armed_errors;

  // ---- Job building ----
  // A page the job needs: a visited one, or the query page of an append job
  // that the mask skips. -1 when it needs none.
  function automatic int soak_page(aw_tb_job j);
    int pages[$];
    foreach (j.visited[i]) pages.push_back(j.visited[i]);
    if (j.job.append && j.qp >= 0 && (pages.size() == 0 || pages[$] != j.qp))
      pages.push_back(j.qp);
    if (pages.size() == 0) return -1;
    return pages[$urandom_range(0, pages.size() - 1)];
  endfunction

  // One of the eight descriptor checks failing
  function automatic void soak_bad_descriptor(aw_tb_job j);
    int field = $urandom_range(0, 3);
    int high = 48 + $urandom_range(0, 15);
    case ($urandom_range(0, 7))
      0: j.job.len = 1048576 + $urandom_range(1, 1000);
      1: begin
        j.job.len    = 0;
        j.job.append = 1'b1;
      end
      2: begin
        j.job.len    = 0;
        j.job.append = 1'b0;
        j.job.tree   = 1'b1;
      end
      3: j.job.head = 8'($urandom_range(KV_HEADS, 255));
      4: j.job.scale = $urandom_range(0, 1) ? 32'h7F80_0000 : 32'hFFC0_0001;
      5:
      case (field)
        0: j.job.qaddr[high] = 1'b1;
        1: j.job.btaddr[high] = 1'b1;
        2: j.job.maskaddr[high] = 1'b1;
        default: j.job.outaddr[high] = 1'b1;
      endcase
      6:
      case (field)
        0: j.job.qaddr += 64'(8 * $urandom_range(1, 7));
        1: j.job.btaddr += 64'(4 * $urandom_range(1, 15));
        2: j.job.maskaddr += 64'd64;
        default: j.job.outaddr += 64'(16 * $urandom_range(1, 3));
      endcase
      default:
      if (VARIANT && $urandom_range(0, 1)) begin
        if ($urandom_range(0, 1)) j.job.scaddr[high] = 1'b1;
        else j.job.scaddr += 64'(8 * $urandom_range(1, 7));
      end else begin
        j.job.append = 1'b1;
        if (j.job.apaddr == 0) j.job.apaddr = 64'(env.alloc(512));
        if ($urandom_range(0, 1)) j.job.apaddr[high] = 1'b1;
        else j.job.apaddr += 64'd32;
      end
    endcase
    j.bad_fields = 1'b1;
  endfunction

  // Rewrites the header with one mask check failing
  function automatic void soak_bad_mask(aw_tb_job j);
    case ($urandom_range(0, 4))
      0: j.mask.rsvd0 = 6'($urandom_range(1, 63));
      1: begin
        j.mask.n = 8'($urandom_range(AW_MH_N_MAX + 1, 255));
        j.mask.d = 8'd1;
      end
      2: begin
        j.mask.n = 8'($urandom_range(1, 4));
        j.mask.d = $urandom_range(0, 1) ? 8'd0 : 8'($urandom_range(AW_MH_D_MAX + 1, 255));
      end
      3: j.mask.g = 4'($urandom_range(AW_MH_G_MAX + 1, 15));
      default: begin
        if (j.mask.g == 0) j.mask.g = 4'd1;
        j.mask.globals[$urandom_range(0, j.mask.g - 1)] = 16'($urandom_range(AW_PAGE_MAX + 1, 65535));
      end
    endcase
    j.mask.store(tb_mem, j.job.maskaddr[47:0], j.job.tree);
  endfunction

  // Applies the fault and returns the one applied, SOAK_NONE where the job
  // has nothing for it to hit
  function automatic soak_fault_e soak_inject(aw_tb_job j, soak_fault_e fault);
    int        page;
    int        row = VARIANT ? 128 : 256;
    bit [47:0] addr;
    if (fault == SOAK_SCALE_LINE && !VARIANT) fault = SOAK_TABLE_LINE;
    if (fault == SOAK_APPEND_SOURCE && !j.job.append) fault = SOAK_Q_READ;
    if (j.job.len == 0 && fault inside {SOAK_MASK_READ, SOAK_MASK_CHECK, SOAK_LEAF_READ})
      fault = SOAK_Q_READ;
    case (fault)
      SOAK_DESC_READ: j.desc_err = 1'b1;
      SOAK_DESC_CHECK: soak_bad_descriptor(j);
      SOAK_MASK_READ: tb_mem.rd_err[j.job.maskaddr[47:6]] = 1'b1;
      SOAK_MASK_CHECK: soak_bad_mask(j);
      SOAK_LEAF_READ:
      tb_mem.rd_err[j.job.maskaddr[47:6]+$urandom_range(1, 1 + j.qp / 512)] = 1'b1;
      SOAK_APPEND_SOURCE: tb_mem.rd_err[j.job.apaddr[47:6]+$urandom_range(0, 7)] = 1'b1;
      SOAK_Q_READ: tb_mem.rd_err[j.job.qaddr[47:6]+$urandom_range(0, 63)] = 1'b1;
      SOAK_RESULT_WRITE: tb_mem.wr_err[j.job.outaddr[47:6]+$urandom_range(0, 64)] = 1'b1;
      SOAK_KV_READ: begin
        if (j.visited.size() == 0) return SOAK_NONE;
        kv_error(j, j.visited[$urandom_range(0, j.visited.size() - 1)],
                 64 * $urandom_range(0, env.page_bytes() / 64 - 1));
      end
      SOAK_APPEND_WRITE: begin
        if (!j.job.append || j.qp < 0) return SOAK_NONE;
        addr = env.page_addr(j.seq, j.qp) + row * ((j.job.len - 1) % 64) +
            ($urandom_range(0, 1) ? env.page_bytes() / 2 : 0) + 64 * $urandom_range(0, row / 64 - 1);
        tb_mem.wr_err[addr>>6] = 1'b1;
      end
      SOAK_PAGE_FAULT, SOAK_TABLE_LINE, SOAK_SCALE_LINE: begin
        page = soak_page(j);
        if (page < 0) return SOAK_NONE;
        if (fault == SOAK_PAGE_FAULT) begin
          j.seq.invalid[page] = 1'b1;
          tb_mem.write32(j.seq.btaddr + 4 * page, {1'b0, j.seq.ppn[page]});
        end else if (fault == SOAK_TABLE_LINE) begin
          tb_mem.rd_err[(j.seq.btaddr+4*page)>>6] = 1'b1;
        end else begin
          tb_mem.rd_err[(j.seq.scaddr+8*(page*env.cfg.kv_heads+j.seq.head))>>6] = 1'b1;
        end
      end
      default: ;
    endcase
    return fault;
  endfunction

  // An invalid entry on a page below the query page that the job neither
  // visits nor appends to, which must change nothing
  function automatic void soak_unused_invalid(aw_tb_job j);
    int page;
    if (j.qp <= 0) return;
    page = $urandom_range(0, j.qp - 1);
    foreach (j.visited[i]) if (j.visited[i] == page) return;
    j.seq.invalid[page] = 1'b1;
    tb_mem.write32(j.seq.btaddr + 4 * page, {1'b0, j.seq.ppn[page]});
  endfunction

  // The latest job of a sequence that a new job may extend. Jobs still in
  // flight are preferred, so that the new job is parked behind them.
  function automatic aw_tb_job soak_parent();
    aw_tb_job live[$];
    aw_tb_job idle[$];
    foreach (soak_chains[i])
      if (soak_seq_len[soak_chains[i].seq.seq] + 1 <= 64 * (soak_chains[i].seq.max_pages - 1)) begin
        if (soak_chains[i].done) idle.push_back(soak_chains[i]);
        else live.push_back(soak_chains[i]);
      end
    if (live.size() != 0) return live[$urandom_range(0, live.size() - 1)];
    if (idle.size() != 0) return idle[$urandom_range(0, idle.size() - 1)];
    return null;
  endfunction

  function automatic void soak_chain(aw_tb_job j, soak_fault_e fault);
    if (!j.bad_fields && (!soak_seq_len.exists(j.seq.seq) || j.job.len > soak_seq_len[j.seq.seq]))
      soak_seq_len[j.seq.seq] = j.job.len;
    if (j.desc_err || j.bad_fields || j.job.len == 0 || fault == SOAK_MASK_CHECK) return;
    foreach (soak_chains[i])
      if (soak_chains[i].seq == j.seq) begin
        soak_chains[i] = j;
        return;
      end
    soak_chains.push_back(j);
    if (soak_chains.size() > SOAK_CHAINS) void'(soak_chains.pop_front());
  endfunction

  function automatic aw_tb_job soak_job(int n, bit urgent);
    aw_tb_job    j;
    aw_tb_job    parent;
    aw_tb_seq    s;
    soak_fault_e fault = SOAK_NONE;
    int          draw = $urandom_range(0, 25);
    int unsigned len;
    int unsigned qp;
    bit          append = $urandom_range(0, 2) == 0;

    if ($urandom_range(0, 7) == 0) return soak_merge_job(n, urgent);
    if ($urandom_range(0, 9) == 0) begin
      soak_trees++;
      return soak_tree_job(n, urgent);
    end
    if (draw <= SOAK_APPEND_WRITE - 1) fault = soak_fault_e'(draw + 1);
    if (fault inside {SOAK_APPEND_SOURCE, SOAK_APPEND_WRITE}) append = 1'b1;
    parent = $urandom_range(0, 2) == 0 ? soak_parent() : null;

    // Same sequence and head as an earlier job. A reader takes its length or
    // one token more, and an append job the next slot that no job on the
    // sequence has had, so that no two append jobs in flight share a slot.
    if (parent != null) begin
      s   = parent.seq;
      len = append ? soak_seq_len[s.seq] + 1 : parent.job.len + $urandom_range(0, 1);
      j   = env.make_job(s, len, append, env.random_mask((len - 1) / 64, 4), urgent,
                         $sformatf("soak_%0d_after_%h", n, parent.job.tag));
      soak_dependent[j.job.tag] = 1'b1;
      if (fault > SOAK_RESULT_WRITE) fault = SOAK_NONE;
      fault = soak_inject(j, fault);

    // Sequence of its own: mostly a few pages, one job in ten a long sparse context
    end else begin
      qp  = $urandom_range(0, 9) == 0 ? $urandom_range(64, AW_PAGE_MAX) : $urandom_range(0, 4);
      len = 64 * qp + $urandom_range(1, 64);
      if ($urandom_range(0, 29) == 0) begin
        len    = 0;
        qp     = 0;
        append = 1'b0;
      end
      s = env.new_seq(qp + 4);
      j = env.make_job(s, len, append, env.random_mask(qp, 4), urgent,
                       $sformatf("soak_%0d", n));
      fault = soak_inject(j, fault);
      if ($urandom_range(0, 3) == 0) soak_unused_invalid(j);
    end

    j.name = $sformatf("%s_%s", j.name, fault.name());
    if (env.verbose)
      $display("[%0d] SOAK job %s tag %h seq %h head %0d len %0d append %0d %s, visits %p",
               tb_cycle, j.name, j.job.tag, j.job.seq, j.job.head, j.job.len, j.job.append,
               urgent ? "urgent" : "bulk", j.visited);
    soak_injected[int'(fault)]++;
    soak_chain(j, fault);
    return j;
  endfunction

  // ---- Traffic events ----
  // A KV_INFLIGHT write while jobs run, now and then out of range, which
  // must leave the limit unchanged. A limit below 4 is raised again after a
  // while, because it slows the KV reads to a crawl.
  task automatic soak_kv_inflight();
    int pick = $urandom_range(0, 19);
    int value;
    bit ignored = pick < 2;
    if (pick == 0) value = 0;
    else if (pick == 1) value = $urandom_range(33, 63);
    else if (pick < 5) value = $urandom_range(1, 3);
    else if (pick < 10) value = $urandom_range(4, 15);
    else value = $urandom_range(16, 32);
    range_write(AW_REG_KV_INFLIGHT, 1, value, ignored ? soak_kv_value : value,
                "KV_INFLIGHT written under traffic");
    soak_kv_writes++;
    if (ignored) return;
    soak_kv_value = value;
    if (value < 4) begin
      repeat ($urandom_range(300, 2000)) @(posedge clk);
      soak_kv_value = $urandom_range(8, 32);
      range_write(AW_REG_KV_INFLIGHT, 1, soak_kv_value, soak_kv_value, "KV_INFLIGHT raised");
      soak_kv_writes++;
    end
  endtask

  // Marks one line of the completion ring for write errors
  function automatic void soak_arm_record_error();
    int lines = (16 << env.cring_log2) / 64;
    soak_armed         = 1'b1;
    soak_armed_line    = (env.cring_base >> 6) + $urandom_range(0, lines - 1);
    soak_armed_records = env.records;
    soak_armed_errors  = env.record_write_errors;
    tb_mem.wr_err[soak_armed_line] = 1'b1;
    soak_record_windows++;
  endfunction

  // Unmarks the line and, with every job retired, checks ERR_STATUS against
  // the first failed record since the last check
  task automatic soak_check_record_errors();
    bit [31:0] expected;
    if (soak_armed) tb_mem.wr_err.delete(soak_armed_line);
    soak_armed = 1'b0;
    wait_idle();
    expected = env.first_record_error < 0 ? 32'h0 : {16'(env.first_record_error), 16'h0001};
    expect_reg(AW_REG_ERR_STATUS, expected, "ERR_STATUS after record write errors");
    if (expected != 0) begin
      u_axil.write32(AW_REG_ERR_STATUS, 32'h1);
      expect_reg(AW_REG_ERR_STATUS, 32'h0, "ERR_STATUS after clearing RECERR");
    end
    env.first_record_error = -1;
  endtask

  // Reset with jobs in flight, then a read and a write in the first cycle
  // after the release, and the block set up again
  task automatic soak_reset();
    bit [31:0] id_value;
    int        in_flight = env.pending.size();
    foreach (env.pending[i]) soak_abandoned[env.pending[i].job.tag] = 1'b1;
    pull_reset();
    env.record_resp.delete();
    env.record_attempt.delete();
    env.record_write_cycle.delete();
    env.first_record_error = -1;
    if (soak_armed) tb_mem.wr_err.delete(soak_armed_line);
    soak_armed = 1'b0;
    soak_chains.delete();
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
    env.cov.sample_special(2);
    if (id_value !== AW_ID_RST)
      env.error($sformatf("ID reads %h in the first access after reset", id_value));
    expect_reg(AW_REG_INT_ENABLE, 32'h5, "INT_ENABLE written in the first cycle after reset");
    expect_reg(AW_REG_CTRL, AW_CTRL_RST, "CTRL after reset");
    expect_reg(AW_REG_STATUS, 32'h0, "STATUS after reset");
    expect_reg(AW_REG_CRING_PROD, 32'h0, "CRING_PROD after reset");
    expect_reg(AW_REG_ERR_STATUS, 32'h0, "ERR_STATUS after reset");
    expect_reg(AW_REG_CNT_ACCEPTED, 32'h0, "CNT_ACCEPTED after reset");

    init_block();
    soak_kv_value = AW_KV_INFLIGHT_RST;
    service_on = 1'b1;
    soak_resets++;
    $display("SOAK reset at cycle %0d with %0d jobs in flight", tb_cycle, in_flight);
  endtask

  // ---- Report ----
  task automatic soak_report(int jobs, longint cycles);
    int statuses[4] = '{0, 0, 0, 0};
    int ops     [int];
    int checked = 0;
    int dependent = 0;
    int parked = 0;
    int urgent = 0;
    int append = 0;
    int pages = 0;
    string line = "";
    foreach (soak_jobs[i]) begin
      aw_tb_job j = soak_jobs[i];
      if (soak_abandoned.exists(j.job.tag) || !j.predicted) continue;
      checked++;
      statuses[j.exp.status]++;
      ops[j.exp.fail_op]++;
      pages += j.exp.pages;
      dependent += soak_dependent.exists(j.job.tag);
      parked += j.was_parked;
      urgent += j.urgent;
      append += j.job.append;
    end
    $display("SOAK %0d jobs, %0d checked against the model, %0d abandoned in %0d resets, %0d cycles",
             jobs, checked, soak_abandoned.num(), soak_resets, cycles);
    $display("SOAK %0d urgent, %0d append, %0d on an earlier job's sequence (%0d parked), %0d pages",
             urgent, append, dependent, parked, pages);
    $display("SOAK status ok %0d, page fault %0d, bus error %0d, bad descriptor %0d",
             statuses[0], statuses[1], statuses[2], statuses[3]);
    foreach (soak_injected[k]) begin
      soak_fault_e fault = soak_fault_e'(k);
      line = {line, $sformatf(" %s=%0d", fault.name(), soak_injected[k])};
    end
    $display("SOAK faults built:%s", line);
    $display("SOAK merge faults built:%s", merge_mix_report());
    $display("SOAK %0d tree jobs", soak_trees);
    line = "";
    foreach (ops[op]) line = {line, $sformatf(" %0d=%0d", op, ops[op])};
    $display("SOAK failing operations:%s", line);
    $display("SOAK %0d KV_INFLIGHT writes, %0d record write errors in %0d windows, %0d service pauses",
             soak_kv_writes, env.record_write_errors, soak_record_windows, soak_pauses);
  endtask

  // ---- Test ----
  // Every draw that shapes the stimulus comes before the job it belongs to
  // and none depends on +jobs, so a shorter run repeats the start of a
  // longer one on the same seed.
  task automatic test_soak();
    int     jobs = 100;
    int     made = 0;
    int     cycles_arg;
    int     reset_at = $urandom_range(20, 80);
    int     stall = $urandom_range(5, 30);
    longint start = tb_cycle;
    void'($value$plusargs("jobs=%d", jobs));
    if (!$value$plusargs("max_cycles=%d", cycles_arg)) max_cycles = 100000 + 10000 * longint'(jobs);
    $display("SOAK %0d jobs, watchdog at %0d cycles", jobs, max_cycles);

    // Small rings, so that they wrap and the completion ring fills
    u_axil.write32(AW_REG_CTRL, 32'h0);
    env.uring_log2 = 2;
    env.bring_log2 = 3;
    env.cring_log2 = $urandom_range(2, 3);
    init_block();
    tb_mem_cfg.set_random(100, 400, stall);
    // The KV monitor holds each burst to the KV_INFLIGHT value in force, so
    // the memory model checks only the largest value.
    kv_watch = 1'b1;
    tb_kv_limit = 32;

    while (made < jobs) begin
      aw_tb_job batch[$];
      bit       urgent = $urandom_range(0, 3) == 0;
      int       count = $urandom_range(0, 5) == 0 ? $urandom_range(2, 3) : 1;
      int       delay = $urandom_range(0, 2) == 0 ? $urandom_range(0, 100) : $urandom_range(100, 1500);
      int       event_draw = $urandom_range(0, 99);
      if (count > jobs - made) count = jobs - made;
      for (int i = 0; i < count; i++) begin
        aw_tb_job j = soak_job(made, urgent);
        batch.push_back(j);
        soak_jobs.push_back(j);
        made++;
      end
      submit(batch, urgent);

      // Events under traffic
      if (soak_armed && (env.record_write_errors > soak_armed_errors ||
                         env.records >= soak_armed_records + SOAK_RECORD_WINDOW))
        soak_check_record_errors();
      if (event_draw < 15) soak_kv_inflight();
      else if (event_draw < 20 && !soak_armed) soak_arm_record_error();
      else if (event_draw < 23) begin
        service_on = 1'b0;
        repeat ($urandom_range(1500, 5000)) @(posedge clk);
        service_on = 1'b1;
        soak_pauses++;
      end else if (event_draw < 27) tb_mem_cfg.set_random(100, 400, $urandom_range(0, 40));
      repeat (delay) @(posedge clk);
      if (made >= reset_at && soak_resets == 0) soak_reset();
    end

    wait_idle();
    soak_check_record_errors();
    soak_report(made, tb_cycle - start);
  endtask

  // ---------------------------------------------------------------------------
  // Cases cut down from the soak
  // ---------------------------------------------------------------------------

  // An urgent append job whose only visited page is its query page, with
  // the append write failing, so that it never issues a KV burst. A bulk job
  // rung just before it needs its KV bursts after the urgent acceptance. The
  // urgent job's block-table line is held 1,500 cycles, so that the bulk
  // page takes its slot ahead of the urgent page.
  task automatic test_urgent_append_fail_pause();
    aw_tb_job bulk = window_job(2 * 64, 1, 1'b0, "bulk_beside_failed_append");
    aw_tb_job urgent = window_job(50, 0, 1'b1, "urgent_append_write_fails");
    aw_tb_job jobs[2] = '{bulk, urgent};
    int       row = VARIANT ? 128 : 256;
    tb_mem_cfg.set_random(100, 400, 10);
    tb_mem.wr_err[(env.page_addr(urgent.seq, 0)+row*49)>>6] = 1'b1;
    tb_line_delay[urgent.seq.btaddr>>6] = 1500;
    submit_one(bulk);
    submit_one(urgent, 1'b1);
    foreach (jobs[i])
      if (jobs[i].predicted)
        $display("%s: predicted status %0d, %0d pages, failing operation %0d", jobs[i].name,
                 jobs[i].exp.status, jobs[i].exp.pages, jobs[i].exp.fail_op);
    wait_idle();
    tb_line_delay.delete(urgent.seq.btaddr >> 6);
    expect_fail_op(urgent, AW_OP_APPEND_WRITE);
    expect_outcome(bulk, AW_ST_OK, 2);
  endtask
