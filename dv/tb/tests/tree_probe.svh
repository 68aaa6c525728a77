// ============================================================================
// tree_probe.svh : Tree jobs against the other features
// ============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [47:0] addr;
    int        beats;
    longint    ended;
  } probe_read_t;

  probe_read_t         probe_reads   [$];
  int                  probe_open    [bit [5:0]];
  bit          [47:0]  probe_aw_addr [$];
  longint              probe_aw_cycle[$];
  int                  probe_pages_checked;

  // Read bursts with the cycle of their last beat, and write addresses,
  // sampled before the edge that takes them
  task automatic probe_watch();
    forever begin
      @(posedge clk);
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1 &&
          probe_open.exists(m_axi_rid)) begin
        probe_reads[probe_open[m_axi_rid]].ended = tb_cycle;
        probe_open.delete(m_axi_rid);
      end
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        probe_open[m_axi_arid] = probe_reads.size();
        probe_reads.push_back('{m_axi_araddr, int'(m_axi_arlen) + 1, -1});
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        probe_aw_addr.push_back(m_axi_awaddr);
        probe_aw_cycle.push_back(tb_cycle);
      end
    end
  endtask

  // The record address is taken after every mask burst of the job has
  // returned, needed or not and failed or not
  function automatic void expect_record_after_mask(aw_tb_job j);
    bit     [47:0] first = j.job.maskaddr[47:0];
    bit     [47:0] last = first + 48'(j.mask_bytes());
    bit     [47:0] record_line = {j.exp.record_addr[47:6], 6'h00};
    longint        mask_end = -1;
    longint        record_aw = -1;
    int            open_bursts = 0;
    if (!j.predicted || !j.done || j.job.len == 0 || j.exp.fail_op == AW_OP_DESC_CHECK) return;
    foreach (probe_reads[k])
      if (probe_reads[k].addr >= first && probe_reads[k].addr < last) begin
        if (probe_reads[k].ended < 0) open_bursts++;
        else if (probe_reads[k].ended > mask_end) mask_end = probe_reads[k].ended;
      end
    foreach (probe_aw_addr[k])
      if (probe_aw_addr[k] == record_line && probe_aw_cycle[k] <= j.record_cycle)
        record_aw = probe_aw_cycle[k];
    if (open_bursts != 0 || mask_end < 0 || record_aw < 0)
      env.error($sformatf("%s: %0d mask bursts open, the last ended at %0d, record address at %0d",
                          j.name, open_bursts, mask_end, record_aw));
    else if (record_aw <= mask_end)
      env.error($sformatf("%s: record address at cycle %0d, last mask beat at %0d", j.name,
                          record_aw, mask_end));
  endfunction

  function automatic int probe_page_bursts(aw_tb_job j, int page, ref int count[]);
    bit [47:0] base = env.page_addr(j.seq, page);
    int        odd = 0;
    count = new[env.page_bytes() / 1024];
    foreach (probe_reads[k]) begin
      probe_read_t r = probe_reads[k];
      if (r.addr < base || r.addr >= base + 48'(env.page_bytes())) continue;
      if (r.beats != 16 || r.addr[9:0] != 0) odd++;
      else count[(r.addr-base)/1024]++;
    end
    return odd;
  endfunction

  // An ok job whose pages no other job reads fetches each 1 KiB of every
  // visited page in exactly one 16-beat burst
  function automatic void expect_kv_once(aw_tb_job j);
    if (!j.predicted || j.exp.status != AW_ST_OK) return;
    foreach (j.visited[i]) begin
      int    count[];
      int    odd = probe_page_bursts(j, j.visited[i], count);
      string wrong = "";
      probe_pages_checked++;
      foreach (count[b]) if (count[b] != 1) wrong = {wrong, $sformatf(" %0d (%0d)", b, count[b])};
      if (odd != 0 || wrong != "")
        env.error($sformatf("%s: page %0d read in %0d odd bursts, bursts not read once:%s",
                            j.name, j.visited[i], odd, wrong));
    end
  endfunction

  // Pages at and above a page fault are never read
  function automatic void expect_no_kv_from(aw_tb_job j, int page);
    foreach (j.visited[i])
      if (j.visited[i] >= page) begin
        int count[];
        int odd = probe_page_bursts(j, j.visited[i], count);
        int total = odd;
        foreach (count[b]) total += count[b];
        if (total != 0)
          env.error($sformatf("%s: %0d KV bursts of page %0d, at or above the fault on page %0d",
                              j.name, total, j.visited[i], page));
      end
  endfunction

  function automatic void expect_row_tokens(aw_tb_job j, int row, int tokens);
    if (j.predicted && j.exp.row_tokens[row] != tokens)
      env.error($sformatf("%s: row %0d predicted to see %0d tokens, built for %0d", j.name, row,
                          j.exp.row_tokens[row], tokens));
  endfunction

  function automatic void bt_line_error(aw_tb_job j, int page);
    tb_mem.rd_err[(j.seq.btaddr+4*page)>>6] = 1'b1;
  endfunction

  function automatic void scale_line_error(aw_tb_job j, int page);
    tb_mem.rd_err[(j.seq.scaddr+8*(page*env.cfg.kv_heads+j.seq.head))>>6] = 1'b1;
  endfunction

  function automatic bit [47:0] scale_entry(aw_tb_job j, int page);
    return j.seq.scaddr + 8 * (page * env.cfg.kv_heads + j.seq.head);
  endfunction

  function automatic void probe_q_const(aw_tb_job j, bit [15:0] value);
    bit [511:0] line;
    for (int e = 0; e < 32; e++) line[16*e+:16] = value;
    for (int offset = 0; offset < 4096; offset += 64)
      tb_mem.write_line(j.job.qaddr[47:0] + offset, line, '1);
  endfunction

  // K of one token in every dimension: 16 when large, within 2 otherwise.
  // The 8-bit codes assume a K scale of 0.125.
  function automatic void probe_k_row(aw_tb_job j, int page, int token, bit big);
    for (int d = 0; d < 128; d++)
      case (VARIANT)
        AW_VARIANT_B16:
        kv_element(j, page, 0, token, d, big ? 16'h4180 : to_bf16(rand_real(2.0)));
        AW_VARIANT_I8: kv_code(j, page, 0, token, d, big ? 8'd127 : 8'($urandom_range(0, 32) - 16));
        default:
        kv_code(j, page, 0, token, d, big ? 8'h70 :
                {1'($urandom), 4'($urandom_range(0, 10)), 3'($urandom)});
      endcase
  endfunction

  // Q of all ones, and small K on the valid tokens of a page apart from the
  // large ones. A large token scores about 260 in the log2 domain and the
  // others at most 32.
  function automatic void large_scores(aw_tb_job j, int page, int heavy[$]);
    int valid = page == j.qp ? j.job.len - 64 * j.qp : 64;
    probe_q_const(j, 16'h3F80);
    if (VARIANT != AW_VARIANT_B16) tb_mem.write32(scale_entry(j, page), to_fp32(0.125));
    for (int t = 0; t < valid; t++) begin
      bit big = 1'b0;
      foreach (heavy[i]) if (heavy[i] == t) big = 1'b1;
      probe_k_row(j, page, t, big);
    end
  endfunction

  // One BF16 value in every dimension of K (half 0) or V (half 1) of tokens first to last
  function automatic void bf16_tokens(aw_tb_job j, int page, int half, int first, int last,
                                      bit [15:0] value);
    for (int t = first; t <= last; t++)
      for (int d = 0; d < 128; d++) kv_element(j, page, half, t, d, value);
  endfunction

  // Ones in bits [511:256] of line 1, which a tree job ignores
  function automatic void junk_row_line(aw_tb_job j);
    tb_mem.write_line(j.job.maskaddr[47:0] + 64, '1, 64'hFFFF_FFFF_0000_0000);
  endfunction

  function automatic aw_maskd rows_mask(aw_maskd m, bit [15:0] words[4]);
    for (int r = 0; r < 16; r++) m.rows[r] = words[r/4];
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // tree_probe_edges
  // ---------------------------------------------------------------------------

  // Rows that see no large score must keep their own maximum: large scores
  // before the block on a page visited for the block alone, on nodes that
  // some rows name, on a node that no row names and on token 0 at LEN =
  // T + 1. Blocks that start at token 63 of page qp - 1 or token 1 of the
  // query page.
  task automatic probe_hidden_scores(ref aw_tb_job jobs[$]);
    aw_tb_job j;
    aw_maskd  m;

    // Page 2 for the block alone (nodes 0 to 10 from token 53), page 3 nodes 11 to 15
    m = rows_mask(empty_mask(), '{16'h1024, 16'h6001, 16'h080A, 16'h8000});
    m.rows[14] = 16'h8010;
    m.rows[15] = 16'h0;
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, m, TREE_MAP_GIVEN, "large_hidden_two_pages");
    large_scores(j, 2, '{20, 55});
    large_scores(j, 3, '{2});
    junk_row_line(j);
    jobs.push_back(j);

    // Node 3 seen by rows 0 to 7, node 6 by none
    m = rows_mask(env.window_mask(1), '{16'h0029, 16'h0029, 16'h00B7, 16'h00B7});
    j = tree_job_new(64 + 40, 8, 1'b0, m, TREE_MAP_GIVEN, "large_named_unnamed");
    large_scores(j, 1, '{35, 38});
    jobs.push_back(j);

    // LEN = T + 1, token 0 of page 0 hidden from every row or seen by all
    j = tree_job_new(17, 16, 1'b0, empty_mask(), TREE_MAP_FOUR, "len_t_plus_1_hidden");
    j.mask.rows[3] = 16'h0;
    store_mask(j);
    large_scores(j, 0, '{0});
    jobs.push_back(j);
    j = tree_job_new(17, 16, 1'b0, env.window_mask(0), TREE_MAP_FOUR, "len_t_plus_1_seen");
    j.mask.rows[3] = 16'h0;
    store_mask(j);
    jobs.push_back(j);

    // Node 0 alone on token 63 of page 1
    m = empty_mask();
    for (int r = 0; r < 16; r++) m.rows[r] = r == 0 ? 16'h0001 : r == 1 ? 16'hFFFE : 16'($urandom);
    jobs.push_back(tree_job_new(2 * 64 + 15, 16, 1'b0, m, TREE_MAP_GIVEN, "root_on_token_63"));
    m = dilated_mask(1, 1);
    for (int r = 0; r < 16; r++) m.rows[r] = r == 0 ? 16'h0001 : r == 1 ? 16'hFFFE : 16'($urandom);
    jobs.push_back(tree_job_new(2 * 64 + 15, 16, 1'b0, m, TREE_MAP_GIVEN,
                                "root_on_token_63_selected"));

    // Block from token 1 of the query page, token 0 hidden and large
    m = empty_mask();
    for (int r = 0; r < 16; r++) m.rows[r] = r == 0 ? 16'hFFFF : 16'($urandom);
    j = tree_job_new(3 * 64 + 17, 16, 1'b0, m, TREE_MAP_GIVEN, "block_from_token_1");
    large_scores(j, 3, '{0});
    jobs.push_back(j);
  endtask

  function automatic void check_hidden_scores(aw_tb_job jobs[$]);
    int        pages[7] = '{2, 2, 1, 1, 2, 2, 1};
    int        kinds[7] = '{3, 0, 1, 0, 3, 1, 1};
    bit [15:0] unseen;
    foreach (pages[i]) expect_tree(jobs[i], pages[i], kinds[i]);
    expect_unseen(jobs[0], 16'h8000);
    for (int i = 2; i < 4; i++) begin
      unseen = '0;
      for (int r = 0; r < 16; r++) unseen[r] = i == 2 && acting_word(jobs[i].mask, r) == 0;
      expect_unseen(jobs[i], unseen);
    end
    expect_row_tokens(jobs[3], 3, 1);
    expect_row_tokens(jobs[4], 0, 1);
    expect_row_tokens(jobs[4], 1, 15);
    expect_row_tokens(jobs[5], 0, 64);
    expect_row_tokens(jobs[5], 1, 78);
    expect_row_tokens(jobs[6], 0, 16);
  endfunction

  // Summary bits 0 to 7, each with page 64i + 3, and bit 8 of the query
  // page 512 when ninth is set
  function automatic aw_maskd eight_groups(bit ninth);
    aw_maskd m = empty_mask();
    m.bitmap = 1'b1;
    for (int i = 0; i < 8; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(64'h8);
    end
    if (ninth) begin
      m.summary[8] = 1'b1;
      m.leaves.push_back(64'h1);
    end
    return m;
  endfunction

  // Summary bits of zero over pages of the block, at the group boundaries
  // 63 / 64 and 127 / 128, and block pages named by several rules
  task automatic probe_bitmap_blocks(ref aw_tb_job jobs[$]);
    aw_maskd m;

    m = empty_mask();
    m.bitmap = 1'b1;
    m.summary[0] = 1'b1;
    m.leaves.push_back(64'h8000_0000_0000_0001);
    jobs.push_back(tree_job_new(64 * 64 + 5, 16, 1'b0, m, TREE_MAP_WORDS, "summary_zero_query"));

    m = empty_mask();
    m.bitmap = 1'b1;
    m.summary[1:0] = 2'b11;
    m.leaves.push_back(64'h20);
    m.leaves.push_back(64'h1);
    jobs.push_back(tree_job_new(64 * 64 + 5, 16, 1'b0, m, TREE_MAP_FOUR, "leaf_zero_before"));

    m = env.window_mask(1);
    m.bitmap = 1'b1;
    m.summary[1] = 1'b1;
    m.leaves.push_back(64'h0);
    m.g = 4'd3;
    m.globals[0] = 16'd64;
    m.globals[1] = 16'd64;
    m.globals[2] = 16'd63;
    m.globals[3] = 16'd5;
    m.globals[4] = 16'd62;
    m.globals[5] = 16'd65;
    m.globals[6] = 16'd1;
    m.globals[7] = 16'hFFFF;
    jobs.push_back(tree_job_new(64 * 64 + 5, 16, 1'b0, m, TREE_MAP_ONE, "block_named_thrice"));

    m = empty_mask();
    m.bitmap = 1'b1;
    m.summary[0] = 1'b1;
    m.summary[2] = 1'b1;
    m.leaves.push_back(64'h400);
    m.leaves.push_back('1);
    jobs.push_back(tree_job_new(128 * 64 + 3, 9, 1'b0, m, TREE_MAP_WORDS, "summary_zero_before"));

    // Eight set summary bits up to the query page fill leaf line 2, so an
    // error on line 3 is ignored
    jobs.push_back(tree_job_new(512 * 64 + 10, 16, 1'b0, eight_groups(1'b0), TREE_MAP_FOUR,
                                "leaf_line_3_unneeded"));
    mask_line_error(jobs[$], 3);

    // Summary bits above the query page's group put leaf words on line 3,
    // which the job reads but does not need
    m = empty_mask();
    m.bitmap = 1'b1;
    for (int i = 0; i < 4; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back(64'h20);
    end
    for (int i = 9; i <= 30; i++) begin
      m.summary[i] = 1'b1;
      m.leaves.push_back('1);
    end
    jobs.push_back(tree_job_new(520 * 64 + 10, 16, 1'b0, m, TREE_MAP_WORDS,
                                "leaf_line_3_above_query_group"));
    mask_line_error(jobs[$], 3);
    foreach (jobs[i]) junk_row_line(jobs[i]);
  endtask

  function automatic void check_bitmap_blocks(aw_tb_job jobs[$]);
    int unsigned want [4][4] = '{'{0, 63, 64, 0}, '{5, 63, 64, 0}, '{63, 64, 0, 0}, '{10, 127, 128, 0}};
    int          sizes[4] = '{3, 3, 2, 3};
    int          kinds[4] = '{1, 2, 0, 2};
    expect_tree(jobs[4], 10, 3);
    expect_tree(jobs[5], 6, 3);
    foreach (sizes[i]) begin
      bit same;
      expect_tree(jobs[i], sizes[i], kinds[i]);
      if (!jobs[i].predicted) continue;
      same = jobs[i].exp.visited.size() == sizes[i];
      for (int k = 0; same && k < sizes[i]; k++) same = jobs[i].exp.visited[k] == want[i][k];
      if (!same)
        env.error($sformatf("%s: visits %p, built for %p", jobs[i].name, jobs[i].exp.visited,
                            want[i]));
    end
  endfunction

  // The first mask burst returned 1,500 cycles after the leaf lines of the
  // second (MASKADDR at offset 3,968), fields that a mask without WIN_EN or
  // N ignores, and T = 1 on token 63 and on token 0 of the query page
  task automatic probe_mask_order(ref aw_tb_job jobs[$]);
    aw_maskd     m;
    aw_tb_job    j;
    bit   [47:0] region;
    for (int i = 0; i < 2; i++) begin
      m = i == 0 ? empty_mask() : eight_groups(1'b1);
      if (i == 0) begin
        m.bitmap = 1'b1;
        m.summary[0] = 1'b1;
        m.leaves.push_back(64'h2);
      end
      j = tree_job_new(i == 0 ? 3 * 64 + 30 : 600 * 64 + 1, 16, 1'b1, m, TREE_MAP_FOUR,
                       $sformatf("leaves_before_header_%0d", i));
      region = env.alloc(2 * 4096, 4096);
      j.job.maskaddr = 64'(region + 48'd3968);
      store_mask(j);
      junk_row_line(j);
      tb_line_delay[region[47:6]+62] = 1500;
      tb_line_delay[region[47:6]+63] = 1500;
      jobs.push_back(j);
    end

    // Line 2 unneeded in a burst of its own and 3,000 cycles late, beside an
    // error on it, a bad T, a line 1 error and a page fault
    for (int i = 0; i < 5; i++) begin
      string names[5] = '{"late_line_2", "late_line_2_error", "late_line_2_bad_t",
                          "late_line_2_line1_error", "late_line_2_fault"};
      j = tree_job_new(2 * 64 + 10, i == 2 ? 17 : 16, 1'b0, env.window_mask(1), TREE_MAP_WORDS,
                       names[i]);
      region = env.alloc(2 * 4096, 4096);
      j.job.maskaddr = 64'(region + 48'd3968);
      store_mask(j);
      tb_line_delay[region[47:6]+64] = 3000;
      if (i == 1) mask_line_error(j, 2);
      if (i == 3) mask_line_error(j, 1);
      if (i == 4) invalid_entry(j, 2);
      jobs.push_back(j);
    end

    m = empty_mask();
    m.w = 8'd200;
    m.d = 8'd9;
    jobs.push_back(tree_job_new(4 * 64 + 20, 16, 1'b0, m, TREE_MAP_WORDS, "ignored_w_and_d"));
    jobs.push_back(tree_job_new(3 * 64, 1, 1'b0, env.window_mask(0), TREE_MAP_ONE,
                                "t1_on_token_63"));
    jobs.push_back(tree_job_new(3 * 64 + 1, 1, 1'b0, empty_mask(), TREE_MAP_ONE,
                                "t1_on_token_0_alone"));
  endtask

  function automatic void check_mask_order(aw_tb_job jobs[$]);
    expect_tree(jobs[0], 2, 1);
    expect_tree(jobs[1], 11, 3);
    expect_start_read(jobs[0]);
    expect_start_read(jobs[1]);
    expect_tree(jobs[2], 2, 0);
    expect_tree(jobs[3], 2, 0);
    expect_outcome(jobs[4], AW_ST_BADDESC, 0);
    expect_fail_op(jobs[4], AW_OP_MASK_CHECK);
    expect_outcome(jobs[5], AW_ST_BUSERR, 0);
    expect_fail_op(jobs[5], AW_OP_MASK_READ);
    expect_outcome(jobs[6], AW_ST_FAULT, 1);
    expect_fail_op(jobs[6], AW_OP_INVALID);
    for (int i = 2; i < 7; i++) expect_start_read(jobs[i]);
    expect_tree(jobs[7], 1, 1);
    expect_tree(jobs[8], 1, 0);
    expect_tree(jobs[9], 1, 1);
    expect_row_tokens(jobs[8], 0, 64);
    expect_row_tokens(jobs[9], 0, 1);
  endfunction

  // Faults on pages visited for the block alone, ranked against those of
  // other pages, on block-table and scale lines, and in append jobs
  typedef struct {
    aw_tb_job job;
    bit [1:0] status;
    int       pages;
    int       op;
    int       fault_page;
  } probe_fault_t;

  function automatic aw_tb_job fault_job(int unsigned len, bit append, aw_maskd m, string name);
    return tree_job_new(len, 16, append, m, TREE_MAP_FOUR, name);
  endfunction

  function automatic int kv_offset();
    return 64 * $urandom_range(0, env.page_bytes() / 64 - 1);
  endfunction

  task automatic probe_faults(ref probe_fault_t faults[$]);
    aw_tb_job j;

    // Pages 0, 2 and 3, the last two for the block alone
    j = fault_job(3 * 64 + 5, 1'b0, env.global_mask('{0}), "invalid_block_kv_error_query");
    invalid_entry(j, 2);
    kv_error(j, 3, kv_offset());
    faults.push_back('{j, AW_ST_FAULT, 1, AW_OP_INVALID, 2});
    j = fault_job(3 * 64 + 5, 1'b0, env.global_mask('{0}), "kv_error_block_invalid_query");
    kv_error(j, 2, kv_offset());
    invalid_entry(j, 3);
    faults.push_back('{j, AW_ST_BUSERR, 1, AW_OP_KV_READ, 3});
    j = fault_job(3 * 64 + 5, 1'b0, env.global_mask('{0}), "invalid_global_kv_error_block");
    invalid_entry(j, 0);
    kv_error(j, 2, kv_offset());
    faults.push_back('{j, AW_ST_FAULT, 0, AW_OP_INVALID, 0});

    // Pages 15 and 16 on two block-table lines, page 3 selected
    j = fault_job(16 * 64 + 5, 1'b0, env.global_mask('{3}), "bt_line_error_query");
    bt_line_error(j, 16);
    faults.push_back('{j, AW_ST_BUSERR, 2, AW_OP_BT_LINE, -1});
    j = fault_job(16 * 64 + 5, 1'b0, empty_mask(), "bt_line_error_block");
    bt_line_error(j, 15);
    faults.push_back('{j, AW_ST_BUSERR, 0, AW_OP_BT_LINE, -1});
    j = fault_job(16 * 64 + 5, 1'b0, empty_mask(), "bt_line_error_and_invalid_block");
    bt_line_error(j, 15);
    invalid_entry(j, 15);
    faults.push_back('{j, AW_ST_BUSERR, 0, AW_OP_BT_LINE, -1});
    if (VARIANT != AW_VARIANT_B16) begin
      j = fault_job(16 * 64 + 5, 1'b0, empty_mask(), "scale_line_error_block");
      scale_line_error(j, 15);
      faults.push_back('{j, AW_ST_BUSERR, 0, AW_OP_SCALE_LINE, -1});
      j = fault_job(16 * 64 + 5, 1'b0, empty_mask(), "scale_line_error_and_invalid_block");
      scale_line_error(j, 15);
      invalid_entry(j, 15);
      faults.push_back('{j, AW_ST_BUSERR, 0, AW_OP_SCALE_LINE, -1});
      j = fault_job(16 * 64 + 5, 1'b0, env.global_mask('{3}), "invalid_block_scale_error_query");
      invalid_entry(j, 15);
      scale_line_error(j, 16);
      faults.push_back('{j, AW_ST_FAULT, 1, AW_OP_INVALID, 15});
    end

    // Appends into a query page visited for the block alone
    j = fault_job(3 * 64 + 5, 1'b1, empty_mask(), "append_kv_error_block");
    kv_error(j, 2, kv_offset());
    faults.push_back('{j, AW_ST_BUSERR, 0, AW_OP_KV_READ, -1});
    j = fault_job(3 * 64 + 5, 1'b1, empty_mask(), "append_invalid_query");
    invalid_entry(j, 3);
    faults.push_back('{j, AW_ST_FAULT, 1, AW_OP_INVALID, 3});
    j = fault_job(16 * 64 + 5, 1'b1, empty_mask(), "append_bt_line_error_query");
    bt_line_error(j, 16);
    faults.push_back('{j, AW_ST_BUSERR, 1, AW_OP_BT_LINE, -1});
    j = fault_job(3 * 64 + 5, 1'b1, empty_mask(), "append_write_error_query");
    tb_mem.wr_err[(env.page_addr(j.seq, 3)+(VARIANT ? 128 : 256)*4)>>6] = 1'b1;
    faults.push_back('{j, AW_ST_BUSERR, 1, AW_OP_APPEND_WRITE, 3});

    // A result write error of a job whose rows all see nothing
    j = fault_job(3 * 64 + 5, 1'b0, empty_mask(), "empty_rows_result_error");
    for (int r = 0; r < 16; r++) j.mask.rows[r] = 16'h0;
    store_mask(j);
    tb_mem.wr_err[(j.job.outaddr[47:0]+4096)>>6] = 1'b1;
    faults.push_back('{j, AW_ST_BUSERR, 2, AW_OP_RESULT_WRITE, -1});

    // The ninth summary bit puts a needed leaf word on line 3
    j = fault_job(512 * 64 + 10, 1'b0, eight_groups(1'b1), "leaf_line_3_needed");
    mask_line_error(j, 3);
    faults.push_back('{j, AW_ST_BUSERR, 0, AW_OP_LEAF_READ, -1});
  endtask

  function automatic void check_faults(probe_fault_t faults[$]);
    foreach (faults[i]) begin
      aw_tb_job j = faults[i].job;
      expect_outcome(j, faults[i].status, faults[i].pages);
      expect_fail_op(j, faults[i].op);
      if (faults[i].fault_page >= 0) expect_no_kv_from(j, faults[i].fault_page);
      if (j.predicted && j.exp.append_written)
        env.error($sformatf("%s: append predicted for a job that fails before it", j.name));
    end
  endfunction

  // Zero, negative zero, subnormal, boundary and infinite scales on a page
  // visited for the block alone where rows 0 to 7 see nodes, and an append
  // into such a query page. -F8 adds NaN elements on a page of zero scales,
  // and -B16 puts subnormal elements there instead.
  typedef struct {
    aw_tb_job  job;
    bit [15:0] nan_k;
    bit [15:0] nan_v;
    int        dim;
    bit [15:0] undefined;
  } probe_rows_t;

  function automatic aw_tb_job split_scale_job(string name);
    aw_maskd m = rows_mask(env.window_mask(0), '{16'h1807, 16'h1807, 16'hF800, 16'hF800});
    return tree_job_new(3 * 64 + 5, 16, 1'b0, m, TREE_MAP_GIVEN, name);
  endfunction

  task automatic probe_scales(ref probe_rows_t jobs[$]);
    aw_tb_job j;
    if (VARIANT != AW_VARIANT_B16) begin
      j = split_scale_job("zero_kscale_block");
      tb_mem.write32(scale_entry(j, 2), 32'h0);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = split_scale_job("zero_vscale_block");
      tb_mem.write32(scale_entry(j, 2) + 4, 32'h0);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = split_scale_job("subnormal_scales_block");
      scale_bits(j, 2, 32'h0000_0001, 32'h807F_FFFF);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = split_scale_job("bound_scales_block");
      scale_bits(j, 2, to_fp32(2.0 ** 64), to_fp32(2.0 ** -64));
      scale_bits(j, 3, to_fp32(2.0 ** -64), to_fp32(2.0 ** 64));
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = split_scale_job("inf_vscale_block");
      tb_mem.write32(scale_entry(j, 2) + 4, FP32_POS_INF);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h00FF});
      if (VARIANT == AW_VARIANT_F8) begin
        j = split_scale_job("nan_v_zero_vscale_block");
        tb_mem.write32(scale_entry(j, 2) + 4, 32'h0);
        kv_nan(j, 2, 1, 54, 30, 1'b0);
        jobs.push_back('{j, 16'h0, 16'h00FF, 30, 16'h0});
        j = split_scale_job("nan_k_zero_kscale_block");
        tb_mem.write32(scale_entry(j, 2), 32'h8000_0000);
        kv_nan(j, 2, 0, 55, 3, 1'b1);
        jobs.push_back('{j, 16'h00FF, 16'h0, 0, 16'h0});
      end
      j = tree_job_new(2 * 64 + 40, 8, 1'b0, empty_mask(), TREE_MAP_FOUR, "query_alone_scales");
      scale_bits(j, 2, 32'h8000_0000, 32'h0040_0000);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = tree_job_new(2 * 64 + 40, 8, 1'b1, empty_mask(), TREE_MAP_FOUR, "append_zero_scales");
      scale_bits(j, 2, 32'h0, 32'h0000_0010);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
    end else begin
      j = split_scale_job("subnormal_k_block");
      bf16_tokens(j, 2, 0, 40, 63, 16'h0001);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = split_scale_job("subnormal_v_block");
      bf16_tokens(j, 2, 1, 50, 63, 16'h8040);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = split_scale_job("subnormal_kv_block");
      bf16_tokens(j, 2, 0, 53, 55, 16'h807F);
      bf16_tokens(j, 2, 1, 53, 55, 16'h0003);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = tree_job_new(2 * 64 + 40, 8, 1'b0, empty_mask(), TREE_MAP_FOUR, "query_alone_subnormal");
      bf16_tokens(j, 2, 0, 32, 39, 16'h0010);
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
      j = tree_job_new(2 * 64 + 40, 8, 1'b1, empty_mask(), TREE_MAP_FOUR, "append_subnormal");
      for (int d = 0; d < 256; d++) tb_mem.write16(j.job.apaddr[47:0] + 2 * d, 16'(d % 3 + 1));
      jobs.push_back('{j, 16'h0, 16'h0, 0, 16'h0});
    end
  endtask

  function automatic void check_scales(probe_rows_t jobs[$]);
    foreach (jobs[i]) begin
      aw_tb_job j = jobs[i].job;
      bit       alone = j.job.len == 2 * 64 + 40;
      expect_tree(j, alone ? 1 : 2, alone ? 1 : 2);
      expect_rows(j, jobs[i].nan_k, jobs[i].nan_v, jobs[i].dim, jobs[i].undefined);
      if (j.job.append && j.predicted && !j.exp.append_written)
        env.error($sformatf("%s: append not predicted", j.name));
      if (j.job.append && VARIANT != AW_VARIANT_B16 && j.predicted && j.exp.saturations == 0)
        env.error($sformatf("%s: no saturation predicted for a zero scale", j.name));
    end
  endfunction

  // A tree job that fails on its query page with its other pages in the
  // arrays, then two bulk jobs of 12 pages on the next contexts, so the
  // following jobs take the failed job's context (the lowest free one) in
  // turn: tree jobs and one without TREE, another failure among them
  task automatic probe_failed_context();
    aw_tb_job first;
    aw_tb_job holders[$];
    aw_tb_job spare[$];
    aw_tb_job j;
    aw_maskd  m;
    int       pages[5] = '{3, 1, 4, 2, 2};
    bit [1:0] status[5] = '{AW_ST_OK, AW_ST_BUSERR, AW_ST_OK, AW_ST_OK, AW_ST_OK};
    int       checked;
    int       owed = 0;
    m = env.window_mask(6);
    for (int r = 0; r < 16; r++) m.rows[r] = 16'hFFFF;
    first = tree_job_new(7 * 64 + 5, 16, 1'b0, m, TREE_MAP_GIVEN, "first_fault_query");
    invalid_entry(first, 7);
    for (int i = 0; i < 2; i++)
      holders.push_back(tree_job_new(12 * 64, 16, 1'b0, env.window_mask(11), TREE_MAP_WORDS,
                                     $sformatf("holder_%0d", i)));

    m = env.window_mask(2);
    for (int r = 0; r < 16; r++) m.rows[r] = r % 3 == 0 ? 16'h4 : r % 3 == 1 ? 16'h3 : 16'h0;
    spare.push_back(tree_job_new(2 * 64 + 2, 3, 1'b0, m, TREE_MAP_GIVEN, "after_fault"));
    j = tree_job_new(7 * 64 + 5, 16, 1'b0, env.window_mask(6), TREE_MAP_FOUR, "then_kv_error");
    kv_error(j, 2, kv_offset());
    spare.push_back(j);
    spare.push_back(window_job(4 * 64 + 9, 3, 1'b0, "plain_after_error"));
    spare.push_back(tree_job_new(5 * 64 + 3, 8, 1'b0, empty_mask(), TREE_MAP_ONE,
                                 "then_block_alone"));
    spare.push_back(tree_job_new(3 * 64 + 1, 4, 1'b1, empty_mask(), TREE_MAP_FOUR,
                                 "then_append_new_page"));

    submit_one(first, 1'b0);
    while (first.accept_cycle < 0) begin
      @(posedge clk);
      env.drain_log();
    end
    submit(holders, 1'b0);
    submit(spare, 1'b0);
    wait_idle();

    expect_outcome(first, AW_ST_FAULT, 6);
    expect_fail_op(first, AW_OP_INVALID);
    expect_no_kv_from(first, 7);
    foreach (spare[i]) expect_outcome(spare[i], status[i], pages[i]);
    expect_fail_op(spare[1], AW_OP_KV_READ);
    expect_unseen(spare[0], 16'h0);
    expect_row_tokens(spare[0], 0, 128);
    expect_row_tokens(spare[0], 1, 129);
    expect_row_tokens(spare[0], 2, 127);
    checked = probe_pages_checked;
    foreach (spare[i]) begin
      expect_kv_once(spare[i]);
      expect_record_after_mask(spare[i]);
      if (status[i] == AW_ST_OK) owed += pages[i];
    end
    expect_record_after_mask(first);
    foreach (holders[i]) begin
      expect_tree(holders[i], 12, 0);
      expect_kv_once(holders[i]);
      owed += 12;
    end
    if (probe_pages_checked - checked != owed)
      env.error($sformatf("%0d pages of the jobs after the failed context checked for reads once, built for %0d",
                          probe_pages_checked - checked, owed));
    if (spare[0].accept_cycle < first.end_cycle || holders[0].end_cycle < spare[0].accept_cycle ||
        holders[1].end_cycle < spare[0].accept_cycle)
      env.error($sformatf("%s accepted at %0d, not between the end of %s at %0d and the ends of the holders at %0d and %0d",
                          spare[0].name, spare[0].accept_cycle, first.name, first.end_cycle,
                          holders[0].end_cycle, holders[1].end_cycle));
    $display("TREE_PROBE_CONTEXT %s ends at %0d, %s accepted at %0d, holders end at %0d and %0d",
             first.name, first.end_cycle, spare[0].name, spare[0].accept_cycle,
             holders[0].end_cycle, holders[1].end_cycle);
  endtask

  task automatic test_tree_probe_edges();
    aw_tb_job     hidden[$];
    aw_tb_job     bitmap[$];
    probe_rows_t  scales[$];
    aw_tb_job     order[$];
    aw_tb_job     all[$];
    aw_tb_job     built_ok[$];
    probe_fault_t faults[$];
    int           owed = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    fork
      probe_watch();
    join_none

    probe_hidden_scores(hidden);
    probe_bitmap_blocks(bitmap);
    probe_faults(faults);
    probe_scales(scales);
    probe_mask_order(order);
    foreach (hidden[i]) all.push_back(hidden[i]);
    foreach (order[i]) all.push_back(order[i]);
    foreach (bitmap[i]) all.push_back(bitmap[i]);
    foreach (faults[i]) all.push_back(faults[i].job);
    foreach (scales[i]) all.push_back(scales[i].job);
    all.shuffle();
    foreach (all[i]) begin
      submit_one(all[i], i % 4 == 3);
      repeat ($urandom_range(0, 400)) @(posedge clk);
    end
    wait_idle();
    tb_line_delay.delete();

    check_hidden_scores(hidden);
    check_mask_order(order);
    check_bitmap_blocks(bitmap);
    check_faults(faults);
    check_scales(scales);
    foreach (all[i]) begin
      expect_kv_once(all[i]);
      expect_record_after_mask(all[i]);
    end

    // Every job built to succeed reads at least the pages of its block
    foreach (hidden[i]) built_ok.push_back(hidden[i]);
    foreach (bitmap[i]) built_ok.push_back(bitmap[i]);
    foreach (scales[i]) built_ok.push_back(scales[i].job);
    foreach (order[i]) if (i < 4 || i > 6) built_ok.push_back(order[i]);
    foreach (built_ok[i])
      owed += 1 + (built_ok[i].job.len - built_ok[i].mask.t < 64 * built_ok[i].qp);
    if (probe_pages_checked < owed)
      env.error($sformatf("%0d pages of ok jobs checked for reads once, below the %0d block pages of %0d ok jobs",
                          probe_pages_checked, owed, built_ok.size()));

    probe_failed_context();
    $display("TREE_PROBE_EDGES %0d jobs, %0d pages of ok jobs read once", all.size(),
             probe_pages_checked);
  endtask

  // ---------------------------------------------------------------------------
  // tree_probe_mix
  // ---------------------------------------------------------------------------

  // Job kinds that follow one another on the contexts: a tree job of T = 16
  // with every row word full, a job without TREE over the same pages, T = 1
  // with half the rows empty, T = 3 across pages 0 and 1 with one row
  // seeing a node, a job without TREE whose leaves sit in line 1, one that
  // visits nothing, T = 16 at LEN = T with one row seeing a node, and LEN 0.
  localparam int PROBE_KINDS = 8;

  function automatic aw_tb_job context_job(int kind, string name);
    aw_maskd m = empty_mask();
    case (kind)
      0: begin
        for (int r = 0; r < 16; r++) m.rows[r] = 16'hFFFF;
        m.win_en = 1'b1;
        m.w = 8'd1;
        return tree_job_new(3 * 64 + 5, 16, 1'b0, m, TREE_MAP_GIVEN, name);
      end
      1: return window_job(3 * 64 + 5, 0, 1'b0, name);
      2: begin
        for (int r = 0; r < 16; r++) m.rows[r] = 16'(r % 2);
        return tree_job_new(3 * 64 + 5, 1, 1'b0, m, TREE_MAP_GIVEN, name);
      end
      3: begin
        m.rows[0] = 16'h0004;
        return tree_job_new(64 + 2, 3, 1'b0, m, TREE_MAP_GIVEN, name);
      end
      4: begin
        m.bitmap = 1'b1;
        m.summary[0] = 1'b1;
        m.leaves.push_back(64'h5);
        return env.make_job(env.new_seq(4), 2 * 64 + 10, 1'b0, m, 1'b0, name);
      end
      5: return env.make_job(env.new_seq(4), 2 * 64 + 3, 1'b0, m, 1'b0, name);
      6: begin
        m.rows[9] = 16'h8000;
        return tree_job_new(16, 16, 1'b0, m, TREE_MAP_GIVEN, name);
      end
      default: return env.make_job(env.new_seq(2), 0, 1'b0, m, 1'b0, name);
    endcase
  endfunction

  function automatic void check_context_job(aw_tb_job j, int kind);
    int        pages[PROBE_KINDS] = '{2, 1, 1, 2, 2, 0, 1, 0};
    int        kinds[PROBE_KINDS] = '{0, 0, 1, 3, 0, 0, 1, 0};
    bit [15:0] unseen[PROBE_KINDS] = '{
        16'h0, 16'h0, 16'h5555, 16'hFFFE, 16'h0, 16'h0, 16'hFDFF, 16'h0
    };
    if (j.job.tree) begin
      expect_tree(j, pages[kind], kinds[kind]);
      expect_unseen(j, unseen[kind]);
    end else expect_outcome(j, AW_ST_OK, pages[kind]);
    expect_kv_once(j);
  endfunction

  // Every context first holds a full tree job, then the kinds follow one
  // another on single jobs and on full rounds of three bulk and one urgent
  task automatic probe_contexts(ref aw_tb_job partials[$]);
    aw_tb_job batch[$];
    aw_tb_job j;
    int       kinds[$];
    for (int i = 0; i < 4; i++) batch.push_back(context_job(0, $sformatf("full_tree_%0d", i)));
    submit(batch[0:2], 1'b0);
    submit_one(batch[3], 1'b1);
    wait_idle();
    foreach (batch[i]) check_context_job(batch[i], 0);

    for (int ring = 0; ring < 2; ring++)
      for (int kind = 1; kind < PROBE_KINDS; kind++) begin
        if (ring == 1 && kind % 3 != 0) continue;
        j = context_job(kind, $sformatf("after_tree_kind_%0d_ring_%0d", kind, ring));
        submit_one(j, 1'(ring));
        wait_idle();
        check_context_job(j, kind);
        if (ring == 0 && (kind == 2 || kind == 3 || kind == 6)) partials.push_back(j);
      end

    for (int round = 0; round < 2; round++) begin
      batch.delete();
      kinds.delete();
      for (int i = 0; i < 4; i++) begin
        int kind = (4 * round + 3 * i) % PROBE_KINDS;
        kinds.push_back(kind);
        batch.push_back(context_job(kind, $sformatf("round_%0d_kind_%0d", round, kind)));
      end
      submit(batch[0:2], 1'b0);
      submit_one(batch[3], 1'b1);
      wait_idle();
      foreach (batch[i]) check_context_job(batch[i], kinds[i]);
    end
  endtask

  // Four tree jobs of T = 1, 8, 12 and 16 on one pair at once, beside a
  // job without TREE and a line 1 error on the same pair. The bad T goes to
  // the other head of the sequence, because the scoreboard would count the
  // KV reads of the pair against it.
  task automatic probe_one_pair(ref aw_tb_job partials[$]);
    aw_tb_seq s = env.new_seq(6);
    aw_tb_seq other_head = env.new_seq(6, KV_HEADS - 1 - s.head);
    aw_tb_job trees[$];
    aw_tb_job others[$];
    aw_tb_job j;
    int       pages[4] = '{1, 2, 4, 3};
    int       kinds[4] = '{1, 0, 3, 2};
    other_head.seq = s.seq;
    trees.push_back(tree_job(s, 4 * 64 + 7, 1, 1'b0, empty_mask(), TREE_MAP_ONE, "pair_t1"));
    trees.push_back(tree_job(s, 4 * 64 + 7, 8, 1'b0, env.window_mask(1), TREE_MAP_FOUR,
                             "pair_t8"));
    trees.push_back(tree_job(s, 4 * 64 + 7, 12, 1'b0, dilated_mask(2, 2), TREE_MAP_WORDS,
                             "pair_t12"));
    trees.push_back(tree_job(s, 4 * 64 + 7, 16, 1'b0, env.global_mask('{1, 4}), TREE_MAP_WORDS,
                             "pair_t16_urgent"));
    others.push_back(env.make_job(s, 4 * 64 + 7, 1'b0, env.window_mask(4), 1'b0, "pair_plain"));
    j = tree_job(s, 4 * 64 + 7, 16, 1'b0, env.window_mask(2), TREE_MAP_FOUR, "pair_line1_error");
    mask_line_error(j, 1);
    others.push_back(j);
    others.push_back(tree_job(other_head, 4 * 64 + 7, 17, 1'b0, env.window_mask(2),
                              TREE_MAP_FOUR, "pair_bad_t_other_head"));
    submit(trees[0:2], 1'b0);
    submit_one(trees[3], 1'b1);
    submit(others, 1'b0);
    wait_idle();
    foreach (trees[i]) begin
      expect_tree(trees[i], pages[i], kinds[i]);
      partials.push_back(trees[i]);
    end
    expect_outcome(others[0], AW_ST_OK, 5);
    expect_outcome(others[1], AW_ST_BUSERR, 0);
    expect_fail_op(others[1], AW_OP_MASK_READ);
    expect_outcome(others[2], AW_ST_BADDESC, 0);
    expect_fail_op(others[2], AW_OP_MASK_CHECK);
  endtask

  // A tree append job of T = 4 with readers on its pair: one of the same T
  // and row words, two of other T (one of them urgent), and an urgent job
  // without TREE. The
  // urgent jobs are rung once the append job is accepted, so they are
  // parked behind it. A second append of T = 5 follows the readers.
  task automatic probe_parked_readers();
    aw_tb_seq s = env.new_seq(4);
    aw_tb_job bulk[$];
    aw_tb_job urgent[$];
    aw_tb_job first;
    aw_maskd  m = env.window_mask(1);
    int       pages[4] = '{2, 2, 1, 1};
    int       kinds[4] = '{0, 0, 1, 0};
    first = tree_job(s, 2 * 64 + 20, 4, 1'b1, m, TREE_MAP_FOUR, "pair_append_t4");
    bulk.push_back(first);
    m = env.window_mask(1);
    foreach (first.mask.rows[r]) m.rows[r] = first.mask.rows[r];
    bulk.push_back(tree_job(s, 2 * 64 + 20, 4, 1'b0, m, TREE_MAP_GIVEN, "pair_reader_t4"));
    bulk.push_back(tree_job(s, 2 * 64 + 20, 16, 1'b0, empty_mask(), TREE_MAP_WORDS,
                            "pair_reader_t16"));
    m = env.window_mask(0);
    for (int r = 0; r < 16; r++) m.rows[r] = 16'hFFFF;
    bulk.push_back(tree_job(s, 2 * 64 + 21, 5, 1'b1, m, TREE_MAP_GIVEN, "pair_append_t5"));
    urgent.push_back(tree_job(s, 2 * 64 + 20, 8, 1'b0, dilated_mask(1, 2), TREE_MAP_ONE,
                              "pair_reader_t8_urgent", 1'b1));
    urgent.push_back(env.make_job(s, 2 * 64 + 20, 1'b0, env.window_mask(2), 1'b1,
                                  "pair_reader_urgent"));
    submit(bulk, 1'b0);
    while (first.accept_cycle < 0) begin
      @(posedge clk);
      env.drain_log();
    end
    submit(urgent, 1'b1);
    wait_idle();

    // The T = 8 reader selects page 0 and visits the query page for the
    // block alone
    foreach (bulk[i]) expect_tree(bulk[i], pages[i], kinds[i]);
    expect_tree(urgent[0], 2, 1);
    expect_outcome(urgent[1], AW_ST_OK, 3);
    for (int i = 1; i < bulk.size(); i++)
      if (bulk[i].record_cycle <= first.record_cycle)
        env.error($sformatf("%s posted before %s", bulk[i].name, first.name));
    foreach (urgent[i])
      if (!urgent[i].was_parked || urgent[i].record_cycle <= first.record_cycle)
        env.error($sformatf("%s %s and posted at %0d, %s at %0d", urgent[i].name,
                            urgent[i].was_parked ? "parked" : "not parked",
                            urgent[i].record_cycle, first.name, first.record_cycle));
    if (bulk[3].predicted && !bulk[3].exp.append_written)
      env.error("pair_append_t5: append not predicted");
  endtask

  // Merges of tree results, some rows of which saw nothing, rung beside
  // tree jobs on both rings, one with a fault of its own
  task automatic probe_merges(aw_tb_job partials[$]);
    bit   [47:0] outs[$];
    bit   [47:0] few [$];
    aw_tb_job    bulk_merge;
    aw_tb_job    urgent_merge;
    aw_tb_job    trees[$];
    aw_tb_job    j;
    // The lists are disjoint, because the scoreboard counts a read of a
    // partial that both lists hold against both merges
    foreach (partials[i])
      if (i == 1 || i == 2) few.push_front(partials[i].job.outaddr[47:0]);
      else outs.push_back(partials[i].job.outaddr[47:0]);
    bulk_merge = env.make_merge(outs, "merge_of_trees");
    urgent_merge = env.make_merge(few, "urgent_merge_of_empty_rows");
    for (int i = 0; i < 3; i++) trees.push_back(random_tree_job($sformatf("beside_merge_%0d", i)));
    j = random_tree_job("beside_merge_fault");
    tree_inject(j, tree_fault_e'($urandom_range(1, 4)));
    trees.push_back(j);
    submit_one(bulk_merge, 1'b0);
    submit(trees[0:1], 1'b0);
    wait_first_kv(trees[0]);
    submit_one(urgent_merge, 1'b1);
    submit(trees[2:3], 1'b1);
    wait_idle();
    expect_outcome(bulk_merge, AW_ST_OK, outs.size());
    expect_outcome(urgent_merge, AW_ST_OK, few.size());
    tree_random_report("TREE_PROBE_MIX_BESIDE_MERGE", trees);
  endtask

  // An urgent reader parked behind the bulk append job of its pair, then
  // urgent tree jobs that fail at the row words, T, a leaf line, a block
  // page's entry and its KV read, each rung while bulk tree jobs stream.
  // None may hold the bulk KV bursts for good, or the bulk jobs hang.
  task automatic probe_urgent_errors();
    aw_tb_job bulk[$];
    aw_tb_job urgent[$];
    aw_tb_job reader;
    aw_tb_job j;
    aw_maskd  m;
    bit [1:0] status[6] = '{AW_ST_BUSERR, AW_ST_BADDESC, AW_ST_BUSERR, AW_ST_FAULT, AW_ST_BUSERR,
                            AW_ST_OK};
    int       ops[6] = '{AW_OP_MASK_READ, AW_OP_MASK_CHECK, AW_OP_LEAF_READ, AW_OP_INVALID,
                         AW_OP_KV_READ, AW_OP_NONE};
    bulk.push_back(tree_job_new(8 * 64 + 3, 16, 1'b1, env.window_mask(7), TREE_MAP_FOUR,
                                "stream_append"));
    for (int i = 1; i < 3; i++)
      bulk.push_back(tree_job_new(8 * 64 + 3, 16, 1'b0, env.window_mask(7), TREE_MAP_WORDS,
                                  $sformatf("stream_%0d", i)));

    j = tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_FOUR, "urgent_line1_error");
    mask_line_error(j, 1);
    urgent.push_back(j);
    urgent.push_back(tree_job_new(3 * 64 + 5, 0, 1'b0, empty_mask(), TREE_MAP_FOUR,
                                  "urgent_t_0"));
    m = empty_mask();
    set_summary(m, 0, 0);
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, m, TREE_MAP_FOUR, "urgent_leaf_error");
    mask_line_error(j, 2);
    urgent.push_back(j);
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_FOUR, "urgent_invalid_block");
    invalid_entry(j, 2);
    urgent.push_back(j);
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_FOUR, "urgent_kv_error_block");
    kv_error(j, 2, kv_offset());
    urgent.push_back(j);
    urgent.push_back(tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_ONE, "urgent_ok"));
    reader = tree_job(bulk[0].seq, 8 * 64 + 3, 16, 1'b0, env.window_mask(1), TREE_MAP_WORDS,
                      "urgent_reader_parked");

    submit(bulk, 1'b0);
    wait_first_kv(bulk[0]);
    submit_one(reader, 1'b1);
    foreach (urgent[i]) begin
      submit_one(urgent[i], 1'b1);
      wait_job(urgent[i]);
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
    wait_idle();

    foreach (urgent[i]) begin
      expect_outcome(urgent[i], status[i], i == 5 ? 2 : 0);
      if (ops[i] != AW_OP_NONE) expect_fail_op(urgent[i], ops[i]);
    end
    foreach (bulk[i]) expect_tree(bulk[i], 8, 0);
    expect_tree(reader, 2, 0);
    if (!reader.was_parked || reader.record_cycle < bulk[0].record_cycle)
      env.error($sformatf("urgent_reader_parked %s and posted at %0d, the append of its pair at %0d",
                          reader.was_parked ? "parked" : "not parked", reader.record_cycle,
                          bulk[0].record_cycle));
    $display("TREE_PROBE_URGENT bulk records at %0d, %0d and %0d, urgent jobs from %0d to %0d",
             bulk[0].record_cycle, bulk[1].record_cycle, bulk[2].record_cycle,
             urgent[0].doorbell_cycle, urgent[$].record_cycle);
  endtask

  task automatic test_tree_probe_mix();
    aw_tb_job partials[$];
    int       first_job = env.jobs.size();
    int       owed = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    fork
      probe_watch();
    join_none
    probe_contexts(partials);

    // Every job of the contexts is built to succeed, and a tree job reads
    // at least the pages of its block
    for (int i = first_job; i < env.jobs.size(); i++)
      if (env.jobs[i].job.tree)
        owed += 1 + (env.jobs[i].job.len - env.jobs[i].mask.t < 64 * env.jobs[i].qp);
    if (probe_pages_checked < owed)
      env.error($sformatf("%0d pages of ok jobs checked for reads once, below the %0d block pages of the tree jobs",
                          probe_pages_checked, owed));
    probe_one_pair(partials);
    probe_parked_readers();
    probe_merges(partials);
    probe_urgent_errors();
    $display("TREE_PROBE_MIX %0d pages of ok jobs read once", probe_pages_checked);
  endtask
