// ============================================================================
// q_unaligned.svh : Q arrays that straddle a 4 KiB boundary
// ============================================================================

  // ---------------------------------------------------------------------------
  // Read addresses seen on the master port
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [47:0] addr;
    int        beats;
  } q_read_t;

  bit      q_read_watch;
  q_read_t q_read_log   [$];

  always @(posedge clk)
    if (q_read_watch && m_axi_arvalid && m_axi_arready)
      q_read_log.push_back('{m_axi_araddr, m_axi_arlen + 1});

  // ---------------------------------------------------------------------------
  // Job and check
  // ---------------------------------------------------------------------------

  function automatic aw_tb_job unaligned_q_job(int unsigned len, int w, bit append, int offset,
                                               string name);
    aw_tb_seq s = env.new_seq((len + 63) / 64 + 1);
    aw_tb_job j = env.make_job(s, len, append, env.window_mask(w), 1'b0, name, offset);
    if (j.job.qaddr[11:0] != 12'(offset) || j.job.qaddr[5:0] != 0)
      env.error($sformatf("%s: Q placed at %h, not %0d bytes past a 4 KiB boundary", name,
                          j.job.qaddr[47:0], offset));
    return j;
  endfunction

  // Every read that touches the job's Q array lies inside it, holds at most
  // 16 beats and stays within one 4 KiB page, and every line is read.
  function automatic void check_q_reads(aw_tb_job j);
    bit [47:0] base = j.job.qaddr[47:0];
    int        times_read[64];
    int        bursts = 0;
    int        short_bursts = 0;
    string     seen = "";
    string     missing = "";

    foreach (q_read_log[i]) begin
      q_read_t   r = q_read_log[i];
      bit [47:0] last = r.addr + 48'(64 * (r.beats - 1));
      if (last < base || r.addr >= base + 4096) continue;
      bursts++;
      if (r.beats < 16) short_bursts++;
      seen = {seen, $sformatf(" +%0d:%0d", int'(r.addr - base), r.beats)};
      if (r.addr < base || last + 64 > base + 4096)
        env.error($sformatf("%s: Q read of %0d beats at %h runs outside the array at %h", j.name,
                            r.beats, r.addr, base));
      if (r.beats > 16)
        env.error($sformatf("%s: Q read of %0d beats at %h", j.name, r.beats, r.addr));
      if (r.addr[47:12] != last[47:12])
        env.error($sformatf("%s: Q read of %0d beats at %h crosses 4 KiB", j.name, r.beats,
                            r.addr));
      for (int k = 0; k < r.beats; k++) begin
        bit [47:0] line = r.addr + 48'(64 * k);
        if (line >= base && line < base + 4096) times_read[int'(line-base)>>6]++;
      end
    end

    foreach (times_read[line])
      if (times_read[line] == 0) missing = {missing, $sformatf(" %0d", line)};
    if (missing != "") env.error($sformatf("%s: Q lines never read:%s", j.name, missing));
    $display("Q_UNALIGNED %s Q at %h, 4 KiB boundary after %0d lines, %0d bursts (%0d short):%s",
             j.name, base, (4096 - base[11:0]) / 64, bursts, short_bursts, seen);
  endfunction

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  // Q arrays 64, 1,984 and 4,032 bytes past a 4 KiB boundary, so the split
  // falls after 63, 33 and 1 of the 64 lines, and at random offsets. Each
  // round has four jobs of different offsets in flight over both rings,
  // with random latency and backpressure.
  task automatic test_q_unaligned();
    aw_tb_job bulk   [$];
    aw_tb_job urgent [$];
    aw_tb_job all    [$];
    int       random_offset[2];

    foreach (random_offset[i]) begin
      do random_offset[i] = 64 * $urandom_range(2, 62); while (random_offset[i] == 1984);
    end
    tb_mem_cfg.set_random(100, 400, 10);
    q_read_watch = 1'b1;

    // Three bulk jobs, then an urgent one while they run
    bulk.push_back(unaligned_q_job(3 * 64, 2, 1'b0, 64, "q64_bulk"));
    bulk.push_back(unaligned_q_job(2 * 64 + 20, 2, 1'b1, 1984, "q1984_bulk_append"));
    bulk.push_back(unaligned_q_job(40, 0, 1'b0, 4032, "q4032_bulk"));
    urgent.push_back(unaligned_q_job(4 * 64, 3, 1'b0, random_offset[0], "qrandom_urgent"));
    submit(bulk, 1'b0);
    repeat (100) @(posedge clk);
    submit(urgent, 1'b1);
    wait_idle();
    foreach (bulk[i]) all.push_back(bulk[i]);
    foreach (urgent[i]) all.push_back(urgent[i]);

    // Two urgent jobs, one opening a new page, rung with two bulk jobs
    bulk.delete();
    urgent.delete();
    bulk.push_back(unaligned_q_job(5 * 64, 4, 1'b1, random_offset[1], "qrandom_bulk_append"));
    bulk.push_back(unaligned_q_job(64, 0, 1'b0, 1984, "q1984_bulk"));
    urgent.push_back(unaligned_q_job(2 * 64 + 1, 2, 1'b1, 4032, "q4032_urgent_append_new_page"));
    urgent.push_back(unaligned_q_job(100, 1, 1'b0, 64, "q64_urgent"));
    submit(bulk, 1'b0);
    submit(urgent, 1'b1);
    wait_idle();
    foreach (bulk[i]) all.push_back(bulk[i]);
    foreach (urgent[i]) all.push_back(urgent[i]);

    q_read_watch = 1'b0;
    foreach (all[i]) check_q_reads(all[i]);
    q_read_log.delete();
  endtask
