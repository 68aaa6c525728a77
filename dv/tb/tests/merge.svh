// ============================================================================
// merge.svh : Merge jobs at the top level
// ============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  localparam bit [31:0] FP32_NEG_INF = 32'hFF80_0000;
  localparam bit [15:0] BF16_ONE = 16'h3F80;

  // K partials drawn alike, each offset bytes past a 4 KiB boundary
  function automatic aw_tb_job merge_of(int k, string name, int offset = 0, real range = 2.0,
                                        real lse_low = -4.0, real lse_high = 8.0,
                                        aw_tb_seq s = null);
    bit [47:0] parts[$];
    for (int e = 0; e < k; e++) parts.push_back(env.make_partial(range, lse_low, lse_high, offset));
    return env.make_merge(parts, name, s);
  endfunction

  // Offset of partial e in the straddling layouts: 64 to 4,032 bytes past a
  // boundary, so the split burst holds 1 to 63 beats
  function automatic int straddle_offset(int e);
    return 64 * (1 + (7 * e + 3) % 63);
  endfunction

  // Results of random sign and mantissa with exponents from low to high
  function automatic void partial_results(bit [47:0] partial, int low, int high);
    for (int b = 0; b < 64; b++) begin
      bit [511:0] line;
      for (int k = 0; k < 32; k++)
        line[16*k+:16] = {1'($urandom), 8'(127 + low + int'($urandom_range(0, high - low))),
                          7'($urandom)};
      tb_mem.write_line(partial + 64 * b, line, '1);
    end
  endfunction

  function automatic bit [47:0] partial_line(bit [47:0] partial, int line);
    return partial + 48'(64 * line);
  endfunction

  function automatic void read_error(bit [47:0] addr);
    tb_mem.rd_err[addr>>6] = 1'b1;
  endfunction

  // The smallest positive FP32 log-sum-exp whose y is at or above target
  function automatic bit [31:0] lse_for_y(real target);
    bit [31:0] lse = real_to_fp32(target / fp32_to_real(32'h3FB8_AA3B));
    while (fp32_to_real(aw_tb_env::merge_y(lse)) < target) lse++;
    while (fp32_to_real(aw_tb_env::merge_y(lse - 1)) >= target) lse--;
    return lse;
  endfunction

  // Cycle of a merge's first read of a partial, -1 before it
  function automatic longint first_partial_read(aw_tb_job j);
    foreach (j.merge_bursts[i])
      if (!env.inside_range(j.merge_bursts[i].addr, 64 * j.merge_bursts[i].beats,
                            j.job.qaddr[47:0], env.list_bytes(j)))
        return j.merge_bursts[i].cycle;
    return -1;
  endfunction

  function automatic int partial_reads_returned(aw_tb_job j);
    int count = 0;
    foreach (j.merge_bursts[i])
      if (j.merge_ends[i] >= 0 &&
          !env.inside_range(j.merge_bursts[i].addr, 64 * j.merge_bursts[i].beats,
                            j.job.qaddr[47:0], env.list_bytes(j)))
        count++;
    return count;
  endfunction

  // Reads of partials after the failing one, which the block may make
  function automatic int reads_after(aw_tb_job j, int failing);
    int count = 0;
    foreach (j.merge_bursts[i])
      for (int e = failing + 1; e < j.entries.size(); e++)
        if (env.inside_range(j.merge_bursts[i].addr, 64 * j.merge_bursts[i].beats, j.entries[e],
                             4160)) begin
          count++;
          break;
        end
    return count;
  endfunction

  // The model must mark the merge out of the range of the accuracy bound, or not
  function automatic void expect_range(aw_tb_job j, bit outside);
    if (!j.predicted) env.error($sformatf("%s was never predicted", j.name));
    else if (j.exp.merge_out_of_range != outside)
      env.error($sformatf("%s: predicted %s the range of the merge bound, built %s it", j.name,
                          j.exp.merge_out_of_range ? "outside" : "inside",
                          outside ? "outside" : "inside"));
  endfunction

  // Result bursts of one merge at the write address channel
  bit [47:0] merge_watch_out = '1;
  int        merge_watch_bursts;

  always @(posedge clk)
    if (m_axi_awvalid && m_axi_awready && m_axi_awaddr >= merge_watch_out &&
        m_axi_awaddr < merge_watch_out + 4160)
      merge_watch_bursts <= merge_watch_bursts + 1;

  // ---------------------------------------------------------------------------
  // merge_basic
  // ---------------------------------------------------------------------------

  // A merge of two partials and a one-page attention job are rung at
  // offsets that a search narrows to the one cycle at which the order of
  // their records flips. Completion entries are reserved in the order in
  // which the jobs end, so at the flip the two end within a cycle or two.
  typedef struct {
    longint offset;
    bit     merge_first;
  } end_pair_t;

  task automatic end_pair(int offset, string name, output end_pair_t result);
    aw_tb_job a = window_job(64, 0, 1'b0, $sformatf("%s_attention", name));
    aw_tb_job m = merge_of(2, $sformatf("%s_merge", name));
    if (offset >= 0) begin
      submit_one(a);
      repeat (offset) @(posedge clk);
      submit_one(m);
    end else begin
      submit_one(m);
      repeat (-offset) @(posedge clk);
      submit_one(a);
    end
    wait_idle();
    result.offset = m.doorbell_cycle - a.doorbell_cycle;
    result.merge_first = m.record_cycle < a.record_cycle;
  endtask

  localparam int END_SEARCH_SPAN = 256;

  task automatic merge_end_search();
    aw_tb_job  a;
    aw_tb_job  m;
    end_pair_t low;
    end_pair_t high;
    end_pair_t probe;
    int        low_offset;
    int        high_offset;
    int        aim;
    int        steps = 0;
    tb_mem_cfg.set_measure();
    u_axil.delay_max = 0;

    a = window_job(64, 0, 1'b0, "end_attention_alone");
    submit_one(a);
    wait_idle();
    m = merge_of(2, "end_merge_alone");
    submit_one(m);
    wait_idle();
    aim = int'((a.end_cycle - a.doorbell_cycle) - (m.end_cycle - m.doorbell_cycle));
    low_offset = aim - END_SEARCH_SPAN;
    high_offset = aim + END_SEARCH_SPAN;
    end_pair(low_offset, "end_low", low);
    end_pair(high_offset, "end_high", high);
    if (low.merge_first == high.merge_first) begin
      env.error($sformatf("record order of merge and attention job the same at offsets %0d and %0d",
                          low.offset, high.offset));
      u_axil.delay_max = 3;
      return;
    end
    while (high_offset - low_offset > 1) begin
      int mid = (low_offset + high_offset) / 2;
      end_pair(mid, $sformatf("end_step_%0d", steps++), probe);
      if (probe.merge_first == low.merge_first) begin
        low = probe;
        low_offset = mid;
      end else begin
        high = probe;
        high_offset = mid;
      end
    end
    u_axil.delay_max = 3;
    $display("MERGE_END_ORDER alone %0d and %0d cycles, records flip between doorbell offsets %0d (%s first) and %0d (%s first)",
             a.end_cycle - a.doorbell_cycle, m.end_cycle - m.doorbell_cycle, low.offset,
             low.merge_first ? "merge" : "attention", high.offset,
             high.merge_first ? "merge" : "attention");
    if (high.offset - low.offset > 2 || high.offset < low.offset)
      env.error($sformatf("record order flip not found within two cycles (offsets %0d and %0d)",
                          low.offset, high.offset));
    else env.cov.sample_merge_event(aw_tb_cov::MERGE_WINDOW);
  endtask

  task automatic test_merge_basic();
    int        ks[3] = '{1, 2, 16};
    aw_tb_job  j;
    aw_tb_job  batch[$];
    bit [47:0] parts[$];
    tb_mem_cfg.set_random(100, 400, 20);

    foreach (ks[i]) begin
      j = merge_of(ks[i], $sformatf("merge_k%0d", ks[i]));
      submit_one(j);
      wait_idle();
      expect_outcome(j, AW_ST_OK, ks[i]);
    end

    // Fields a merge does not use hold values that fail an attention job's
    // checks, the entries past K would fail the list check, and one partial
    // is listed twice
    for (int e = 0; e < 3; e++) parts.push_back(env.make_partial());
    parts.push_back(parts[1]);
    j = env.make_merge(parts, "merge_unused_fields", null, 0, 1'b1);
    j.job.scale = 32'h7FC0_0001;
    j.job.btaddr = 64'hFFFF_0000_0000_0004;
    j.job.scaddr = 64'h8000_0000_0000_0009;
    j.job.maskaddr = 64'h0001_0000_0000_0040;
    j.job.apaddr = 64'hFFFF_FFFF_FFFF_FFFF;
    submit_one(j, 1'b1);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 4);

    // Results written over the merge's own first partial, then over its list
    parts.delete();
    for (int e = 0; e < 3; e++) parts.push_back(env.make_partial());
    j = env.make_merge(parts, "merge_over_partial");
    j.job.outaddr = 64'(parts[0]);
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 3);
    parts.delete();
    for (int e = 0; e < 9; e++) parts.push_back(env.make_partial());
    j = env.make_merge(parts, "merge_over_list");
    j.job.outaddr = j.job.qaddr;
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 9);

    // Merges of both rings queued together, beside attention jobs
    batch.delete();
    for (int i = 0; i < 3; i++) batch.push_back(merge_of($urandom_range(1, 8), $sformatf("queued_%0d", i)));
    submit(batch, 1'b0);
    submit_one(merge_of(3, "queued_urgent"), 1'b1);
    batch.delete();
    for (int i = 0; i < 2; i++) batch.push_back(window_job(2 * 64, 1, 1'b0, $sformatf("beside_%0d", i)));
    submit(batch, 1'b0);
    wait_idle();

    merge_end_search();
  endtask

  // ---------------------------------------------------------------------------
  // merge_latency
  // ---------------------------------------------------------------------------

  task automatic test_merge_latency();
    int ks[4] = '{1, 2, 16, 64};
    tb_mem_cfg.set_measure();
    foreach (ks[i])
      for (int layout = 0; layout < 2; layout++) begin
        bit     [47:0] parts[$];
        aw_tb_job      j;
        longint        cycles;
        longint        budget = 80 * ks[i] + 1500;
        for (int e = 0; e < ks[i]; e++)
          parts.push_back(env.make_partial(2.0, -4.0, 8.0, layout ? straddle_offset(e) : 0));
        j = env.make_merge(parts, $sformatf("latency_k%0d_%s", ks[i], layout ? "straddling" : "aligned"));
        submit_one(j);
        wait_idle();
        expect_outcome(j, AW_ST_OK, ks[i]);
        cycles = j.record_cycle - j.doorbell_cycle;
        $display("MERGE_LATENCY K=%0d layout=%s cycles=%0d budget=%0d", ks[i],
                 layout ? "straddling" : "aligned", cycles, budget);
        if (cycles > budget)
          env.error($sformatf("merge of %0d partials took %0d cycles, above the budget of %0d",
                              ks[i], cycles, budget));
      end
  endtask

  // ---------------------------------------------------------------------------
  // merge_special_values
  // ---------------------------------------------------------------------------

  // Rows of the first merge, K = 4:
  //   0  partial 1 negative infinity, its results NaN and infinities
  //   1  every partial negative infinity
  //   2  a NaN L, 14 a negative NaN with a payload
  //   3  an infinite L, 4 a finite L whose y overflows
  //   5  a finite L whose y overflows to negative infinity
  //   6  NaN results in partials with finite y
  //   7  infinite results of either sign, alone and meeting
  //   8 to 11  an infinite result of partial 0, then partial 1 with y of
  //      125.9, 126.00005, 127 and 128, so alpha is 2^-125.9 or +0
  //   12, 13  partial 0 at 126.00005 and 125.9, then the infinite result
  //      in partial 1, so w is +0 or 2^-125.9
  //   15  ordinary
  localparam real DR30_Y[4] = '{125.9, 126.00005, 127.0, 128.0};

  task automatic test_merge_special_values();
    bit [47:0] parts[$];
    aw_tb_job  j;
    tb_mem_cfg.set_random(100, 400, 20);
    for (int e = 0; e < 4; e++) parts.push_back(env.make_partial(2.0, -2.0, 2.0));

    env.set_partial_lse(parts[1], 0, FP32_NEG_INF);
    tb_mem.write16(parts[1] + 2 * 3, BF16_NAN);
    tb_mem.write16(parts[1] + 2 * 4, BF16_POS_INF);
    tb_mem.write16(parts[1] + 2 * 5, BF16_NEG_INF);
    foreach (parts[e]) begin
      env.set_partial_lse(parts[e], 1, FP32_NEG_INF);
      tb_mem.write16(parts[e] + 256 + 2 * e, BF16_NAN);
    end
    env.set_partial_lse(parts[2], 2, 32'h7FC0_0000);
    env.set_partial_lse(parts[3], 14, 32'hFFC1_2345);
    env.set_partial_lse(parts[0], 3, FP32_POS_INF);
    env.set_partial_lse(parts[3], 4, 32'h7F7F_0000);
    env.set_partial_lse(parts[1], 5, 32'hFF7F_0000);
    tb_mem.write16(parts[0] + 256 * 6 + 2 * 5, BF16_NAN);
    tb_mem.write16(parts[3] + 256 * 6 + 2 * 70, 16'hFFC3);
    tb_mem.write16(parts[1] + 256 * 7 + 2 * 9, BF16_POS_INF);
    tb_mem.write16(parts[2] + 256 * 7 + 2 * 10, BF16_NEG_INF);
    tb_mem.write16(parts[0] + 256 * 7 + 2 * 11, BF16_POS_INF);
    tb_mem.write16(parts[2] + 256 * 7 + 2 * 11, BF16_POS_INF);
    tb_mem.write16(parts[0] + 256 * 7 + 2 * 12, BF16_POS_INF);
    tb_mem.write16(parts[1] + 256 * 7 + 2 * 12, BF16_NEG_INF);
    for (int c = 0; c < 6; c++) begin
      int        row = 8 + c;
      bit        late = c < 4;
      bit [31:0] high = lse_for_y(DR30_Y[c < 4 ? c : 5 - c]);
      env.set_partial_lse(parts[0], row, late ? 32'h0 : high);
      env.set_partial_lse(parts[1], row, late ? high : 32'h0);
      env.set_partial_lse(parts[2], row, FP32_NEG_INF);
      env.set_partial_lse(parts[3], row, FP32_NEG_INF);
      tb_mem.write16(parts[late ? 0 : 1] + 256 * row, BF16_POS_INF);
      tb_mem.write16(parts[late ? 0 : 1] + 256 * row + 2, BF16_NEG_INF);
    end
    j = env.make_merge(parts, "special_rows");
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 4);
    if (j.predicted) begin
      bit want_nan[6] = '{0, 1, 1, 1, 1, 0};
      for (int c = 0; c < 6; c++)
        if (j.exp.result_nan[8+c][0] != want_nan[c] || (!want_nan[c] && j.exp.result_inf[8+c][0] != 1))
          env.error($sformatf("special_rows row %0d: the model gives NaN %0d Inf %0d, built for %s",
                              8 + c, j.exp.result_nan[8+c][0], j.exp.result_inf[8+c][0],
                              want_nan[c] ? "0x7FC0" : "0x7F80"));
    end

    // Every partial negative infinity in every row, after a merge that left
    // large accumulators, then a first partial of negative infinity
    parts.delete();
    for (int e = 0; e < 3; e++) begin
      parts.push_back(env.make_partial(2.0, 0.0, 0.0));
      for (int r = 0; r < 16; r++) env.set_partial_lse(parts[e], r, FP32_NEG_INF);
    end
    j = env.make_merge(parts, "all_negative_infinity");
    submit_one(j);
    wait_idle();
    parts.delete();
    parts.push_back(env.make_partial(100.0, 20.0, 40.0));
    parts.push_back(env.make_partial(100.0, 20.0, 40.0));
    submit_one(env.make_merge(parts, "large_rows"));
    wait_idle();
    parts.delete();
    parts.push_back(env.make_partial(2.0, 0.0, 0.0));
    for (int r = 0; r < 16; r++) env.set_partial_lse(parts[0], r, FP32_NEG_INF);
    parts.push_back(env.make_partial(2.0, -2.0, 2.0));
    submit_one(env.make_merge(parts, "first_partial_skipped"));
    wait_idle();

    // K = 1 with NaN and infinite log-sum-exps in alternate rows
    parts.delete();
    parts.push_back(env.make_partial());
    for (int r = 0; r < 16; r += 2) env.set_partial_lse(parts[0], r, r % 4 ? FP32_POS_INF : 32'hFFFF_FFFF);
    submit_one(env.make_merge(parts, "single_special"), 1'b1);
    wait_idle();
  endtask

  // ---------------------------------------------------------------------------
  // merge_range_edges
  // ---------------------------------------------------------------------------

  // Outside the range: an overflowing sum of two 0x7F7F results, and weights
  // 90 apart so the smaller flushes to zero. Inside: log-sum-exps 87 apart
  // with results of at least 1 in the lowest partial, results of 2^-100 in
  // row 2, and at K = 64 results of 2^121, the largest the condition allows.
  task automatic test_merge_range_edges();
    bit [47:0] parts[$];
    aw_tb_job  overflow;
    aw_tb_job  underflow;
    aw_tb_job  spread;
    aw_tb_job  largest;
    tb_mem_cfg.set_random(100, 400, 20);

    for (int e = 0; e < 2; e++) begin
      parts.push_back(env.make_partial(2.0, 0.0, 0.0));
      tb_mem.write16(parts[e], 16'h7F7F);
    end
    overflow = env.make_merge(parts, "range_overflow");
    submit_one(overflow);
    wait_idle();
    expect_range(overflow, 1'b1);

    parts.delete();
    parts.push_back(env.make_partial(2.0, 0.0, 0.0));
    parts.push_back(env.make_partial(2.0, -90.0, -90.0));
    env.set_partial_row(parts[0], 1, 16'h0000);
    env.set_partial_row(parts[1], 1, 16'h4480);
    underflow = env.make_merge(parts, "range_underflow");
    submit_one(underflow);
    wait_idle();
    expect_range(underflow, 1'b1);

    parts.delete();
    parts.push_back(env.make_partial(2.0, 0.0, 0.0));
    parts.push_back(env.make_partial(2.0, -87.0, -87.0));
    parts.push_back(env.make_partial(2.0, -43.0, -1.0));
    partial_results(parts[1], 0, 3);
    env.set_partial_row(parts[0], 2, 16'h0D80);
    env.set_partial_row(parts[2], 2, 16'h0D80);
    env.set_partial_lse(parts[2], 2, 32'h0);
    spread = env.make_merge(parts, "range_spread_87");
    submit_one(spread);
    wait_idle();
    expect_range(spread, 1'b0);

    parts.delete();
    for (int e = 0; e < 64; e++) begin
      bit [511:0] line;
      parts.push_back(env.make_partial(2.0, 1.0, 1.0));
      for (int k = 0; k < 32; k++) line[16*k+:16] = (k + e) % 3 == 0 ? 16'hFC00 : 16'h7C00;
      for (int r = 0; r < 16; r += 3)
        for (int l = 0; l < 4; l++) tb_mem.write_line(parts[e] + 256 * r + 64 * l, line, '1);
    end
    largest = env.make_merge(parts, "range_largest_results");
    submit_one(largest);
    wait_idle();
    expect_range(largest, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // merge_straddle
  // ---------------------------------------------------------------------------

  // Partials at every class of split, n mod 16 = 0 included, and lists of
  // one, two and eight lines that cross a 4 KiB boundary
  localparam int STRADDLE_LINES[16] = '{1, 15, 16, 17, 31, 32, 33, 47, 48, 49, 63, 0, 2, 62, 40, 8};

  task automatic test_merge_straddle();
    bit [47:0] parts[$];
    aw_tb_job  j;
    tb_mem_cfg.set_random(100, 400, 20);

    foreach (STRADDLE_LINES[e]) parts.push_back(env.make_partial(2.0, -4.0, 8.0, 64 * STRADDLE_LINES[e]));
    j = env.make_merge(parts, "straddle_k16", null, 4096 - 64);
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 16);

    parts.delete();
    for (int e = 0; e < 64; e++)
      parts.push_back(env.make_partial(2.0, -4.0, 8.0, 64 * $urandom_range(0, 63)));
    j = env.make_merge(parts, "straddle_k64", null, 4096 - 3 * 64);
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 64);

    parts.delete();
    for (int e = 0; e < 9; e++) parts.push_back(env.make_partial(2.0, -4.0, 8.0, straddle_offset(e)));
    j = env.make_merge(parts, "straddle_k9", null, 4096 - 64);
    submit_one(j, 1'b1);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 9);

    parts.delete();
    parts.push_back(env.make_partial(2.0, -4.0, 8.0, 4096 - 64));
    j = env.make_merge(parts, "straddle_k1", null, 4096 - 64);
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 1);
  endtask

  // ---------------------------------------------------------------------------
  // merge_bad_desc
  // ---------------------------------------------------------------------------

  function automatic aw_tb_job bad_merge(int check, string name);
    aw_tb_job j = merge_of(check == 9 ? 0 : 3, name);
    j.bad_fields = 1'b1;
    return j;
  endfunction

  function automatic void expect_check(aw_tb_job j, int check);
    expect_outcome(j, AW_ST_BADDESC, 0);
    if (j.predicted && j.exp.desc_check != check)
      env.error($sformatf("%s fails descriptor check %0d, built for %0d", j.name,
                          j.exp.desc_check, check));
  endfunction

  task automatic test_merge_bad_desc();
    aw_tb_job  bad[$];
    aw_tb_job  j;
    int        checks[$];
    bit [47:0] parts[$];
    tb_mem_cfg.set_random(100, 400, 20);

    // Checks 9 to 13 on both rings
    bad.push_back(bad_merge(9, "k_zero"));
    checks.push_back(9);
    j = merge_of(1, "k_65");
    j.job.len = 65;
    j.bad_fields = 1'b1;
    bad.push_back(j);
    checks.push_back(9);
    j = merge_of(1, "k_1000");
    j.job.len = 1000;
    j.bad_fields = 1'b1;
    bad.push_back(j);
    checks.push_back(9);
    j = bad_merge(10, "append_set");
    j.job.append = 1'b1;
    bad.push_back(j);
    checks.push_back(10);
    j = bad_merge(10, "tree_set");
    j.job.tree = 1'b1;
    bad.push_back(j);
    checks.push_back(10);
    j = bad_merge(11, "head_beyond");
    j.job.head = 8'(KV_HEADS);
    bad.push_back(j);
    checks.push_back(11);
    j = bad_merge(11, "head_255");
    j.job.head = 8'd255;
    bad.push_back(j);
    checks.push_back(11);
    j = bad_merge(12, "list_high_bit");
    j.job.qaddr[50] = 1'b1;
    bad.push_back(j);
    checks.push_back(12);
    j = bad_merge(12, "list_unaligned");
    j.job.qaddr += 64'd8;
    bad.push_back(j);
    checks.push_back(12);
    j = bad_merge(13, "out_high_bit");
    j.job.outaddr[63] = 1'b1;
    bad.push_back(j);
    checks.push_back(13);
    j = bad_merge(13, "out_unaligned");
    j.job.outaddr += 64'd32;
    bad.push_back(j);
    checks.push_back(13);
    foreach (bad[i]) begin
      submit_one(bad[i], i % 2);
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
    wait_idle();
    foreach (bad[i]) expect_check(bad[i], checks[i]);

    // Bad entries in the last list line, in lists that cross 4 KiB, in the
    // first line, and a bad entry beside a list read error
    bad.delete();
    j = merge_of(9, "entry_8_unaligned");
    j.entries[8] += 48'd8;
    env.write_list(j);
    bad.push_back(j);
    for (int e = 0; e < 9; e++) parts.push_back(env.make_partial());
    parts[8] += 48'd16;
    bad.push_back(env.make_merge(parts, "entry_8_crossing", null, 4096 - 64));
    parts.delete();
    for (int e = 0; e < 64; e++) parts.push_back(env.make_partial());
    bad.push_back(env.make_merge(parts, "entry_63_crossing", null, 4096 - 128));
    tb_mem.write64(bad[2].job.qaddr[47:0] + 8 * 63, {16'h0001, parts[63]});
    j = merge_of(5, "entry_0_high_bits");
    tb_mem.write64(j.job.qaddr[47:0], {16'h8000, j.entries[0]});
    bad.push_back(j);
    j = merge_of(16, "list_error_beside_entry");
    tb_mem.write64(j.job.qaddr[47:0] + 8 * 2, {16'h0000, j.entries[2] + 48'd4});
    read_error(j.job.qaddr[47:0] + 64);
    bad.push_back(j);
    foreach (bad[i]) submit_one(bad[i], i == 3);
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      expect_outcome(bad[i], AW_ST_BADDESC, 0);
      expect_fail_op(bad[i], AW_OP_LIST_CHECK);
    end
    expect_outcome(bad[4], AW_ST_BUSERR, 0);
    expect_fail_op(bad[4], AW_OP_LIST_READ);

    // An ok merge after them all
    j = merge_of(4, "after_bad");
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 4);
  endtask

  // ---------------------------------------------------------------------------
  // merge_errors
  // ---------------------------------------------------------------------------

  typedef enum int {
    MERGE_NONE,
    MERGE_LIST_READ,
    MERGE_LIST_CHECK,
    MERGE_LSE_READ,
    MERGE_RESULT_READ,
    MERGE_RESULT_WRITE,
    MERGE_DESC_CHECK
  } merge_fault_e;

  // Builds the fault into a merge and returns the partial it hits, or -1
  function automatic int merge_inject(aw_tb_job j, merge_fault_e fault);
    int k = j.entries.size();
    int e = $urandom_range(0, k - 1);
    case (fault)
      MERGE_LIST_READ: read_error(j.job.qaddr[47:0] + 64 * $urandom_range(0, (k - 1) / 8));
      MERGE_LIST_CHECK: begin
        tb_mem.write64(j.job.qaddr[47:0] + 8 * e,
                       $urandom_range(0, 1) ? {16'h0100, j.entries[e]} : 64'(j.entries[e] + 8));
        return -1;
      end
      MERGE_LSE_READ: read_error(j.entries[e] + 4096);
      MERGE_RESULT_READ: read_error(partial_line(j.entries[e], $urandom_range(0, 63)));
      MERGE_RESULT_WRITE: tb_mem.wr_err[(j.job.outaddr[47:0]>>6)+$urandom_range(0, 64)] = 1'b1;
      MERGE_DESC_CHECK: begin
        case ($urandom_range(0, 4))
          0: j.job.len = $urandom_range(0, 1) ? 0 : $urandom_range(65, 127);
          1: j.job.tree = 1'b1;
          2: j.job.head = 8'($urandom_range(KV_HEADS, 255));
          3: j.job.qaddr += 64'(8 * $urandom_range(1, 7));
          default: j.job.outaddr[48+$urandom_range(0, 15)] = 1'b1;
        endcase
        j.bad_fields = 1'b1;
      end
      default: ;
    endcase
    return fault inside {MERGE_LSE_READ, MERGE_RESULT_READ} ? e : -1;
  endfunction

  function automatic int merge_op(merge_fault_e fault);
    case (fault)
      MERGE_LIST_READ: return AW_OP_LIST_READ;
      MERGE_LIST_CHECK: return AW_OP_LIST_CHECK;
      MERGE_LSE_READ: return AW_OP_LSE_READ;
      MERGE_RESULT_READ: return AW_OP_PARTIAL_READ;
      MERGE_RESULT_WRITE: return AW_OP_RESULT_WRITE;
      MERGE_DESC_CHECK: return AW_OP_DESC_CHECK;
      default: return AW_OP_NONE;
    endcase
  endfunction

  // Each class on each latency range, a second read error now and then
  // before or after the first, and an ok merge in every batch
  task automatic test_merge_errors();
    int       ranges[3][3] = '{'{100, 100, 0}, '{100, 400, 20}, '{300, 400, 40}};
    int       seen[merge_fault_e];
    aw_tb_job all[$];
    merge_fault_e faults[$];
    for (int phase = 0; phase < 3; phase++) begin
      aw_tb_job batch[$];
      tb_mem_cfg.set_random(ranges[phase][0], ranges[phase][1], ranges[phase][2]);
      for (int f = MERGE_NONE; f <= MERGE_RESULT_WRITE; f++) begin
        merge_fault_e fault = merge_fault_e'(f);
        aw_tb_job     j = merge_of($urandom_range(0, 3) == 0 ? $urandom_range(17, 40) : $urandom_range(1, 16),
                                   $sformatf("errors_%0d_%s", phase, fault.name()));
        void'(merge_inject(j, fault));
        if (fault != MERGE_NONE && $urandom_range(0, 2) == 0)
          void'(merge_inject(j, $urandom_range(0, 1) ? MERGE_LSE_READ : MERGE_RESULT_READ));
        batch.push_back(j);
        all.push_back(j);
        faults.push_back(fault);
      end
      batch.shuffle();
      submit(batch[0:2], 1'b0);
      submit(batch[3:3], 1'b1);
      submit(batch[4:5], 1'b0);
      wait_idle();
    end
    foreach (all[i])
      if (all[i].predicted && all[i].exp.fail_op != merge_op(faults[i]) &&
          !(faults[i] != MERGE_NONE && all[i].exp.fail_op inside {AW_OP_LSE_READ, AW_OP_PARTIAL_READ}))
        env.error($sformatf("%s fails at operation %0d, built for %0d", all[i].name,
                            all[i].exp.fail_op, merge_op(faults[i])));
  endtask

  // ---------------------------------------------------------------------------
  // merge_error_reads
  // ---------------------------------------------------------------------------

  // Partial 0's log-sum-exp line fails after 400 cycles while every other
  // read takes 100, so the block issues reads of later partials before it
  // knows of the error. Then a slow failing list line, a failing result
  // line, and failures at random partials on a 100 to 400-cycle memory.
  task automatic test_merge_error_reads();
    aw_tb_job  j;
    aw_tb_job  batch[$];
    int        failing[$];
    bit [47:0] line;

    tb_mem_cfg.set_random(100, 100, 0);
    j = merge_of(8, "lse_0_slow_error");
    line = j.entries[0] + 4096;
    read_error(line);
    tb_line_delay[line>>6] = 300;
    submit_one(j);
    wait_idle();
    tb_line_delay.delete(line >> 6);
    expect_outcome(j, AW_ST_BUSERR, 0);
    $display("MERGE_LATER_READS %s failing=0 later_reads=%0d", j.name, reads_after(j, 0));

    j = merge_of(24, "list_line_slow_error");
    line = j.job.qaddr[47:0] + 64;
    read_error(line);
    tb_line_delay[line>>6] = 300;
    submit_one(j);
    wait_idle();
    tb_line_delay.delete(line >> 6);
    expect_outcome(j, AW_ST_BUSERR, 0);
    expect_fail_op(j, AW_OP_LIST_READ);

    tb_mem_cfg.set_random(100, 400, 20);
    j = merge_of(8, "result_2_error");
    read_error(partial_line(j.entries[2], 40));
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_BUSERR, 2);
    expect_fail_op(j, AW_OP_PARTIAL_READ);
    $display("MERGE_LATER_READS %s failing=2 later_reads=%0d", j.name, reads_after(j, 2));

    for (int i = 0; i < 6; i++) begin
      j = merge_of(16, $sformatf("random_error_%0d", i));
      failing.push_back(merge_inject(j, i % 2 ? MERGE_LSE_READ : MERGE_RESULT_READ));
      batch.push_back(j);
    end
    submit(batch, 1'b0);
    wait_idle();
    foreach (batch[i]) begin
      expect_outcome(batch[i], AW_ST_BUSERR, failing[i]);
      $display("MERGE_LATER_READS %s failing=%0d later_reads=%0d", batch[i].name, failing[i],
               reads_after(batch[i], failing[i]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // merge_error_order
  // ---------------------------------------------------------------------------

  // Partial 3's log-sum-exp line fails at 100 cycles and the last result
  // line of partial 1 at 400, so the later-found error ranks first and
  // PAGES is 1. Then the same on two more latency ranges, and random pairs
  // of failing partials whose lower one fails last.
  task automatic test_merge_error_order();
    int       ranges[3][3] = '{'{100, 100, 0}, '{100, 400, 20}, '{300, 400, 40}};
    for (int phase = 0; phase < 3; phase++) begin
      aw_tb_job  j;
      aw_tb_job  batch[$];
      int        lower[$];
      bit [47:0] late;
      tb_mem_cfg.set_random(ranges[phase][0], ranges[phase][1], ranges[phase][2]);
      j = merge_of(4, $sformatf("order_%0d", phase));
      read_error(j.entries[3] + 4096);
      late = partial_line(j.entries[1], 63);
      read_error(late);
      tb_line_delay[late>>6] = 400 - ranges[phase][0];
      submit_one(j);
      wait_idle();
      tb_line_delay.delete(late >> 6);
      expect_outcome(j, AW_ST_BUSERR, 1);

      for (int i = 0; i < 3; i++) begin
        int k = $urandom_range(4, 12);
        int a = $urandom_range(0, k - 2);
        int b = $urandom_range(a + 1, a + 3 < k - 1 ? a + 3 : k - 1);
        j = merge_of(k, $sformatf("order_%0d_pair_%0d", phase, i));
        read_error($urandom_range(0, 1) ? j.entries[b] + 4096 : partial_line(j.entries[b], 0));
        late = partial_line(j.entries[a], $urandom_range(48, 63));
        read_error(late);
        tb_line_delay[late>>6] = 500;
        batch.push_back(j);
        lower.push_back(a);
      end
      submit(batch, 1'b0);
      wait_idle();
      tb_line_delay.delete();
      foreach (batch[i]) expect_outcome(batch[i], AW_ST_BUSERR, lower[i]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // merge_fail_then_merge
  // ---------------------------------------------------------------------------

  // A merge whose rows sit near 4.3 (L of 3) fails on partial 2's
  // log-sum-exp line, found at a swept delay while partial 1's rows run.
  // An ok merge of one partial with L of 0 is queued right behind it and
  // must not see the failed merge's row state.
  localparam int FAIL_DELAYS[9] = '{0, 8, 16, 24, 32, 48, 64, 96, 160};

  task automatic test_merge_fail_then_merge();
    for (int round = 0; round < 13; round++) begin
      aw_tb_job  failed;
      aw_tb_job  next;
      aw_tb_job  batch[$];
      bit [47:0] line;
      if (round < 9) tb_mem_cfg.set_random(100, 100, 0);
      else tb_mem_cfg.set_random(100, 400, 20);
      failed = merge_of(4, $sformatf("failing_%0d", round), 0, 4.0, 3.0, 3.0);
      line = failed.entries[2] + 4096;
      read_error(line);
      tb_line_delay[line>>6] = round < 9 ? FAIL_DELAYS[round] : $urandom_range(0, 200);
      next = merge_of(1, $sformatf("behind_failed_%0d", round), 0, 2.0, 0.0, 0.0);
      batch = '{failed, next};
      submit(batch, 1'b0);
      wait_idle();
      tb_line_delay.delete(line >> 6);
      expect_outcome(failed, AW_ST_BUSERR, 2);
      expect_outcome(next, AW_ST_OK, 1);
    end
  endtask

  // ---------------------------------------------------------------------------
  // merge_parked
  // ---------------------------------------------------------------------------

  // An append job held in flight, a reader and a merge of the same pair
  // parked behind it, and an urgent append job of the pair parked behind all
  // three, in the fourth context. The merge reads nothing until the append
  // job's record is posted, and the urgent job nothing until the merge's.
  task automatic test_merge_parked();
    int unsigned len = 3 * 64 - 10;
    aw_tb_job    head = window_job(len, 2, 1'b1, "parked_head_append");
    aw_tb_job    reader = env.make_job(head.seq, len, 1'b0, env.window_mask(1), 1'b0,
                                       "parked_reader");
    aw_tb_job    merge = merge_of(6, "parked_merge", 0, 2.0, -4.0, 8.0, head.seq);
    aw_tb_job    next = env.make_job(head.seq, len + 1, 1'b1, env.window_mask(2), 1'b0,
                                     "parked_append_after_merge");
    aw_tb_job    batch[$] = '{reader, merge};
    aw_line_t    held = env.page_addr(head.seq, 0) >> 6;
    bit   [31:0] status;
    int          parked = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    tb_line_delay[held] = 3000;

    submit_one(head);
    while (head.first_kv_cycle < 0 && !head.done) begin
      @(posedge clk);
      env.drain_log();
    end
    submit(batch, 1'b0);
    while ((reader.accept_cycle < 0 || merge.accept_cycle < 0) && !head.done) begin
      @(posedge clk);
      env.drain_log();
    end
    submit_one(next, 1'b1);
    while (parked < 3 && !head.done) begin
      u_axil.read32(AW_REG_STATUS, status);
      env.cov.sample_occupancy(status);
      parked = $countones(status[11:8]);
      if (parked < 3) repeat (50) @(posedge clk);
    end
    env.drain_log();
    $display("merge_parked: STATUS %h at cycle %0d, %0d parked, head job %0s", status, tb_cycle,
             parked, head.done ? "finished" : "in flight");
    if (parked < 3 || head.done)
      env.error($sformatf("%0d contexts parked while the head job was in flight, expected 3",
                          parked));
    if (merge.merge_bursts.size() != 0) env.error("the parked merge read its list");
    tb_line_delay.delete(held);

    wait_idle();
    expect_outcome(head, AW_ST_OK, 3);
    expect_outcome(merge, AW_ST_OK, 6);
    if (!merge.was_parked || !next.was_parked)
      env.error("a job rung behind the head job was predicted as not parked");
    if (merge.merge_bursts.size() == 0 || merge.merge_bursts[0].cycle <= head.record_cycle)
      env.error($sformatf("parked merge read at cycle %0d, the head record was posted at %0d",
                          merge.merge_bursts.size() ? merge.merge_bursts[0].cycle : -1,
                          head.record_cycle));
    if (next.mask_bursts.size() == 0 || next.mask_bursts[0].cycle <= merge.record_cycle)
      env.error($sformatf("append job behind the merge read its mask at cycle %0d, the merge record was posted at %0d",
                          next.mask_bursts.size() ? next.mask_bursts[0].cycle : -1,
                          merge.record_cycle));
  endtask

  // ---------------------------------------------------------------------------
  // merge_urgent_wait
  // ---------------------------------------------------------------------------

  // An urgent merge rung while a bulk merge of 64 partials reads, first
  // beside two bulk attention jobs, then alone with it, when the wait and
  // the completion have bounds. Last, an urgent and a bulk merge queued
  // behind a running one: the urgent merge goes first.
  task automatic urgent_behind_bulk(string phase, bit attention, int k, int bulk_k);
    aw_tb_job bulk = merge_of(bulk_k, $sformatf("wait_bulk_%s", phase));
    aw_tb_job urgent = merge_of(k, $sformatf("wait_urgent_%s", phase));
    aw_tb_job beside[$];
    longint   wait_cycles;
    longint   total;
    longint   wait_bound = 80 * bulk_k + 1500;
    longint   total_bound = 80 * (k + bulk_k) + 3000;
    if (attention) begin
      for (int i = 0; i < 2; i++) beside.push_back(window_job(8 * 64, 7, 1'b0, $sformatf("wait_beside_%0d", i)));
      submit(beside, 1'b0);
    end
    submit_one(bulk);
    while (first_partial_read(bulk) < 0 && !bulk.done) begin
      @(posedge clk);
      env.drain_log();
    end
    repeat (200) @(posedge clk);
    submit_one(urgent, 1'b1);
    wait_idle();
    if (urgent.merge_bursts.size() == 0 || bulk.merge_bursts.size() == 0) begin
      env.error($sformatf("%s: merge reads not seen", phase));
      return;
    end
    wait_cycles = urgent.merge_bursts[0].cycle - urgent.doorbell_cycle;
    total = urgent.record_cycle - urgent.doorbell_cycle;
    $display("MERGE_URGENT_WAIT %s K=%0d K_b=%0d wait=%0d bound=%0d total=%0d bound=%0d", phase,
             k, bulk_k, wait_cycles, wait_bound, total, total_bound);
    if (urgent.merge_bursts[0].cycle <= env.last_merge_read(bulk))
      env.error($sformatf("%s: urgent merge read its list at %0d, before the bulk merge's last read at %0d",
                          phase, urgent.merge_bursts[0].cycle, env.last_merge_read(bulk)));
    if (!attention && wait_cycles > wait_bound)
      env.error($sformatf("%s: urgent merge waited %0d cycles, above %0d", phase, wait_cycles,
                          wait_bound));
    if (!attention && total > total_bound)
      env.error($sformatf("%s: urgent merge took %0d cycles, above %0d", phase, total,
                          total_bound));
  endtask

  task automatic test_merge_urgent_wait();
    aw_tb_job running;
    aw_tb_job bulk;
    aw_tb_job urgent;
    tb_mem_cfg.set_measure();
    urgent_behind_bulk("beside_attention", 1'b1, 16, 64);
    urgent_behind_bulk("alone", 1'b0, 16, 64);

    running = merge_of(16, "order_running");
    bulk = merge_of(2, "order_bulk");
    urgent = merge_of(2, "order_urgent");
    submit_one(running);
    while (first_partial_read(running) < 0 && !running.done) begin
      @(posedge clk);
      env.drain_log();
    end
    submit_one(bulk);
    repeat (50) @(posedge clk);
    submit_one(urgent, 1'b1);
    wait_idle();
    if (urgent.merge_bursts.size() == 0 || bulk.merge_bursts.size() == 0 ||
        urgent.merge_bursts[0].cycle >= bulk.merge_bursts[0].cycle)
      env.error("the queued bulk merge read its list ahead of the urgent merge rung after it");
  endtask

  // ---------------------------------------------------------------------------
  // merge_urgent_start
  // ---------------------------------------------------------------------------

  // An urgent attention job rung while a bulk merge of 64 partials and two
  // bulk attention jobs stream must issue its first KV read within 1,000
  // cycles, and no bulk data burst may be chosen with a slot free in the
  // pause. Then the stated exception: an urgent merge waiting behind the
  // bulk merge holds the fourth context, and an urgent attention job rung
  // meanwhile waits for a context up to 80 K + 8,120 cycles.
  task automatic test_merge_urgent_start();
    aw_tb_job bulk[$];
    aw_tb_job merge;
    aw_tb_job urgent;
    longint   start = -1;
    int       held = 0;
    int       merge_bursts = 0;
    tb_mem_cfg.set_measure();

`ifndef AW_TB_GLS
    pause_watch = 1'b1;
`endif
    merge = merge_of(64, "start_bulk_merge");
    submit_one(merge);
    for (int i = 0; i < 2; i++) bulk.push_back(window_job(6 * 64, 5, 1'b0, $sformatf("start_bulk_%0d", i)));
    submit(bulk, 1'b0);
    foreach (bulk[i])
      while (bulk[i].first_kv_cycle < 0 && !bulk[i].done) begin
        repeat (20) @(posedge clk);
        env.drain_log();
      end
    while (first_partial_read(merge) < 0 && !merge.done) begin
      repeat (20) @(posedge clk);
      env.drain_log();
    end
    repeat (600) @(posedge clk);
    if (merge.done) env.error("the bulk merge ended before the urgent doorbell");
    urgent = env.make_job(env.new_seq(4), 4 * 64, 1'b0, env.window_mask(3), 1'b1,
                          "urgent_beside_merge");
    submit_one(urgent, 1'b1);
    while (urgent.first_kv_cycle < 0 && !urgent.done) begin
      @(posedge clk);
      env.drain_log();
    end
    if (urgent.first_kv_cycle < 0) env.error("urgent job finished without a KV read");
    else begin
      $display("URGENT_START beside_merge cycles=%0d budget=1000",
               urgent.first_kv_cycle - urgent.doorbell_cycle);
      if (urgent.first_kv_cycle - urgent.doorbell_cycle > 1000)
        env.error("urgent start beside a streaming bulk merge above 1000 cycles");
    end
    wait_idle();
`ifndef AW_TB_GLS
    pause_watch = 1'b0;
    foreach (pause_ars[i]) begin
      pause_ar_t ar = pause_ars[i];
      bit        data = tb_data_line.exists(ar.addr >> 6);
      if (start < 0 && urgent.accept_cycle >= 0 && ar.cycle > urgent.accept_cycle &&
          env.is_control_read(urgent, ar.addr, 64 * ar.beats))
        start = ar.cycle;
      if (start >= 0 && ar.cycle < urgent.first_kv_cycle && ar.slot_free &&
          (data || bulk_kv_read(bulk, ar))) begin
        held++;
        if (data) merge_bursts++;
      end
    end
    $display("URGENT_PAUSE beside_merge start=%0d first_kv=%0d bulk data bursts with a slot free %0d (%0d of the merge)",
             start, urgent.first_kv_cycle, held, merge_bursts);
    if (start < 0) env.error("urgent job's reads after its descriptor not seen");
    if (held != 0)
      env.error($sformatf("%0d bulk data bursts issued with a slot free in the urgent pause", held));
    pause_ars.delete();
`endif

    urgent_behind_urgent_merge("streaming", 1'b0);
    urgent_behind_urgent_merge("parked", 1'b1);
  endtask

  // The three bulk contexts are held by a bulk merge of 64 partials and two
  // attention jobs, streaming or parked behind the merge on its pair. An
  // urgent merge rung then waits behind the bulk merge in the fourth
  // context, and an urgent attention job rung 100 cycles later waits for a
  // context. With the attention jobs parked only the two merges run, and the
  // wait for a context has the bound of the interface.
  task automatic urgent_behind_urgent_merge(string phase, bit parked);
    aw_tb_seq s = env.new_seq(4);
    aw_tb_job merge = merge_of(64, $sformatf("%s_bulk_merge", phase), 0, 2.0, -4.0, 8.0, s);
    aw_tb_job beside[$];
    aw_tb_job waiting;
    aw_tb_job urgent;
    longint   accept;
    longint   bound = 80 * 16 + 8120;
    submit_one(merge);
    for (int i = 0; i < 2; i++)
      beside.push_back(parked ? env.make_job(s, 10 + i, 1'b1, env.window_mask(0), 1'b0,
                                             $sformatf("%s_append_%0d", phase, i)) :
                                window_job(8 * 64, 7, 1'b0, $sformatf("%s_bulk_%0d", phase, i)));
    submit(beside, 1'b0);
    while (first_partial_read(merge) < 0 && !merge.done) begin
      repeat (20) @(posedge clk);
      env.drain_log();
    end
    waiting = merge_of(16, $sformatf("%s_urgent_merge", phase));
    submit_one(waiting, 1'b1);
    repeat (100) @(posedge clk);
    urgent = env.make_job(env.new_seq(4), 2 * 64, 1'b0, env.window_mask(1), 1'b1,
                          $sformatf("%s_urgent_attention", phase));
    submit_one(urgent, 1'b1);
    wait_idle();
    accept = urgent.accept_cycle - urgent.doorbell_cycle;
    $display("URGENT_START exception %s: urgent merge in flight, descriptor read after %0d cycles, first KV after %0d, context bound %0d",
             phase, accept, urgent.first_kv_cycle - urgent.doorbell_cycle, bound);
    if (!parked) return;
    if (accept > bound)
      env.error($sformatf("urgent job waited %0d cycles for a context behind an urgent merge, above %0d",
                          accept, bound));
    foreach (beside[i])
      if (beside[i].mask_bursts.size() == 0 || beside[i].mask_bursts[0].cycle <= merge.record_cycle)
        env.error($sformatf("%s read its mask before the record of the merge on its pair",
                            beside[i].name));
  endtask

  // ---------------------------------------------------------------------------
  // reset_mid_merge
  // ---------------------------------------------------------------------------

  // Reset while a merge reads its partials, while it accumulates partial 30
  // of 64, and while its results are written. Its rows sit near 7 (L of 5).
  // Each reset is followed by an access in the first cycle after it and a
  // merge of one partial with L of 0, then an attention job.
  task automatic reset_after(string phase);
    bit [31:0] id_value;
    aw_tb_job  j;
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
    env.cov.sample_special(2);
    if (id_value !== AW_ID_RST)
      env.error($sformatf("ID reads %h in the first access after reset", id_value));
    expect_reg(AW_REG_INT_ENABLE, 32'h5, "INT_ENABLE written in the first cycle after reset");
    expect_reg(AW_REG_STATUS, 32'h0, "STATUS after reset");
    expect_reg(AW_REG_CRING_PROD, 32'h0, "CRING_PROD after reset");
    tb_line_delay.delete();
    init_block();
    service_on = 1'b1;
    j = merge_of(1, $sformatf("after_reset_%s", phase), 0, 2.0, 0.0, 0.0);
    submit_one(j);
    wait_idle();
    expect_outcome(j, AW_ST_OK, 1);
    j = window_job(2 * 64, 1, 1'b0, $sformatf("attention_after_reset_%s", phase));
    submit_one(j);
    wait_idle();
  endtask

  task automatic test_reset_mid_merge();
    aw_tb_job j;
    longint   deadline;
    tb_mem_cfg.set_random(100, 400, 20);

    j = merge_of(16, "abandoned_reading", 0, 4.0, 5.0, 5.0);
    submit_one(j);
    deadline = tb_cycle + 20000;
    while (j.merge_bursts.size() < 1 + 6 * 2 && tb_cycle < deadline) begin
      @(posedge clk);
      env.drain_log();
    end
    if (j.merge_bursts.size() < 1 + 6 * 2) env.error("reads of two partials not seen");
    reset_after("reads");

    j = merge_of(64, "abandoned_accumulating", 0, 4.0, 5.0, 5.0);
    submit_one(j);
    deadline = tb_cycle + 40000;
    while (partial_reads_returned(j) < 30 * 5 && tb_cycle < deadline) begin
      @(posedge clk);
      env.drain_log();
    end
    if (partial_reads_returned(j) < 30 * 5) env.error("returned reads of 30 partials not seen");
    reset_after("accumulation");

    j = merge_of(4, "abandoned_writing", 0, 4.0, 5.0, 5.0);
    merge_watch_out = j.job.outaddr[47:0];
    merge_watch_bursts = 0;
    submit_one(j);
    deadline = tb_cycle + 20000;
    while (merge_watch_bursts == 0 && tb_cycle < deadline) @(posedge clk);
    if (merge_watch_bursts == 0) env.error("no result burst of the merge seen");
    merge_watch_out = '1;
    reset_after("stream");
  endtask

  // ---------------------------------------------------------------------------
  // merge_accuracy
  // ---------------------------------------------------------------------------

  // Random merges whose rows spread their log-sum-exps over up to 80 and
  // their results over many binades. The smallest result exponent keeps
  // every weighted product above the FP32 normal range, so each merge meets
  // the condition of the bound.
  task automatic test_merge_accuracy();
    aw_tb_job all[$];
    tb_mem_cfg.set_random(100, 400, 20);
    for (int round = 0; round < 8; round++) begin
      bit [47:0] parts[$];
      int        k = round == 7 ? 32 : $urandom_range(1, 16);
      aw_tb_job  j;
      real       spread = real'($urandom_range(0, 80));
      real       base = rand_real(20.0);
      int        low = $rtoi(spread * 1.4427) - 100 + $urandom_range(0, 20);
      int        high = low + $urandom_range(0, 30);
      for (int e = 0; e < k; e++) begin
        parts.push_back(env.make_partial(1.0, base - spread, base, 64 * $urandom_range(0, 63)));
        partial_results(parts[e], low, high);
        for (int r = 0; r < 16; r++)
          if ($urandom_range(0, 3) == 0)
            env.set_partial_lse(parts[e], r, real_to_fp32(base - spread * real'(r) / 16.0));
      end
      j = env.make_merge(parts, $sformatf("accuracy_%0d_k%0d", round, k));
      submit_one(j, round % 3 == 2);
      all.push_back(j);
      if (round % 2) wait_idle();
    end
    wait_idle();
    foreach (all[i]) expect_range(all[i], 1'b0);
    $display("MERGE_ACCURACY worst row error %0.3f x 2^-8 over %0d merges", env.worst_err,
             all.size());
  endtask

  // ---------------------------------------------------------------------------
  // merge_end_to_end
  // ---------------------------------------------------------------------------

  // Runs one attention job per page set of a shared context and Q, merges
  // their results, and checks the merged rows against the model's FP64
  // attention over the whole context within the bound of the interface.
  task automatic end_to_end(string name, aw_tb_seq s, int unsigned len,
                            int unsigned sets[$][$], aw_job shape);
    aw_tb_job  jobs[$];
    aw_tb_job  merge;
    aw_expect  parts[$];
    aw_expect  whole;
    aw_job     whole_job;
    aw_maskd   window = env.window_mask((len - 1) / 64);
    bit [47:0] outs[$];
    real       bound[16];
    real       worst;
    string     msg;

    foreach (sets[i]) begin
      aw_tb_job j = env.make_job(s, len, 1'b0, env.global_mask(sets[i]), 1'b0,
                                 $sformatf("%s_part_%0d", name, i));
      jobs.push_back(j);
    end
    foreach (jobs[i]) begin
      jobs[i].job.qaddr = shape.qaddr;
      jobs[i].job.scale = shape.scale;
    end
    whole_job = jobs[0].job.copy();
    whole_job.maskaddr = env.alloc(128 + 64 * 32, 128);
    window.store(tb_mem, whole_job.maskaddr[47:0]);
    whole = env.model.predict(tb_mem.clone(), env.cfg, whole_job, 1'b0, 1'b0, 16'd0);

    // One job in four on the urgent ring, so that all four contexts work
    foreach (jobs[i]) submit_one(jobs[i], i % 4 == 3);
    wait_idle();
    foreach (jobs[i]) begin
      parts.push_back(jobs[i].exp);
      outs.push_back(jobs[i].job.outaddr[47:0]);
    end
    merge = env.make_merge(outs, $sformatf("%s_merge", name), s);
    submit_one(merge);
    wait_idle();
    expect_outcome(merge, AW_ST_OK, jobs.size());
    if (!merge.predicted) return;
    env.model.whole_context_bound(tb_mem, merge.exp, parts, whole, bound);
    if (!env.model.check_whole_context(tb_mem, merge.job.outaddr[47:0], whole, bound, msg, worst))
      env.error($sformatf("%s against the whole context:\n%s", name, msg));
    $display("MERGE_END_TO_END %s K=%0d worst=%0.3f of the bound", name, jobs.size(), worst);
  endtask

  // 64 one-page partials of equal log-sum-exp. Rows 0 to 7 see the scores
  // of the failing case of the old whole-context bound: 32 tokens at 0 and
  // 32 at log2(1 - 0.51 x 2^-8), with V of +1 and -1 at dimension 0 and 1
  // at dimension e + 1. Rows 8 to 15 see equal scores, and dimensions 65 to
  // 127 hold sign patterns whose results cancel across the partials while
  // each partial's result, 2^-9 off the sign, rounds the same way.
  function automatic void cancel_pages(aw_tb_seq s, bit [47:0] qaddr);
    bit [15:0] low = real_to_bf16($ln(1.0 - 0.51 / 256.0) / $ln(2.0));
    for (int r = 0; r < 16; r++) begin
      bit [511:0] line = '0;
      line[16*(r < 8 ? 0 : 1)+:16] = BF16_ONE;
      tb_mem.write_line(qaddr + 256 * r, line, '1);
      for (int offset = 64; offset < 256; offset += 64) tb_mem.write_line(qaddr + 256 * r + offset, '0, '1);
    end
    for (int e = 0; e < 64; e++) begin
      bit [47:0] page = env.page_addr(s, e);
      for (int t = 0; t < 64; t++) begin
        bit [15:0] k_row[128];
        bit [15:0] v_row[128];
        foreach (k_row[d]) k_row[d] = 16'h0000;
        k_row[0] = t < 32 ? 16'h0000 : low;
        foreach (v_row[d]) v_row[d] = 16'h0000;
        v_row[0] = t < 32 ? BF16_ONE : 16'hBF80;
        v_row[e+1] = BF16_ONE;
        for (int d = 65; d < 128; d++) begin
          bit negative = $countones(e & (d - 65)) % 2;
          v_row[d] = t == 0 ? (negative ? 16'hBF60 : 16'h3F90) : (negative ? 16'hBF80 : BF16_ONE);
        end
        for (int l = 0; l < 4; l++) begin
          bit [511:0] k_line;
          bit [511:0] v_line;
          for (int k = 0; k < 32; k++) begin
            k_line[16*k+:16] = k_row[32*l+k];
            v_line[16*k+:16] = v_row[32*l+k];
          end
          tb_mem.write_line(page + 256 * t + 64 * l, k_line, '1);
          tb_mem.write_line(page + 16384 + 256 * t + 64 * l, v_line, '1);
        end
      end
    end
  endfunction

  task automatic test_merge_end_to_end();
    aw_tb_seq    s;
    aw_tb_job    probe;
    int unsigned sets[$][$];
    int unsigned pages[$];
    int unsigned none[$];
    tb_mem_cfg.set_random(100, 400, 10);

    // Random split of 24 pages into sets of up to 8, and one empty set
    s = env.new_seq(26);
    probe = env.make_job(s, 23 * 64 + 40, 1'b0, env.window_mask(23), 1'b0, "e2e_probe");
    for (int p = 0; p < 24; p++) pages.push_back(p);
    pages.shuffle();
    while (pages.size() != 0) begin
      int unsigned set[$];
      int          size = $urandom_range(1, 8);
      for (int i = 0; i < size && pages.size() != 0; i++) set.push_back(pages.pop_front());
      sets.push_back(set);
    end
    sets.insert($urandom_range(0, sets.size()), none);
    end_to_end("e2e_random", s, 23 * 64 + 40, sets, probe.job);

    if (VARIANT == AW_VARIANT_B16) begin
      s = env.new_seq(66);
      probe = env.make_job(s, 64 * 64, 1'b0, env.window_mask(63), 1'b0, "e2e_cancel_probe");
      probe.job.scale = to_fp32($ln(2.0));
      cancel_pages(s, probe.job.qaddr[47:0]);
      sets.delete();
      for (int e = 0; e < 64; e++) sets.push_back('{e});
      end_to_end("e2e_cancel", s, 64 * 64, sets, probe.job);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Merge jobs in the random test and the soak
  // ---------------------------------------------------------------------------

  int merge_mix_faults[merge_fault_e];

  // A random merge with one of the merge faults or none, on the pair s when
  // given, where an append job in flight parks it
  function automatic aw_tb_job random_merge_job(string name, aw_tb_seq s = null);
    merge_fault_e fault = MERGE_NONE;
    int           k = $urandom_range(0, 7) == 0 ? $urandom_range(17, 64) : $urandom_range(1, 16);
    int           offset = $urandom_range(0, 1) ? 64 * $urandom_range(0, 63) : 0;
    aw_tb_job     j;
    if ($urandom_range(0, 9) >= 4) fault = merge_fault_e'($urandom_range(1, 6));
    if (s != null && fault == MERGE_DESC_CHECK) fault = MERGE_NONE;
    j = merge_of(k, $sformatf("%s_%s", name, fault.name()), offset, 2.0, -6.0, 10.0, s);
    void'(merge_inject(j, fault));
    if (merge_mix_faults.exists(fault)) merge_mix_faults[fault]++;
    else merge_mix_faults[fault] = 1;
    return j;
  endfunction

  function automatic string merge_mix_report();
    string line = "";
    foreach (merge_mix_faults[fault]) line = {line, $sformatf(" %s=%0d", fault.name(), merge_mix_faults[fault])};
    return line;
  endfunction

  // Merges rung beside the random attention jobs, now and then on the pair
  // of a job in flight
  task automatic test_random_with_merges();
    bit running = 1'b1;
    int rung = 0;
    fork
      begin
        test_random();
        running = 1'b0;
      end
      for (int n = 0; n < 6 && running; n++) begin
        aw_tb_seq s = null;
        repeat ($urandom_range(1000, 5000)) @(posedge clk);
        if (!running) break;
        if (env.pending.size() != 0 && $urandom_range(0, 3) == 0)
          s = env.pending[$urandom_range(0, env.pending.size() - 1)].seq;
        submit_one(random_merge_job($sformatf("random_merge_%0d", n), s), $urandom_range(0, 3) == 0);
        rung++;
      end
    join
    wait_idle();
    $display("RANDOM_MERGES %0d rung, faults:%s", rung, merge_mix_report());
  endtask

  // One soak job in eight is a merge, one merge in four on the pair of a chain
  function automatic aw_tb_job soak_merge_job(int n, bit urgent);
    aw_tb_job parent = $urandom_range(0, 3) == 0 ? soak_parent() : null;
    return random_merge_job($sformatf("soak_%0d_merge", n), parent == null ? null : parent.seq);
  endfunction
