// ============================================================================
// bitmap_gap.svh : Four bitmap jobs decoding at once
// ============================================================================

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // count summary bits, those of the given groups among them
  function automatic bit [255:0] random_summary(int count, int unsigned groups[$]);
    bit [255:0] summary = '0;
    foreach (groups[i]) summary[groups[i]] = 1'b1;
    while ($countones(summary) < count) summary[$urandom_range(0, 255)] = 1'b1;
    return summary;
  endfunction

  // Leaf words that select the given pages and nothing else
  function automatic aw_maskd sparse_bitmap(bit [255:0] summary, int unsigned pages[$]);
    aw_maskd m = new();
    m.bitmap  = 1'b1;
    m.summary = summary;
    for (int i = 0; i < 256; i++)
      if (summary[i]) begin
        bit [63:0] leaf = '0;
        foreach (pages[k]) if (pages[k] / 64 == i) leaf[pages[k]%64] = 1'b1;
        m.leaves.push_back(leaf);
      end
    return m;
  endfunction

  function automatic void expect_pages(aw_tb_job j, int unsigned pages[$]);
    bit same = j.visited.size() == pages.size();
    foreach (pages[i]) if (same && j.visited[i] != pages[i]) same = 1'b0;
    if (!same) env.error($sformatf("%s visits %p, built for %p", j.name, j.visited, pages));
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  // One round: four jobs over nearly a full context rung together, so that
  // every context searches its summary at once and their leaf lines meet in
  // the mask unit. The urgent job's leaves are empty but for single pages
  // 1,147, 10,115, 13,760 and the query page, the second job has every
  // summary bit with empty leaves below the query page, the third only the
  // query page's summary bit, and the tree job 91 summary bits. The seed
  // draws LEN, the other summary bits, up to 12 single pages of the tree
  // job, which ring is rung first, whether a fifth job of four single pages
  // waits on the bulk ring, and whether the memory leaves gaps between beats.
  task automatic gap_round(int round);
    aw_tb_job    jobs   [$];
    aw_tb_job    bulk   [$];
    aw_tb_job    urgent;
    aw_maskd     m;
    int unsigned len    [5];
    int unsigned qp     [5];
    int unsigned pages  [$];
    int unsigned groups [$];
    bit [255:0]  summary;
    int          tree_pages = $urandom_range(0, 12);
    bit          urgent_first = $urandom_range(0, 3) != 0;
    bit          fifth = $urandom_range(0, 1);
    int          stall = $urandom_range(0, 1) * 5;
    string       prefix = $sformatf("gap%0d_", round);

    tb_mem_cfg.set_random(2, 60, stall);
    for (int i = 0; i < 5; i++) begin
      len[i] = $urandom_range(1048518, 1048552);
      qp[i]  = (len[i] - 1) / 64;
    end

    // Urgent: single pages in 88 groups
    pages.delete();
    pages.push_back(1147);
    pages.push_back(10115);
    pages.push_back(13760);
    pages.push_back(qp[0]);
    groups.delete();
    foreach (pages[i]) groups.push_back(pages[i] / 64);
    m      = sparse_bitmap(random_summary(88, groups), pages);
    urgent = env.make_job(env.new_seq(16384), len[0], 1'b0, m, 1'b1, {prefix, "single_pages"});
    expect_pages(urgent, pages);

    // Every group, only the query page selected
    pages.delete();
    pages.push_back(qp[1]);
    m     = sparse_bitmap('1, pages);
    bulk.push_back(env.make_job(env.new_seq(16384), len[1], 1'b0, m, 1'b0, {prefix, "all_groups"}));
    expect_pages(bulk[0], pages);

    // The query page's group alone
    pages.delete();
    pages.push_back(qp[2]);
    summary = '0;
    summary[qp[2]/64] = 1'b1;
    m = sparse_bitmap(summary, pages);
    bulk.push_back(env.make_job(env.new_seq(16384), len[2], 1'b0, m, 1'b0,
                                {prefix, "query_group"}));
    expect_pages(bulk[1], pages);

    // Tree job: 91 groups, some of them with one page each
    groups.delete();
    groups.push_back(qp[3] / 64);
    summary = random_summary(91, groups);
    pages.delete();
    for (int i = 0; i < qp[3] / 64 && pages.size() < tree_pages; i++)
      if (summary[i]) pages.push_back(64 * i + $urandom_range(0, 63));
    m = sparse_bitmap(summary, pages);
    bulk.push_back(tree_job(env.new_seq(16384), len[3], $urandom_range(1, AW_TREE_T_MAX), 1'b0, m,
                            TREE_MAP_FOUR, {prefix, "tree"}));

    // Fifth: single pages like the urgent job's, drawn anew
    groups.delete();
    groups.push_back(qp[4] / 64);
    for (int i = 0; i < 3; i++) groups.push_back($urandom_range(0, qp[4] / 64 - 1));
    pages.delete();
    foreach (groups[i]) pages.push_back(i == 0 ? qp[4] : 64 * groups[i] + $urandom_range(0, 63));
    m = sparse_bitmap(random_summary(88, groups), pages);
    if (fifth)
      jobs.push_back(env.make_job(env.new_seq(16384), len[4], 1'b0, m, 1'b0, {prefix, "fifth"}));

    $display("BITMAP_GAP round %0d: LEN %0d %0d %0d %0d, %0d tree pages, %s ring first%s, stall %0d",
             round, len[0], len[1], len[2], len[3], tree_pages, urgent_first ? "urgent" : "bulk",
             fifth ? ", fifth job" : "", stall);
    if (urgent_first) submit_one(urgent, 1'b1);
    submit(bulk, 1'b0);
    if (!urgent_first) submit_one(urgent, 1'b1);
    if (fifth) submit(jobs, 1'b0);
    wait_idle();
    foreach (bulk[i]) expect_outcome(bulk[i], AW_ST_OK, bulk[i].visited.size());
    expect_outcome(urgent, AW_ST_OK, 4);
  endtask

  // The memory answers in 2 to 60 cycles and interleaves the beats of
  // bursts with different IDs. a_pg_gap judges the wait for each next page.
  localparam int GAP_ROUNDS = 6;

  task automatic test_bitmap_gap();
    int cycles;
    if (!$value$plusargs("max_cycles=%d", cycles)) max_cycles = 30000 * GAP_ROUNDS;
    for (int round = 0; round < GAP_ROUNDS; round++) gap_round(round);
  endtask
