// ============================================================================
// tree.svh : Tree jobs at the top level
// ============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  localparam int TREE_MAP_WORDS = aw_tb_cov::MAP_WORDS;
  localparam int TREE_MAP_FOUR = aw_tb_cov::MAP_FOUR;
  localparam int TREE_MAP_ONE = aw_tb_cov::MAP_ONE;
  localparam int TREE_MAP_GIVEN = aw_tb_cov::MAP_GIVEN;

  // Node 0 is the root, and node j hangs below one of nodes 0 to j - 1
  function automatic void random_parents(output int parent[]);
    parent = new[AW_TREE_T_MAX];
    parent[0] = -1;
    for (int j = 1; j < AW_TREE_T_MAX; j++) parent[j] = $urandom_range(0, j - 1);
  endfunction

  // Four distinct nodes below t where the tree has four, repeated otherwise
  function automatic void pick_nodes(int t, output int nodes[4]);
    int order[16];
    for (int j = 0; j < 16; j++) order[j] = j;
    for (int j = t - 1; j > 0; j--) begin
      int k = $urandom_range(0, j);
      int keep = order[j];
      order[j] = order[k];
      order[k] = keep;
    end
    for (int k = 0; k < 4; k++) nodes[k] = order[k % t];
  endfunction

  // Row r of head r / 4 serves node r mod 4 of the four nodes. With one node,
  // all 16 rows are heads of it. Free words set bits at and above T too,
  // which the block must ignore, and one in eight is zero.
  function automatic void tree_rows(aw_maskd m, int t, int map);
    int parent[];
    int nodes [4];
    random_parents(parent);
    pick_nodes(t < 1 ? 1 : t > AW_TREE_T_MAX ? AW_TREE_T_MAX : t, nodes);
    for (int r = 0; r < 16; r++)
      case (map)
        TREE_MAP_FOUR: m.rows[r] = aw_maskd::path_word(parent, nodes[r%4]);
        TREE_MAP_ONE: m.rows[r] = aw_maskd::path_word(parent, nodes[0]);
        default: m.rows[r] = $urandom_range(0, 7) == 0 ? 16'h0 : 16'($urandom);
      endcase
  endfunction

  // A tree job of T nodes on sequence s. TREE_MAP_GIVEN keeps the row words
  // that the caller put into the mask.
  function automatic aw_tb_job tree_job(aw_tb_seq s, int unsigned len, int t, bit append,
                                        aw_maskd m, int map, string name, bit urgent = 1'b0);
    aw_tb_job j;
    m.t = 5'(t);
    if (map != TREE_MAP_GIVEN) tree_rows(m, t, map);
    j = env.make_job(s, len, append, m, urgent, name, -1, 1'b1);
    j.tree_map = map;
    return j;
  endfunction

  // The same on a sequence of its own, with pages to spare
  function automatic aw_tb_job tree_job_new(int unsigned len, int t, bit append, aw_maskd m,
                                            int map, string name, bit urgent = 1'b0);
    return tree_job(env.new_seq((len + 63) / 64 + 1), len, t, append, m, map, name, urgent);
  endfunction

  function automatic aw_maskd dilated_mask(int n, int d);
    aw_maskd m = new();
    m.n = 8'(n);
    m.d = 8'(d);
    return m;
  endfunction

  function automatic void store_mask(aw_tb_job j);
    j.mask.store(tb_mem, j.job.maskaddr[47:0], j.job.tree);
  endfunction

  // A page of the tree block, the query page or the page before it
  function automatic int block_page(aw_tb_job j);
    if (j.job.len - j.mask.t < 64 * j.qp && $urandom_range(0, 1)) return j.qp - 1;
    return j.qp;
  endfunction

  function automatic void invalid_entry(aw_tb_job j, int page);
    j.seq.invalid[page] = 1'b1;
    tb_mem.write32(j.seq.btaddr + 4 * page, {1'b0, j.seq.ppn[page]});
  endfunction

  // The model must see the job as built: ok, the pages, and which of the
  // block pages it visits for the block alone (bit 0 the query page, bit 1
  // the page before it)
  function automatic void expect_tree(aw_tb_job j, int pages, int block_only);
    expect_outcome(j, AW_ST_OK, pages);
    if (!j.predicted) return;
    if (!j.exp.tree || j.exp.tree_t != j.mask.t)
      env.error($sformatf("%s: predicted as tree %0d with T %0d, built with T %0d", j.name,
                          j.exp.tree, j.exp.tree_t, j.mask.t));
    if (aw_tb_cov::block_only_pages(j) != block_only)
      env.error($sformatf("%s: pages %p visited for the block alone %p, built for kind %0d",
                          j.name, j.exp.visited, j.exp.block_only, block_only));
  endfunction

  // Rows that see no token of the job
  function automatic void expect_unseen(aw_tb_job j, bit [15:0] rows);
    bit [15:0] predicted = '0;
    if (!j.predicted) return;
    for (int r = 0; r < 16; r++) predicted[r] = j.exp.row_empty[r];
    if (predicted != rows)
      env.error($sformatf("%s: rows %h predicted to see no token, built for %h", j.name,
                          predicted, rows));
  endfunction

  // A row word as it acts, without the bits at and above T
  function automatic bit [15:0] acting_word(aw_maskd m, int r);
    return m.rows[r] & 16'((32'd1 << m.t) - 1);
  endfunction

  // Nothing but the record may be written by a job that fails at its mask
  function automatic void expect_record_only(aw_tb_job j);
    env.drain_log();
    if (j.append_writes != 0 || j.result_writes != 0 || j.kv_reads != 0)
      env.error($sformatf("%s: %0d append, %0d result bursts written and %0d KV reads", j.name,
                          j.append_writes, j.result_writes, j.kv_reads));
  endfunction

  // ---------------------------------------------------------------------------
  // Block positions
  // ---------------------------------------------------------------------------

  // T = 1, 4 and 16 with the block inside the query page, under each row map
  task automatic test_tree_basic();
    int       sizes[3] = '{1, 4, 16};
    int       maps [3] = '{TREE_MAP_FOUR, TREE_MAP_ONE, TREE_MAP_WORDS};
    aw_tb_job batch[$];
    aw_tb_job j;
    tb_mem_cfg.set_random(100, 400, 20);
    foreach (maps[m])
      foreach (sizes[i]) begin
        j = tree_job_new(2 * 64 + 40 + 8 * m, sizes[i], 1'b0, env.window_mask(1), maps[m],
                         $sformatf("tree_t%0d_map%0d", sizes[i], maps[m]));
        batch.push_back(j);
      end
    batch.push_back(tree_job_new(16 + 30, 16, 1'b0, env.window_mask(0), TREE_MAP_FOUR,
                                 "tree_t16_page_0"));
    batch.push_back(tree_job_new(64 + 64, 16, 1'b0, env.window_mask(1), TREE_MAP_ONE,
                                 "tree_t16_page_end"));
    foreach (batch[i]) begin
      submit_one(batch[i], i % 3 == 2);
      repeat ($urandom_range(0, 300)) @(posedge clk);
    end
    wait_idle();
    foreach (batch[i]) expect_tree(batch[i], batch[i].qp == 0 ? 1 : 2, 0);
  endtask

  // Blocks that cross into page qp - 1, with that page selected by the mask
  // or visited for the block alone, and the token fields of DR-23
  task automatic test_tree_block_boundary();
    aw_tb_job batch[$];
    aw_tb_job j;
    int       kinds[$];
    int       pages[$];
    tb_mem_cfg.set_random(100, 400, 20);

    // Nodes 0 to 10 on page 2 (alone), 11 to 15 on page 3. Row 15 sees only
    // nodes of page 3, so page 2 leaves its maximum and sum untouched.
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, env.window_mask(0), TREE_MAP_FOUR, "boundary_alone");
    j.mask.rows[15] = 16'hF800;
    store_mask(j);
    batch.push_back(j);
    kinds.push_back(2);
    pages.push_back(2);

    // Page 2 selected: a zero row sees its first 53 tokens only
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "boundary_selected");
    j.mask.rows[14] = 16'h0;
    store_mask(j);
    batch.push_back(j);
    kinds.push_back(0);
    pages.push_back(2);

    // DR-23: LEN = 64 qp + 5 with T = 5 and with T = 16, and a row of the
    // root alone, which is token 64 qp in one and token 64 qp - 11 in the other
    j = tree_job_new(64 + 5, 5, 1'b0, env.window_mask(0), TREE_MAP_WORDS, "dr23_t5");
    j.mask.rows[0] = 16'h0001;
    store_mask(j);
    batch.push_back(j);
    kinds.push_back(0);
    pages.push_back(1);
    j = tree_job_new(64 + 5, 16, 1'b0, env.window_mask(0), TREE_MAP_WORDS, "dr23_t16");
    j.mask.rows[0] = 16'h0001;
    store_mask(j);
    batch.push_back(j);
    kinds.push_back(2);
    pages.push_back(2);

    // Block from token 0 of the query page, and block ending at token 63
    batch.push_back(tree_job_new(2 * 64 + 16, 16, 1'b0, env.window_mask(0), TREE_MAP_FOUR,
                                 "block_at_page_start"));
    kinds.push_back(0);
    pages.push_back(1);
    batch.push_back(tree_job_new(3 * 64, 16, 1'b0, env.window_mask(0), TREE_MAP_ONE,
                                 "block_at_page_end"));
    kinds.push_back(0);
    pages.push_back(1);

    // One node on the query page, which only the block brings in
    batch.push_back(tree_job_new(2 * 64 + 1, 16, 1'b0, dilated_mask(1, 1), TREE_MAP_FOUR,
                                 "one_node_on_query_page"));
    kinds.push_back(1);
    pages.push_back(2);

    // The page before the block selected as a global, far from the query page
    j = tree_job_new(40 * 64 + 3, 12, 1'b0, env.global_mask('{0, 39}), TREE_MAP_ONE,
                     "global_page_before");
    batch.push_back(j);
    kinds.push_back(1);
    pages.push_back(3);

    foreach (batch[i]) begin
      submit_one(batch[i], i % 2 == 1);
      repeat ($urandom_range(0, 200)) @(posedge clk);
    end
    wait_idle();
    foreach (batch[i]) expect_tree(batch[i], pages[i], kinds[i]);
    expect_unseen(batch[0], 16'h0);
    if (batch[0].predicted && batch[0].exp.row_tokens[15] != 5)
      env.error($sformatf("%s: row 15 predicted to see %0d tokens, built for 5", batch[0].name,
                          batch[0].exp.row_tokens[15]));
    if (batch[1].predicted && batch[1].exp.row_tokens[14] != 53)
      env.error($sformatf("%s: row 14 predicted to see %0d tokens, built for 53", batch[1].name,
                          batch[1].exp.row_tokens[14]));
    for (int i = 2; i < 4; i++)
      if (batch[i].predicted && batch[i].exp.row_tokens[0] != 1)
        env.error($sformatf("%s: the root row predicted to see %0d tokens, built for 1",
                            batch[i].name, batch[i].exp.row_tokens[0]));
  endtask

  // LEN = T: the whole context is the block, on page 0
  task automatic test_tree_len_eq_t();
    aw_tb_job batch[$];
    aw_tb_job j;
    int       kinds[$];
    tb_mem_cfg.set_random(100, 400, 20);
    batch.push_back(tree_job_new(1, 1, 1'b0, env.window_mask(0), TREE_MAP_ONE, "len_t_1"));
    kinds.push_back(0);
    batch.push_back(tree_job_new(4, 4, 1'b0, empty_mask(), TREE_MAP_FOUR, "len_t_4_empty_mask"));
    kinds.push_back(1);
    batch.push_back(tree_job_new(16, 16, 1'b0, env.window_mask(0), TREE_MAP_WORDS, "len_t_16"));
    kinds.push_back(0);
    batch.push_back(tree_job_new(16, 16, 1'b0, env.global_mask('{0}), TREE_MAP_FOUR,
                                 "len_t_16_global"));
    kinds.push_back(0);

    // DR-20: a zero row word at LEN = T = 4
    j = tree_job_new(4, 4, 1'b0, env.window_mask(0), TREE_MAP_FOUR, "dr20_zero_row");
    j.mask.rows[5] = 16'h0;
    store_mask(j);
    batch.push_back(j);
    kinds.push_back(0);

    foreach (batch[i]) submit_one(batch[i], i % 2 == 0);
    wait_idle();
    foreach (batch[i]) begin
      bit [15:0] unseen = '0;
      expect_tree(batch[i], 1, kinds[i]);
      for (int r = 0; r < 16; r++) unseen[r] = acting_word(batch[i].mask, r) == 0;
      expect_unseen(batch[i], unseen);
    end
    if (batch[4].predicted && !batch[4].exp.row_empty[5])
      env.error("dr20_zero_row: row 5 predicted to see a token");
  endtask

  // A full summary over a context of 1,048,576 tokens. Every leaf line is
  // needed, one leaf word in each holds a page, and the query page is left
  // to the block in the first job and selected in the second, which reads
  // the node that the first appended.
  task automatic test_tree_full_context();
    aw_tb_seq  s = env.new_seq(16384);
    aw_maskd   m = new();
    aw_tb_job  first;
    aw_tb_job  second;
    int        parent[];
    bit [15:0] key = VARIANT == AW_VARIANT_B16 ? 16'h3F80 : 16'h3F00;
    bit [47:0] query_base;
    bit [47:0] own_base;
    longint    query_reads[$];
    longint    own_reads[$];
    int        late_query_reads = 0;
    int        bursts = env.page_bytes() / 1024;
    tb_mem_cfg.set_random(100, 400, 10);
    m.bitmap  = 1'b1;
    m.summary = '1;
    for (int i = 0; i < 256; i++)
      m.leaves.push_back(i % 8 == (i / 8) % 8 && i < 255 ? 64'h1 << ((7 * i) % 64) : 64'h0);
    first = tree_job(s, 1048576, 16, 1'b1, m, TREE_MAP_FOUR, "full_context_block_alone");
    m = new();
    m.bitmap  = 1'b1;
    m.summary = '1;
    foreach (first.mask.leaves[i]) m.leaves.push_back(first.mask.leaves[i]);
    m.leaves[255] = 64'h8000_0000_0000_0001;

    // Node 6 of the second job is the token that the first appends. Rows 0
    // to 3 see it alone in the block, rows 4 to 7 with its path, and rows 8
    // to 15 see other nodes only.
    random_parents(parent);
    for (int r = 0; r < 16; r++)
      m.rows[r] = r < 4 ? 16'h0040 : aw_maskd::path_word(parent, r < 8 ? 6 : r % 6);
    second = tree_job(s, 1048576, 7, 1'b0, m, TREE_MAP_GIVEN, "full_context_selected");

    // Q of ones and an appended K of 1.0 (-B16) or 0.5 (8-bit) give the
    // appended token a score of about 11 or 5.7, where the other tokens
    // score within a few units of zero, and its V dominates rows 0 to 7.
    // An 8-bit K of 0.5 stays below the largest code at the lowest K scale
    // that the testbench draws (0.004) and does not saturate.
    for (int offset = 0; offset < 4096; offset += 2)
      tb_mem.write16(second.job.qaddr[47:0] + offset, 16'h3F80);
    for (int d = 0; d < 128; d++) tb_mem.write16(first.job.apaddr[47:0] + 2 * d, key);

    // The urgent job is rung once the append job is accepted, so it is
    // parked behind it rather than accepted first
    submit_one(first);
    while (first.accept_cycle < 0) begin
      @(posedge clk);
      env.drain_log();
    end
    submit_one(second, 1'b1);

    // KV reads of the query page, and of page 16,320, which only the second
    // job visits
    query_base = env.page_addr(s, 16383);
    own_base = env.page_addr(s, 16320);
    while (!first.done || !second.done) begin
      @(posedge clk);
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        if (m_axi_araddr >= query_base && m_axi_araddr < query_base + 48'(env.page_bytes()))
          query_reads.push_back(tb_cycle);
        if (m_axi_araddr >= own_base && m_axi_araddr < own_base + 48'(env.page_bytes()))
          own_reads.push_back(tb_cycle);
      end
    end
    wait_idle();
    expect_tree(first, 32, 1);
    expect_tree(second, 33, 0);
    expect_start_read(first);
    expect_start_read(second);

    // The second job reads nothing of its pages before the record of the
    // first, and then the whole query page with the appended token
    foreach (query_reads[i]) late_query_reads += query_reads[i] > first.record_cycle;
    if (!second.was_parked || own_reads.size() != bursts || own_reads[0] <= first.record_cycle ||
        late_query_reads != bursts)
      env.error($sformatf("%s %s, %0d bursts of page 16320 from cycle %0d and %0d of the query page after the record of %s at %0d, built for %0d each",
                          second.name, second.was_parked ? "parked" : "not parked",
                          own_reads.size(), own_reads.size() ? own_reads[0] : -1,
                          late_query_reads, first.name, first.record_cycle, bursts));
  endtask

  // Masks that select neither block page, one that selects only the page
  // before, and faults on pages visited for the block alone
  task automatic test_tree_no_block_select();
    aw_tb_job batch[$];
    aw_tb_job j;
    aw_tb_job plain;
    aw_tb_seq s;
    int       kinds[$];
    int       pages[$];
    tb_mem_cfg.set_random(100, 400, 20);

    batch.push_back(tree_job_new(4 * 64 + 5, 16, 1'b0, env.global_mask('{0, 1}), TREE_MAP_FOUR,
                                 "globals_below_block"));
    kinds.push_back(3);
    pages.push_back(4);
    batch.push_back(tree_job_new(2 * 64 + 3, 8, 1'b0, empty_mask(), TREE_MAP_ONE,
                                 "empty_mask_across"));
    kinds.push_back(3);
    pages.push_back(2);
    batch.push_back(tree_job_new(2 * 64 + 40, 8, 1'b0, empty_mask(), TREE_MAP_WORDS,
                                 "empty_mask_inside"));
    kinds.push_back(1);
    pages.push_back(1);
    batch.push_back(tree_job_new(3 * 64 + 4, 10, 1'b0, dilated_mask(2, 1), TREE_MAP_FOUR,
                                 "dilated_below_query"));
    kinds.push_back(1);
    pages.push_back(3);
    batch.push_back(tree_job_new(6 * 64 + 20, 4, 1'b0, dilated_mask(2, 3), TREE_MAP_FOUR,
                                 "dilated_skips_block"));
    kinds.push_back(1);
    pages.push_back(3);
    foreach (batch[i]) submit_one(batch[i], i % 2 == 1);

    // The same mask without TREE visits nothing
    plain = env.make_job(env.new_seq(4), 2 * 64 + 3, 1'b0, empty_mask(), 1'b0,
                         "empty_mask_without_tree");
    submit_one(plain);
    wait_idle();
    foreach (batch[i]) expect_tree(batch[i], pages[i], kinds[i]);
    expect_outcome(plain, AW_ST_OK, 0);

    // An invalid entry and a KV read error on the pages of the block alone
    s = env.new_seq(5);
    s.invalid[2] = 1'b1;
    batch.delete();
    batch.push_back(tree_job(s, 3 * 64 + 5, 16, 1'b1, empty_mask(), TREE_MAP_FOUR,
                             "fault_page_before_block_append"));
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_WORDS, "kv_error_query_page");
    kv_error(j, 3, env.page_bytes() / 2 + 64);
    batch.push_back(j);
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, dilated_mask(1, 1), TREE_MAP_WORDS,
                     "fault_query_page");
    invalid_entry(j, 3);
    batch.push_back(j);
    submit(batch, 1'b0);
    wait_idle();
    expect_outcome(batch[0], AW_ST_FAULT, 0);
    expect_outcome(batch[1], AW_ST_BUSERR, 1);
    expect_outcome(batch[2], AW_ST_FAULT, 1);
    expect_fail_op(batch[0], AW_OP_INVALID);
    expect_fail_op(batch[1], AW_OP_KV_READ);
    expect_fail_op(batch[2], AW_OP_INVALID);
    expect_record_only(batch[0]);

    // Both block pages of the first two jobs are visited for the block
    // alone, and only the query page of the third
    foreach (batch[i])
      if (batch[i].predicted && aw_tb_cov::block_only_pages(batch[i]) != (i == 2 ? 1 : 3))
        env.error($sformatf("%s: pages %p visited for the block alone %p, built for kind %0d",
                            batch[i].name, batch[i].exp.visited, batch[i].exp.block_only,
                            i == 2 ? 1 : 3));
  endtask

  // ---------------------------------------------------------------------------
  // Appends
  // ---------------------------------------------------------------------------

  // Appends of the last node: inside the query page, opening a new page,
  // at LEN = T = 1, with an empty mask and into slot 63. A read job on the
  // first pair reads the appended node back.
  task automatic test_tree_append();
    aw_tb_job batch[$];
    aw_tb_job first;
    aw_tb_job reader;
    aw_tb_job j;
    int       pages[6] = '{2, 2, 2, 1, 2, 3};
    int       kinds[6] = '{0, 0, 2, 0, 3, 0};
    tb_mem_cfg.set_random(100, 400, 20);
    first = tree_job_new(2 * 64 + 20, 4, 1'b1, env.window_mask(1), TREE_MAP_FOUR,
                         "append_inside");
    reader = tree_job(first.seq, 2 * 64 + 20, 4, 1'b0, env.window_mask(1), TREE_MAP_GIVEN,
                      "append_inside_reader");
    foreach (first.mask.rows[r]) reader.mask.rows[r] = first.mask.rows[r];
    store_mask(reader);
    batch.push_back(first);
    batch.push_back(reader);
    batch.push_back(tree_job_new(3 * 64 + 1, 4, 1'b1, env.window_mask(0), TREE_MAP_FOUR,
                                 "append_new_page"));
    j = tree_job_new(1, 1, 1'b1, env.window_mask(0), TREE_MAP_GIVEN, "append_len_t_1");
    for (int r = 0; r < 16; r++) j.mask.rows[r] = 16'(r % 2);
    store_mask(j);
    batch.push_back(j);
    batch.push_back(tree_job_new(5 * 64 + 10, 12, 1'b1, empty_mask(), TREE_MAP_ONE,
                                 "append_empty_mask"));
    batch.push_back(tree_job_new(3 * 64, 16, 1'b1, env.window_mask(2), TREE_MAP_WORDS,
                                 "append_slot_63"));
    submit(batch, 1'b0);
    wait_idle();
    foreach (batch[i]) begin
      expect_tree(batch[i], pages[i], kinds[i]);
      if (batch[i].predicted && batch[i].job.append && !batch[i].exp.append_written)
        env.error($sformatf("%s: append not predicted", batch[i].name));
    end
    if (reader.record_cycle < first.record_cycle)
      env.error("append_inside_reader posted before the append it reads");
    expect_unseen(batch[3], 16'h5555);
  endtask

  // One tree appended node by node, each job with its own LEN, T and row
  // words, on both rings at once. The jobs of a pair run in ring order.
  task automatic node_chain(int unsigned len0, int nodes, aw_maskd base, bit urgent,
                            string name, ref aw_tb_job chain[$]);
    aw_tb_seq s = env.new_seq((len0 + nodes + 63) / 64 + 1);
    int       parent[];
    random_parents(parent);
    for (int n = 1; n <= nodes; n++) begin
      aw_maskd m = new();
      m.win_en = base.win_en;
      m.w = base.w;
      for (int r = 0; r < 16; r++) begin
        int node = n - 1 - r % 4;
        m.rows[r] = node < 0 ? 16'h0 : aw_maskd::path_word(parent, node);
      end
      chain.push_back(tree_job(s, len0 + n, n, 1'b1, m, TREE_MAP_GIVEN,
                               $sformatf("%s_node_%0d", name, n - 1), urgent));
    end
  endtask

  task automatic test_tree_node_jobs();
    aw_tb_job bulk[$];
    aw_tb_job urgent[$];
    int       parked = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    node_chain(2 * 64 + 50, 16, env.window_mask(1), 1'b0, "bulk_tree", bulk);
    node_chain(5 * 64 + 61, 5, empty_mask(), 1'b1, "urgent_tree", urgent);
    submit(bulk, 1'b0);
    submit(urgent, 1'b1);
    wait_idle();
    // Every bulk job visits pages 1 and 2 or 2 and 3. The urgent jobs
    // visit page 5 for the block alone until the block reaches page 6.
    foreach (bulk[i]) begin
      expect_tree(bulk[i], 2, 0);
      if (i > 0 && bulk[i].record_cycle <= bulk[i-1].record_cycle)
        env.error($sformatf("%s posted before %s", bulk[i].name, bulk[i-1].name));
      parked += bulk[i].was_parked;
    end
    foreach (urgent[i]) begin
      expect_tree(urgent[i], i < 3 ? 1 : 2, i < 3 ? 1 : 3);
      if (i > 0 && urgent[i].record_cycle <= urgent[i-1].record_cycle)
        env.error($sformatf("%s posted before %s", urgent[i].name, urgent[i-1].name));
      parked += urgent[i].was_parked;
    end
    $display("TREE_NODE_JOBS %0d and %0d node jobs, %0d predicted after the node before", bulk.size(),
             urgent.size(), parked);
    if (parked == 0) env.error("no node job waited for the node before it");
  endtask

  // ---------------------------------------------------------------------------
  // Rows that see nothing, and hidden NaN
  // ---------------------------------------------------------------------------

  task automatic test_tree_zero_row();
    aw_tb_job  batch[$];
    bit [15:0] unseen[$];
    int        pages[$];
    int        kinds[$];
    aw_tb_job  j;
    tb_mem_cfg.set_random(100, 400, 20);
    env.poison_tail = 1'b1;

    j = tree_job_new(4, 4, 1'b0, env.window_mask(0), TREE_MAP_FOUR, "zero_row_len_t");
    j.mask.rows[5] = 16'h0;
    store_mask(j);
    batch.push_back(j);
    unseen.push_back(16'h0020);
    pages.push_back(1);
    kinds.push_back(0);

    j = tree_job_new(16, 16, 1'b0, env.window_mask(0), TREE_MAP_GIVEN, "all_rows_zero_len_t");
    batch.push_back(j);
    unseen.push_back(16'hFFFF);
    pages.push_back(1);
    kinds.push_back(0);

    j = tree_job_new(2 * 64 + 30, 8, 1'b0, env.window_mask(2), TREE_MAP_WORDS,
                     "zero_rows_see_context");
    for (int r = 0; r < 4; r++) j.mask.rows[r] = 16'h0;
    store_mask(j);
    batch.push_back(j);
    unseen.push_back(16'h0);
    pages.push_back(3);
    kinds.push_back(0);

    j = tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_GIVEN, "all_rows_zero_two_pages");
    batch.push_back(j);
    unseen.push_back(16'hFFFF);
    pages.push_back(2);
    kinds.push_back(3);

    // Every row sees nothing on page 2 and some node on page 3
    j = tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_GIVEN, "nothing_on_first_page");
    for (int r = 0; r < 16; r++) j.mask.rows[r] = 16'h0800 << (r % 5);
    store_mask(j);
    batch.push_back(j);
    unseen.push_back(16'h0);
    pages.push_back(2);
    kinds.push_back(3);

    // The page before selected, the query page for the block alone
    j = tree_job_new(3 * 64 + 40, 8, 1'b0, dilated_mask(1, 1), TREE_MAP_FOUR,
                     "zero_rows_block_alone_query");
    for (int r = 8; r < 16; r++) j.mask.rows[r] = 16'h0;
    store_mask(j);
    batch.push_back(j);
    unseen.push_back(16'h0);
    pages.push_back(2);
    kinds.push_back(1);

    // Every row empty beside a row word with only bits at and above T
    j = tree_job_new(5, 5, 1'b0, empty_mask(), TREE_MAP_GIVEN, "words_above_t");
    for (int r = 0; r < 16; r++) j.mask.rows[r] = 16'hFFE0;
    store_mask(j);
    batch.push_back(j);
    unseen.push_back(16'hFFFF);
    pages.push_back(1);
    kinds.push_back(1);

    foreach (batch[i]) submit_one(batch[i], i % 2 == 1);
    wait_idle();
    env.poison_tail = 1'b0;
    foreach (batch[i]) begin
      expect_tree(batch[i], pages[i], kinds[i]);
      expect_unseen(batch[i], unseen[i]);
    end
  endtask

  // NaN in K and V of tokens that no row sees: a node of the block that no
  // row word names, and a token before the block on a page visited for the
  // block alone. Then a NaN V element of a node that rows 0 to 3 see, and a
  // NaN K element of a node that rows 8 to 11 see. INT8 has no NaN.
  task automatic test_tree_hidden_nan();
    aw_tb_job j;
    aw_tb_job batch[$];
    if (VARIANT == AW_VARIANT_I8) begin
      env.error("tree_hidden_nan runs in -B16 and -F8, because INT8 has no NaN");
      return;
    end
    tb_mem_cfg.set_random(100, 400, 20);

    j = tree_job_new(64 + 40, 8, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "nan_unnamed_node");
    for (int r = 0; r < 16; r++) j.mask.rows[r][3] = 1'b0;
    store_mask(j);
    kv_nan(j, 1, 0, 35, 5, 1'b0);
    kv_nan(j, 1, 1, 35, 7, 1'b1);
    kv_nan(j, 1, 1, 35, 100, 1'b0);
    batch.push_back(j);

    j = tree_job_new(3 * 64 + 5, 16, 1'b0, env.window_mask(0), TREE_MAP_FOUR,
                     "nan_before_block_alone");
    kv_nan(j, 2, 0, 10, 0, 1'b0);
    kv_nan(j, 2, 1, 10, 64, 1'b0);
    kv_nan(j, 2, 1, 52, 127, 1'b1);
    batch.push_back(j);

    j = tree_job_new(64 + 40, 8, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "nan_v_some_rows");
    for (int r = 0; r < 16; r++) j.mask.rows[r][5] = r < 4;
    store_mask(j);
    kv_nan(j, 1, 1, 37, 9, 1'b0);
    batch.push_back(j);

    j = tree_job_new(64 + 40, 8, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "nan_k_some_rows");
    for (int r = 0; r < 16; r++) j.mask.rows[r][6] = r >= 8 && r < 12;
    store_mask(j);
    kv_nan(j, 1, 0, 38, 20, 1'b1);
    batch.push_back(j);

    foreach (batch[i]) submit_one(batch[i], i % 2 == 0);
    wait_idle();
    foreach (batch[i]) begin
      expect_outcome(batch[i], AW_ST_OK, 2);
      if (!batch[i].predicted) continue;
      for (int r = 0; r < 16; r++) begin
        int  dims = 0;
        bit  want_k = i == 3 && r >= 8 && r < 12;
        for (int d = 0; d < 128; d++) dims += batch[i].exp.row_nan_v[r][d];
        if (batch[i].exp.row_nan_k[r] != want_k)
          env.error($sformatf("%s: row %0d NaN K predicted as %0d", batch[i].name, r,
                              batch[i].exp.row_nan_k[r]));
        if (i == 2 ? dims != (r < 4) || (r < 4 && !batch[i].exp.row_nan_v[r][9]) : dims != 0)
          env.error($sformatf("%s: row %0d has %0d NaN V dimensions predicted", batch[i].name, r,
                              dims));
      end
      if (i < 2 && !batch[i].hidden_nan)
        env.error($sformatf("%s: no NaN found in a token that no row sees", batch[i].name));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Special values in tokens that some rows see
  // ---------------------------------------------------------------------------

  // Rows that must come out exactly as the model predicts them, and rows
  // whose values the model leaves undefined
  function automatic void expect_rows(aw_tb_job j, bit [15:0] nan_k, bit [15:0] nan_v,
                                      int dim, bit [15:0] undefined);
    if (!j.predicted) begin
      env.error($sformatf("%s was never predicted", j.name));
      return;
    end
    for (int r = 0; r < 16; r++) begin
      int dims = 0;
      for (int d = 0; d < 128; d++) dims += j.exp.row_nan_v[r][d];
      if (j.exp.row_nan_k[r] != nan_k[r])
        env.error($sformatf("%s: row %0d NaN K predicted as %0d, built for %0d", j.name, r,
                            j.exp.row_nan_k[r], nan_k[r]));
      if (!nan_k[r] && (dims != nan_v[r] || (nan_v[r] && !j.exp.row_nan_v[r][dim])))
        env.error($sformatf("%s: row %0d has %0d NaN V dimensions predicted, built for %0d",
                            j.name, r, dims, nan_v[r]));
      if (j.exp.row_out_of_range[r] != (undefined[r] | j.rows_undefined[r]))
        env.error($sformatf("%s: row %0d predicted %s the range, built %s it", j.name, r,
                            j.exp.row_out_of_range[r] ? "outside" : "inside",
                            undefined[r] | j.rows_undefined[r] ? "outside" : "inside"));
    end
  endfunction

  // Rows 0 to 7 see nodes 0 to 2 on page 2, which is visited for the block
  // alone, and rows 8 to 15 only nodes of page 3
  function automatic aw_tb_job split_rows_job(string name);
    aw_tb_job j = tree_job_new(3 * 64 + 5, 16, 1'b0, env.window_mask(0), TREE_MAP_GIVEN, name);
    for (int r = 0; r < 16; r++) j.mask.rows[r] = r < 8 ? 16'h0007 : 16'hF800;
    store_mask(j);
    return j;
  endfunction

  // DR-33: a NaN at dimension 7 of node 1, which rows 1 to 15 see and row 0
  // does not. The same with NaN K, and with a NaN on a page visited for the
  // block alone that rows 8 to 15 do not see. In -B16, infinities in the V
  // and K of nodes that some rows see leave those rows undefined (DR-34).
  // INT8 holds neither, so -I8 puts a NaN V scale and an infinite K scale
  // on that page instead.
  task automatic test_tree_partial_nan();
    aw_tb_job  jobs[$];
    bit [15:0] nan_k[$];
    bit [15:0] nan_v[$];
    int        dims[$];
    bit [15:0] undefined[$];
    aw_tb_job  j;
    tb_mem_cfg.set_random(100, 400, 20);
    if (VARIANT != AW_VARIANT_I8) begin
      j = tree_job_new(130, 2, 1'b0, env.window_mask(0), TREE_MAP_GIVEN, "dr33_nan_v");
      for (int r = 0; r < 16; r++) j.mask.rows[r] = r == 0 ? 16'h0001 : 16'h0003;
      store_mask(j);
      kv_nan(j, 2, 1, 1, 7, 1'b0);
      jobs.push_back(j);
      nan_k.push_back(16'h0);
      nan_v.push_back(16'hFFFE);
      dims.push_back(7);
      undefined.push_back(16'h0);

      j = tree_job_new(130, 2, 1'b0, env.window_mask(0), TREE_MAP_GIVEN, "dr33_nan_k");
      for (int r = 0; r < 16; r++) j.mask.rows[r] = r == 0 ? 16'h0001 : 16'h0003;
      store_mask(j);
      kv_nan(j, 2, 0, 1, 90, 1'b1);
      jobs.push_back(j);
      nan_k.push_back(16'hFFFE);
      nan_v.push_back(16'h0);
      dims.push_back(0);
      undefined.push_back(16'h0);

      j = split_rows_job("nan_v_block_alone_page");
      kv_nan(j, 2, 1, 54, 30, 1'b0);
      jobs.push_back(j);
      nan_k.push_back(16'h0);
      nan_v.push_back(16'h00FF);
      dims.push_back(30);
      undefined.push_back(16'h0);
    end
    if (VARIANT == AW_VARIANT_B16) begin
      j = tree_job_new(130, 2, 1'b0, env.window_mask(0), TREE_MAP_GIVEN, "dr34_inf_v");
      for (int r = 0; r < 16; r++) j.mask.rows[r] = r == 0 ? 16'h0001 : 16'h0003;
      store_mask(j);
      kv_element(j, 2, 1, 1, 5, BF16_POS_INF);
      j.rows_undefined = 16'hFFFE;
      jobs.push_back(j);
      nan_k.push_back(16'h0);
      nan_v.push_back(16'h0);
      dims.push_back(0);
      undefined.push_back(16'h0);

      j = split_rows_job("inf_k_block_alone_page");
      kv_element(j, 2, 0, 55, 3, BF16_NEG_INF);
      j.rows_undefined = 16'h00FF;
      jobs.push_back(j);
      nan_k.push_back(16'h0);
      nan_v.push_back(16'h0);
      dims.push_back(0);
      undefined.push_back(16'h0);
    end
    if (VARIANT != AW_VARIANT_B16) begin
      j = split_rows_job("nan_v_scale_block_alone_page");
      scale_bits(j, 2, to_fp32(0.005), FP32_NAN);
      jobs.push_back(j);
      nan_k.push_back(16'h0);
      nan_v.push_back(16'h0);
      dims.push_back(0);
      undefined.push_back(16'h00FF);

      j = split_rows_job("inf_k_scale_block_alone_page");
      scale_bits(j, 2, FP32_POS_INF, to_fp32(0.005));
      jobs.push_back(j);
      nan_k.push_back(16'h0);
      nan_v.push_back(16'h0);
      dims.push_back(0);
      undefined.push_back(16'h00FF);
    end
    foreach (jobs[i]) submit_one(jobs[i], i % 2 == 1);
    wait_idle();
    // LEN 130 puts the block on page 2 alone. The split rows jobs visit
    // page 2 for the block alone and select page 3.
    foreach (jobs[i]) begin
      bit single = jobs[i].job.len == 130;
      expect_tree(jobs[i], single ? 1 : 2, single ? 0 : 2);
      expect_rows(jobs[i], nan_k[i], nan_v[i], dims[i], undefined[i]);
    end
  endtask

  // DR-34: special values that no row sees leave every row inside the
  // range. Infinities in a node that no row word names and before the block
  // on a page visited for the block alone, and in the 8-bit variants NaN,
  // infinite and huge scales on a page where no row sees a token.
  task automatic test_tree_hidden_special();
    aw_tb_job jobs[$];
    aw_tb_job j;
    tb_mem_cfg.set_random(100, 400, 20);
    if (VARIANT == AW_VARIANT_B16) begin
      j = tree_job_new(64 + 40, 8, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "inf_unnamed_node");
      for (int r = 0; r < 16; r++) j.mask.rows[r][3] = 1'b0;
      store_mask(j);
      kv_element(j, 1, 0, 35, 5, BF16_POS_INF);
      kv_element(j, 1, 1, 35, 6, BF16_NEG_INF);
      jobs.push_back(j);
      j = tree_job_new(3 * 64 + 5, 16, 1'b0, env.window_mask(0), TREE_MAP_FOUR,
                       "inf_before_block_alone");
      kv_element(j, 2, 0, 7, 1, BF16_NEG_INF);
      kv_element(j, 2, 1, 40, 100, BF16_POS_INF);
      kv_element(j, 2, 1, 52, 127, BF16_MAX);
      jobs.push_back(j);
    end else begin
      bit [31:0] scales[3][2] = '{'{FP32_NAN, FP32_NAN}, '{FP32_POS_INF, 32'hFF80_0000},
                                  '{to_fp32(2.0 ** 100), to_fp32(2.0 ** -100)}};
      foreach (scales[k]) begin
        j = tree_job_new(3 * 64 + 5, 16, 1'b0, env.window_mask(0), TREE_MAP_GIVEN,
                         $sformatf("unseen_page_scales_%0d", k));
        for (int r = 0; r < 16; r++) j.mask.rows[r] = 16'h0800 << (r % 5);
        store_mask(j);
        scale_bits(j, 2, scales[k][0], scales[k][1]);
        jobs.push_back(j);
      end
    end
    foreach (jobs[i]) submit_one(jobs[i], i % 2 == 0);
    wait_idle();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_OK, 2);
      expect_rows(jobs[i], 16'h0, 16'h0, 0, 16'h0);
      if (jobs[i].predicted && jobs[i].exp.scale_out_of_range)
        env.error($sformatf("%s: predicted outside the scale range", jobs[i].name));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor and mask checks, mask line reads
  // ---------------------------------------------------------------------------

  // T of 0, 17, 31 and above LEN, with and without append, on both rings.
  // A T with TREE clear and a reserved bit above T with TREE set fail
  // mask check 1, and TREE with LEN 0 fails descriptor check 3. A header
  // read error ranks above a bad T.
  task automatic test_tree_bad_t();
    aw_tb_job jobs [$];
    int       check[$];
    aw_tb_job j;
    tb_mem_cfg.set_random(100, 400, 20);
    jobs.push_back(tree_job_new(100, 0, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "t_0"));
    check.push_back(6);
    jobs.push_back(tree_job_new(100, 17, 1'b0, env.window_mask(1), TREE_MAP_WORDS, "t_17"));
    check.push_back(6);
    jobs.push_back(tree_job_new(100, 31, 1'b1, env.window_mask(1), TREE_MAP_WORDS,
                                "t_31_append"));
    check.push_back(6);
    jobs.push_back(tree_job_new(3, 4, 1'b0, env.window_mask(0), TREE_MAP_WORDS, "t_4_len_3"));
    check.push_back(6);
    jobs.push_back(tree_job_new(15, 16, 1'b1, env.window_mask(0), TREE_MAP_WORDS,
                                "t_16_len_15_append"));
    check.push_back(6);
    jobs.push_back(tree_job_new(2 * 64 + 7, 0, 1'b1, empty_mask(), TREE_MAP_WORDS,
                                "t_0_append"));
    check.push_back(6);

    j = env.make_job(env.new_seq(3), 2 * 64 + 7, 1'b0, env.window_mask(1), 1'b0,
                     "t_5_without_tree");
    j.mask.t = 5'd5;
    store_mask(j);
    jobs.push_back(j);
    check.push_back(1);
    j = tree_job_new(2 * 64 + 7, 4, 1'b1, env.window_mask(1), TREE_MAP_WORDS,
                     "reserved_above_t_append");
    j.mask.rsvd1[5] = 1'b1;
    store_mask(j);
    jobs.push_back(j);
    check.push_back(1);

    j = tree_job_new(64, 4, 1'b0, env.window_mask(0), TREE_MAP_WORDS, "tree_len_0");
    j.job.len = 0;
    j.bad_fields = 1'b1;
    jobs.push_back(j);
    check.push_back(-3);

    j = tree_job_new(100, 0, 1'b1, env.window_mask(1), TREE_MAP_WORDS, "header_error_t_0");
    mask_line_error(j, 0);
    jobs.push_back(j);
    check.push_back(0);
    jobs.push_back(tree_job_new(16, 16, 1'b0, env.window_mask(0), TREE_MAP_WORDS, "good_t_16"));
    check.push_back(0);

    foreach (jobs[i]) submit_one(jobs[i], i % 2 == 1);
    wait_idle();
    foreach (jobs[i]) begin
      if (check[i] > 0) begin
        expect_outcome(jobs[i], AW_ST_BADDESC, 0);
        expect_fail_op(jobs[i], AW_OP_MASK_CHECK);
        if (jobs[i].predicted && jobs[i].exp.mask_check != check[i])
          env.error($sformatf("%s fails mask check %0d, built for %0d", jobs[i].name,
                              jobs[i].exp.mask_check, check[i]));
        expect_record_only(jobs[i]);
      end else if (check[i] < 0) begin
        expect_fail_op(jobs[i], AW_OP_DESC_CHECK);
        if (jobs[i].predicted && jobs[i].exp.desc_check != -check[i])
          env.error($sformatf("%s fails descriptor check %0d, built for %0d", jobs[i].name,
                              jobs[i].exp.desc_check, -check[i]));
      end
    end
    expect_outcome(jobs[9], AW_ST_BUSERR, 0);
    expect_fail_op(jobs[9], AW_OP_MASK_READ);
    expect_record_only(jobs[9]);
    expect_tree(jobs[10], 1, 0);
  endtask

  // SLVERR on line 1, the row words, of append jobs: bus error at the mask
  // header read with PAGES 0 and nothing written but the record, whether
  // BITMAP is set or not, whatever T holds and however late the line
  // returns. An error on line 2 fails only when it holds a needed leaf word,
  // and line 1 of a job without TREE is a leaf line.
  task automatic test_tree_line1_error();
    aw_tb_job jobs[$];
    aw_tb_job j;
    aw_maskd  m;
    tb_mem_cfg.set_random(100, 400, 20);

    j = tree_job_new(2 * 64 + 20, 4, 1'b1, env.window_mask(1), TREE_MAP_FOUR, "line1_bitmap_clear");
    mask_line_error(j, 1);
    jobs.push_back(j);
    m = env.window_mask(1);
    set_summary(m, 0, 2);
    j = tree_job_new(2 * 64 + 20, 8, 1'b1, m, TREE_MAP_FOUR, "line1_bitmap_set");
    mask_line_error(j, 1);
    jobs.push_back(j);
    j = tree_job_new(2 * 64 + 20, 0, 1'b1, env.window_mask(1), TREE_MAP_WORDS, "line1_bad_t");
    mask_line_error(j, 1);
    jobs.push_back(j);
    j = tree_job_new(3 * 64 + 5, 16, 1'b1, empty_mask(), TREE_MAP_ONE, "line1_late");
    mask_line_error(j, 1);
    tb_line_delay[(j.job.maskaddr[47:0]>>6)+1] = 1500;
    jobs.push_back(j);
    foreach (jobs[i]) submit_one(jobs[i], i % 2 == 1);
    wait_idle();
    tb_line_delay.delete();
    foreach (jobs[i]) begin
      expect_outcome(jobs[i], AW_ST_BUSERR, 0);
      expect_fail_op(jobs[i], AW_OP_MASK_READ);
      expect_record_only(jobs[i]);
      if (!jobs[i].line1_error) env.error($sformatf("%s: line 1 error not seen", jobs[i].name));
    end

    jobs.delete();
    j = tree_job_new(2 * 64 + 20, 4, 1'b1, env.window_mask(1), TREE_MAP_FOUR,
                     "line2_unneeded_append");
    mask_line_error(j, 2);
    jobs.push_back(j);
    m = env.window_mask(1);
    set_summary(m, 0, 1);
    j = tree_job_new(2 * 64 + 20, 4, 1'b1, m, TREE_MAP_FOUR, "line2_needed_append");
    mask_line_error(j, 2);
    jobs.push_back(j);
    j = env.make_job(env.new_seq(4), 2 * 64 + 20, 1'b1, env.window_mask(1), 1'b0,
                     "line1_without_tree_append");
    mask_line_error(j, 1);
    jobs.push_back(j);
    foreach (jobs[i]) submit_one(jobs[i], i == 1);
    wait_idle();
    expect_outcome(jobs[0], AW_ST_OK, 2);
    expect_outcome(jobs[1], AW_ST_BUSERR, 0);
    expect_fail_op(jobs[1], AW_OP_LEAF_READ);
    expect_record_only(jobs[1]);
    expect_outcome(jobs[2], AW_ST_OK, 2);
    if (jobs[0].predicted && !jobs[0].exp.append_written)
      env.error("line2_unneeded_append: append not predicted");
  endtask

  // Lines 0 to 2 + qp / 512 at qp 511, 512, 8,191 and 16,383, each read
  // once, in the bursts of the split rule. The bursts at offsets 0 and
  // 3,968 of a 4 KiB page are also held to the table of the specification.
  typedef int tree_beats_t[$];

  function automatic tree_beats_t tree_burst_table(int qp, int offset);
    tree_beats_t none;
    if (offset == 0) begin
      if (qp == 511) return '{3};
      if (qp == 512) return '{4};
      if (qp == 16383) return '{16, 16, 2};
    end else if (offset == 3968) begin
      if (qp == 511) return '{2, 1};
      if (qp == 512) return '{2, 2};
      if (qp == 16383) return '{2, 16, 16};
    end
    return none;
  endfunction

  task automatic test_tree_mask_reads();
    int          qps    [4] = '{511, 512, 8191, 16383};
    int          offsets[4];
    aw_tb_seq    seqs   [4];
    aw_tb_job    jobs   [$];
    int          job_qp [$];
    int          job_offset[$];
    aw_tb_job    j;
    aw_maskd     m;
    bit   [47:0] region;
    tb_mem_cfg.set_random(100, 400, 20);
    offsets = '{0, 3968, 128 * $urandom_range(1, 15), 128 * $urandom_range(16, 30)};
    foreach (qps[q]) seqs[q] = env.new_seq(qps[q] + 1);
    for (int bitmap = 0; bitmap < 2; bitmap++)
      foreach (offsets[o])
        foreach (qps[q]) begin
          m = empty_mask();
          if (bitmap) begin
            set_summary(m, 0, qps[q] / 64, 1'b1);
            m.leaves[0] = 64'h1;
          end
          j = tree_job(seqs[q], 64 * qps[q] + 1 + o + 4 * bitmap, 1 + $urandom_range(0, 15), 1'b0,
                       m, TREE_MAP_WORDS, $sformatf("reads_qp_%0d_offset_%0d_bitmap_%0d", qps[q],
                                                    offsets[o], bitmap));
          region = env.alloc(3 * 4096, 4096);
          j.job.maskaddr = 64'(region + 48'(offsets[o]));
          store_mask(j);
          jobs.push_back(j);
          job_qp.push_back(qps[q]);
          job_offset.push_back(offsets[o]);
          submit_one(j, (o + q) % 3 == 0);
        end
    wait_idle();
    // The block pages are visited for the block alone, and the leaf word
    // of a bitmap job selects page 0
    foreach (jobs[i]) begin
      tree_beats_t want = tree_burst_table(job_qp[i], job_offset[i]);
      bit          across = jobs[i].mask.t > jobs[i].job.len - 64 * job_qp[i];
      expect_tree(jobs[i], jobs[i].mask.bitmap + across + 1, across ? 3 : 1);
      expect_start_read(jobs[i]);
      if (aw_model::mask_read_lines(jobs[i].job) != 3 + job_qp[i] / 512)
        env.error($sformatf("%s: the model reads %0d mask lines", jobs[i].name,
                            aw_model::mask_read_lines(jobs[i].job)));
      if (want.size() != 0) begin
        string seen = "";
        string listed = "";
        foreach (jobs[i].mask_bursts[k])
          seen = {seen, $sformatf(" %0d", jobs[i].mask_bursts[k].beats)};
        foreach (want[k]) listed = {listed, $sformatf(" %0d", want[k])};
        if (seen != listed)
          env.error($sformatf("%s: mask bursts of%s beats, the table gives%s", jobs[i].name, seen,
                              listed));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random trees
  // ---------------------------------------------------------------------------

  // A tree on a sequence of its own: random T and parents, the block at any
  // position against a page boundary, a random mask or none, and any row map
  function automatic aw_tb_job random_tree_job(string name, bit urgent = 1'b0,
                                               bit allow_append = 1'b1);
    int          t = $urandom_range(1, AW_TREE_T_MAX);
    int          qp = $urandom_range(0, 9) == 0 ? $urandom_range(64, AW_PAGE_MAX) :
        $urandom_range(0, 5);
    int          v = qp == 0 ? ($urandom_range(0, 7) == 0 ? t : $urandom_range(t, 64)) :
        $urandom_range(1, 64);
    int          map = $urandom_range(TREE_MAP_WORDS, TREE_MAP_ONE);
    bit          append = allow_append && $urandom_range(0, 2) == 0;
    aw_maskd     m = $urandom_range(0, 7) == 0 ? empty_mask() : env.random_mask(qp, 4);
    return tree_job_new(64 * qp + v, t, append, m, map, name, urgent);
  endfunction

  // Faults that belong to tree jobs: line 1, a bad T, and an invalid entry
  // or a KV read error on a page of the block
  typedef enum int {
    TREE_FAULT_NONE,
    TREE_FAULT_LINE1,
    TREE_FAULT_BAD_T,
    TREE_FAULT_INVALID,
    TREE_FAULT_KV_READ
  } tree_fault_e;

  function automatic void tree_inject(aw_tb_job j, tree_fault_e fault);
    int page = block_page(j);
    case (fault)
      TREE_FAULT_LINE1: mask_line_error(j, 1);
      TREE_FAULT_BAD_T: begin
        j.mask.t = j.job.len < AW_TREE_T_MAX && $urandom_range(0, 1) ? 5'(j.job.len + 1) :
            $urandom_range(0, 1) ? 5'd0 : 5'($urandom_range(AW_TREE_T_MAX + 1, 31));
        store_mask(j);
      end
      TREE_FAULT_INVALID: invalid_entry(j, page);
      TREE_FAULT_KV_READ: kv_error(j, page, 64 * $urandom_range(0, env.page_bytes() / 64 - 1));
      default: ;
    endcase
  endfunction

  // A chain appends the nodes of one tree job by job, each job taking the
  // sequence, LEN and row words one node further
  class tree_chain;
    aw_tb_seq    seq;
    int unsigned len0;
    int          nodes = AW_TREE_T_MAX;
    int          parent[];
    aw_tb_job    last;
  endclass

  function automatic aw_tb_job chain_job(tree_chain c, string name, bit urgent);
    aw_maskd m = $urandom_range(0, 1) ? empty_mask() : env.window_mask($urandom_range(0, 2));
    int      n = ++c.nodes;
    for (int r = 0; r < 16; r++)
      m.rows[r] = aw_maskd::path_word(c.parent, r % 4 < n ? n - 1 - r % 4 : n - 1);
    c.last = tree_job(c.seq, c.len0 + n, n, 1'b1, m, TREE_MAP_FOUR, name, urgent);
    return c.last;
  endfunction

  task automatic tree_random_mix(int count, string prefix);
    tree_chain   chain = new();
    int          chained = 0;
    for (int n = 0; n < count; n++) begin
      aw_tb_job    j;
      bit          urgent = $urandom_range(0, 3) == 0;
      tree_fault_e fault = $urandom_range(0, 2) == 0 ? tree_fault_e'($urandom_range(1, 4)) :
          TREE_FAULT_NONE;
      if (chain.nodes < AW_TREE_T_MAX && !chain.last.done && $urandom_range(0, 1) == 0) begin
        j = chain_job(chain, $sformatf("%s_%0d_chain_node_%0d", prefix, n, chain.nodes), urgent);
        chained++;
      end else if ($urandom_range(0, 5) == 0) begin
        chain.len0 = 64 * $urandom_range(0, 4) + $urandom_range(0, 63);
        chain.seq = env.new_seq((chain.len0 + AW_TREE_T_MAX + 63) / 64 + 1);
        chain.nodes = 0;
        random_parents(chain.parent);
        j = chain_job(chain, $sformatf("%s_%0d_chain_node_0", prefix, n), urgent);
      end else begin
        j = random_tree_job($sformatf("%s_%0d_%s", prefix, n, fault.name()), urgent);
        tree_inject(j, fault);
      end
      submit_one(j, urgent);
      repeat ($urandom_range(0, 1500)) @(posedge clk);
    end
    wait_idle();
    $display("%s %0d of %0d jobs appended a node to a chain", prefix, chained, count);
  endtask

  task automatic tree_random_report(string tag, aw_tb_job jobs[$]);
    int statuses[4] = '{0, 0, 0, 0};
    int maps    [4] = '{0, 0, 0, 0};
    int pages = 0;
    foreach (jobs[i])
      if (jobs[i].predicted) begin
        statuses[jobs[i].exp.status]++;
        maps[jobs[i].tree_map]++;
        pages += jobs[i].exp.pages;
      end
    $display("%s %0d tree jobs: ok %0d, page fault %0d, bus error %0d, bad descriptor %0d, %0d pages, maps words %0d four nodes %0d one node %0d given %0d",
             tag, jobs.size(), statuses[0], statuses[1], statuses[2], statuses[3], pages, maps[0],
             maps[1], maps[2], maps[3]);
  endtask

  task automatic test_tree_random();
    int       first = env.jobs.size();
    aw_tb_job trees[$];
    tb_mem_cfg.set_random(100, 400, 20);
    tree_random_mix(24, "tree_random");
    for (int i = first; i < env.jobs.size(); i++) trees.push_back(env.jobs[i]);
    tree_random_report("TREE_RANDOM", trees);
  endtask

  // The random test, with tree jobs rung beside its attention and merge jobs
  task automatic test_random_with_trees();
    bit       running = 1'b1;
    aw_tb_job trees[$];
    fork
      begin
        test_random_with_merges();
        running = 1'b0;
      end
      for (int n = 0; n < 6 && running; n++) begin
        aw_tb_job    j;
        tree_fault_e fault = $urandom_range(0, 2) == 0 ? tree_fault_e'($urandom_range(1, 4)) :
            TREE_FAULT_NONE;
        repeat ($urandom_range(1000, 5000)) @(posedge clk);
        if (!running) break;
        j = random_tree_job($sformatf("random_tree_%0d_%s", n, fault.name()));
        tree_inject(j, fault);
        trees.push_back(j);
        submit_one(j, $urandom_range(0, 3) == 0);
      end
    join
    wait_idle();
    tree_random_report("RANDOM_TREES", trees);
  endtask

  // One soak job in ten is a tree job, with one fault of its own in three
  function automatic aw_tb_job soak_tree_job(int n, bit urgent);
    tree_fault_e fault = $urandom_range(0, 2) == 0 ? tree_fault_e'($urandom_range(1, 4)) :
        TREE_FAULT_NONE;
    aw_tb_job    j = random_tree_job($sformatf("soak_%0d_tree_%s", n, fault.name()), urgent);
    tree_inject(j, fault);
    return j;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Reset while a six-page tree append job reads its pages beside a job
  // visited for its block alone and an urgent tree job, then an access in
  // the first cycle after the release and a fresh append and reader
  task automatic test_tree_reset();
    aw_tb_job  batch[$];
    aw_tb_job  long_job;
    aw_tb_job  first;
    aw_tb_job  reader;
    bit [31:0] id_value;
    longint    deadline;
    tb_mem_cfg.set_random(100, 400, 20);
    long_job = tree_job_new(5 * 64 + 3, 16, 1'b1, env.window_mask(5), TREE_MAP_FOUR,
                            "abandoned_tree_append");
    batch.push_back(long_job);
    batch.push_back(tree_job_new(3 * 64 + 5, 16, 1'b0, empty_mask(), TREE_MAP_ONE,
                                 "abandoned_block_alone"));
    submit(batch, 1'b0);
    submit_one(tree_job_new(2 * 64 + 9, 12, 1'b0, env.window_mask(2), TREE_MAP_WORDS,
                            "abandoned_urgent_tree"), 1'b1);
    deadline = tb_cycle + 20000;
    while (long_job.kv_reads < 40 && !long_job.done && tb_cycle < deadline) begin
      @(posedge clk);
      env.drain_log();
    end
    $display("TREE_RESET at cycle %0d after %0d KV bursts of %s", tb_cycle, long_job.kv_reads,
             long_job.name);
    if (long_job.done || long_job.kv_reads < 40)
      env.error("the tree append job was not reading its pages at the reset");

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

    init_block();
    service_on = 1'b1;
    first = tree_job_new(3 * 64 + 5, 16, 1'b1, env.window_mask(1), TREE_MAP_FOUR,
                         "after_reset_tree_append");
    reader = tree_job(first.seq, 3 * 64 + 5, 16, 1'b0, env.window_mask(1), TREE_MAP_GIVEN,
                      "after_reset_tree_reader");
    foreach (first.mask.rows[r]) reader.mask.rows[r] = first.mask.rows[r];
    store_mask(reader);
    batch = '{first, reader};
    submit(batch, 1'b0);
    wait_idle();
    expect_tree(first, 2, 0);
    expect_tree(reader, 2, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Figures
  // ---------------------------------------------------------------------------

  // One-page and two-page tree jobs with and without append in the
  // measurement mode, the page before the block counted in P. Then the
  // urgent start of a tree job while three bulk tree jobs stream.
  task automatic test_tree_latency();
    int          lens [2] = '{64 + 36, 64 + 5};
    aw_tb_job    bulk [$];
    aw_tb_job    urgent;
    aw_maskd     m;
    tb_mem_cfg.set_measure();
    foreach (lens[p])
      for (int append = 0; append < 2; append++) begin
        aw_tb_job j = tree_job_new(lens[p] + append, 16, 1'(append), env.window_mask(0),
                                   TREE_MAP_FOUR, $sformatf("tree_latency_p%0d_append%0d", p + 1,
                                                            append));
        submit_one(j);
        wait_idle();
        expect_tree(j, p + 1, p == 0 ? 0 : 2);
        $display("TREE_LATENCY pages=%0d append=%0d cycles=%0d budget=%0d", p + 1, append,
                 j.record_cycle - j.doorbell_cycle, 520 * (p + 1) + 1500);
        if (j.record_cycle - j.doorbell_cycle > 520 * (p + 1) + 1500)
          env.error($sformatf("%s: %0d cycles above the budget of %0d", j.name,
                              j.record_cycle - j.doorbell_cycle, 520 * (p + 1) + 1500));
      end

    for (int i = 0; i < 3; i++)
      bulk.push_back(tree_job_new(6 * 64, 16, 1'b0, env.window_mask(5), TREE_MAP_FOUR,
                                  $sformatf("tree_bulk_stream_%0d", i)));
    submit(bulk, 1'b0);
    foreach (bulk[i])
      while (bulk[i].first_kv_cycle < 0 && !bulk[i].done) begin
        repeat (20) @(posedge clk);
        env.drain_log();
      end
    repeat (600) @(posedge clk);
    m = new();
    m.bitmap = 1'b1;
    m.summary[0] = 1'b1;
    m.leaves.push_back(64'h0000_0100_0000_0003);
    urgent = tree_job_new(40 * 64 + 5, 16, 1'b0, m, TREE_MAP_ONE, "tree_urgent_bitmap", 1'b1);
    submit_one(urgent, 1'b1);
    while (urgent.first_kv_cycle < 0 && !urgent.done) begin
      @(posedge clk);
      env.drain_log();
    end
    if (urgent.first_kv_cycle < 0) env.error("urgent tree job finished without a KV read");
    else begin
      $display("TREE_URGENT_START cycles=%0d budget=1000",
               urgent.first_kv_cycle - urgent.doorbell_cycle);
      if (urgent.first_kv_cycle - urgent.doorbell_cycle > 1000)
        env.error("urgent start of a tree job above 1000 cycles");
    end
    wait_idle();
  endtask

  // DR-35: one-page tree append jobs whose mask sits at offsets 0 and 3,968
  // of a 4 KiB page, so that line 2 is read in a burst of its own at
  // 3,968, with BITMAP clear and with one leaf that selects the query page
  task automatic test_tree_latency_offset();
    int offsets[2] = '{0, 3968};
    tb_mem_cfg.set_measure();
    foreach (offsets[o])
      for (int bitmap = 0; bitmap < 2; bitmap++) begin
        aw_maskd     m = env.window_mask(0);
        aw_tb_job    j;
        bit   [47:0] region = env.alloc(2 * 4096, 4096);
        if (bitmap) begin
          m = empty_mask();
          m.bitmap = 1'b1;
          m.summary[0] = 1'b1;
          m.leaves.push_back(64'h1 << 5);
        end
        j = tree_job_new(5 * 64 + 40, 16, 1'b1, m, TREE_MAP_FOUR,
                         $sformatf("tree_offset_%0d_bitmap_%0d", offsets[o], bitmap));
        j.job.maskaddr = 64'(region + 48'(offsets[o]));
        store_mask(j);
        submit_one(j);
        wait_idle();
        expect_tree(j, 1, 0);
        expect_start_read(j);
        $display("TREE_LATENCY_OFFSET offset=%0d bitmap=%0d cycles=%0d budget=%0d", offsets[o],
                 bitmap, j.record_cycle - j.doorbell_cycle, 520 + 1500);
        if (j.record_cycle - j.doorbell_cycle > 520 + 1500)
          env.error($sformatf("%s: %0d cycles above the budget of %0d", j.name,
                              j.record_cycle - j.doorbell_cycle, 520 + 1500));
      end
  endtask

  // Random trees with Q, K and V uniform in [-2, 2) over three softmax
  // scales, each row against FP64 within 2^-8
  task automatic test_tree_accuracy();
    aw_tb_job batch[$];
    int       rows = 0;
    tb_mem_cfg.set_random(100, 400, 20);
    for (int i = 0; i < 9; i++) begin
      aw_tb_job j = random_tree_job($sformatf("tree_accuracy_%0d", i), i % 3 == 0, 1'b0);
      j.job.scale = to_fp32((0.5 + (i % 3) * 0.75) / $sqrt(128.0));
      batch.push_back(j);
      if (batch.size() == 3) begin
        submit(batch, 1'b0);
        wait_idle();
        foreach (batch[k])
          if (batch[k].predicted)
            for (int r = 0; r < 16; r++) rows += !batch[k].exp.row_empty[r];
        batch.delete();
      end
    end
    $display("TREE_ACCURACY worst row error %0.3f x 2^-8 over %0d rows", env.worst_err, rows);
  endtask
