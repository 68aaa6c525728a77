// ============================================================================
// formats.svh : NaN elements, scale range, append edges, descriptor checks
// ============================================================================

  // ---------------------------------------------------------------------------
  // Element helpers
  // ---------------------------------------------------------------------------

  // One 8-bit element of K (half 0) or V (half 1) of a token
  function automatic void kv_code(aw_tb_job j, int page, int half, int token, int dim,
                                  bit [7:0] code);
    bit [47:0] base = env.page_addr(j.seq, page) + half * env.page_bytes() / 2;
    tb_mem.write8(base + 128 * token + dim, code);
  endfunction

  // A NaN element of the variant: 0x7F or 0xFF in -F8, a BF16 NaN in -B16
  function automatic void kv_nan(aw_tb_job j, int page, int half, int token, int dim,
                                 bit negative);
    if (VARIANT == AW_VARIANT_F8) kv_code(j, page, half, token, dim, negative ? 8'hFF : 8'h7F);
    else kv_element(j, page, half, token, dim, negative ? 16'hFFC0 : BF16_NAN);
  endfunction

  function automatic void expect_nan(aw_tb_job j, bit nan_k, int dims[$]);
    int count = 0;
    if (!j.predicted) begin
      env.error($sformatf("%s was never predicted", j.name));
      return;
    end
    foreach (j.exp.nan_v[d]) count += j.exp.nan_v[d];
    if (j.exp.nan_k != nan_k)
      env.error($sformatf("%s: NaN K predicted as %0b", j.name, j.exp.nan_k));
    if (!nan_k) begin
      if (count != dims.size())
        env.error($sformatf("%s: %0d NaN V dimensions predicted, built for %0d", j.name, count,
                            dims.size()));
      foreach (dims[i])
        if (!j.exp.nan_v[dims[i]])
          env.error($sformatf("%s: no NaN predicted in V dimension %0d", j.name, dims[i]));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // NaN elements
  // ---------------------------------------------------------------------------

  // NaN V elements in valid tokens on the first and last pages, NaN K in a
  // valid token on the first page and on the last token of the last page,
  // NaN K and V in masked slots, all beside an ordinary job. In -F8 the first
  // page of the V job has a V scale of zero, which the range allows.
  task automatic test_nan_elements();
    aw_tb_job batch[$];
    aw_tb_job v_job;
    aw_tb_job k_first;
    aw_tb_job k_last;
    aw_tb_job masked;
    aw_tb_job urgent;
    int       none   [$];
    if (VARIANT == AW_VARIANT_I8) begin
      env.error("nan_elements runs in -B16 and -F8, because INT8 has no NaN");
      return;
    end
    tb_mem_cfg.set_random(100, 400, 20);

    v_job = window_job(3 * 64 - 20, 2, 1'b0, "nan_v_first_and_last_page");
    kv_nan(v_job, 0, 1, 5, 17, 1'b0);
    kv_nan(v_job, 0, 1, 63, 17, 1'b1);
    kv_nan(v_job, 2, 1, 43, 100, 1'b1);
    kv_nan(v_job, 2, 0, 50, 3, 1'b0);
    kv_nan(v_job, 2, 1, 60, 9, 1'b0);
    if (VARIANT == AW_VARIANT_F8) scale_bits(v_job, 0, to_fp32(0.005), 32'h0000_0000);
    batch.push_back(v_job);

    k_first = window_job(2 * 64 + 10, 2, 1'b0, "nan_k_first_page");
    kv_nan(k_first, 0, 0, 0, 64, 1'b0);
    batch.push_back(k_first);

    k_last = window_job(3 * 64, 2, 1'b0, "nan_k_last_token");
    kv_nan(k_last, 2, 0, 63, 127, 1'b1);
    batch.push_back(k_last);

    masked = window_job(64 + 30, 1, 1'b0, "nan_masked_slots");
    for (int t = 30; t < 64; t += 11) begin
      kv_nan(masked, 1, 0, t, t % 128, t % 2);
      kv_nan(masked, 1, 1, t, (3 * t) % 128, !(t % 2));
    end
    batch.push_back(masked);
    batch.push_back(window_job(100, 1, 1'b0, "beside_nan"));
    submit(batch, 1'b0);

    // A NaN V element in the token that an urgent job reads last
    urgent = window_job(2 * 64 + 7, 1, 1'b0, "urgent_nan_v_tail_token");
    kv_nan(urgent, 2, 1, 6, 0, 1'b0);
    submit_one(urgent, 1'b1);
    wait_idle();

    none.delete();
    expect_nan(v_job, 1'b0, '{17, 100});
    expect_nan(k_first, 1'b1, none);
    expect_nan(k_last, 1'b1, none);
    expect_nan(masked, 1'b0, none);
    expect_nan(urgent, 1'b0, '{0});
  endtask

  // ---------------------------------------------------------------------------
  // Scales at the ends of the range of the accuracy bound
  // ---------------------------------------------------------------------------

  localparam bit [31:0] SCALE_2_64 = 32'h5F80_0000;
  localparam bit [31:0] SCALE_2_M64 = 32'h1F80_0000;

  // The largest and smallest elements of the format at both signs
  function automatic bit [7:0] extreme_code(int index);
    bit [7:0] f8_codes[4] = '{8'h7E, 8'hFE, 8'h01, 8'h81};
    bit [7:0] i8_codes[4] = '{8'd127, 8'h81, 8'd1, 8'hFF};
    return VARIANT == AW_VARIANT_F8 ? f8_codes[index % 4] : i8_codes[index % 4];
  endfunction

  function automatic void v_extremes(aw_tb_job j, int page, int first_token, int tokens);
    for (int t = first_token; t < first_token + tokens; t++)
      for (int d = 0; d < 128; d++) kv_code(j, page, 1, t, d, extreme_code(d + t));
  endfunction

  // Scales of 2^-64 and 2^64 in both roles, a negative one, a single token
  // whose V scale is 2^64, V elements that a V scale of 2^-64 makes the
  // smallest terms of the row, and zero and subnormal scales
  task automatic test_scale_extremes();
    aw_tb_job batch[$];
    aw_tb_job j;
    bit [7:0] one = VARIANT == AW_VARIANT_F8 ? 8'h38 : 8'd1;
    if (VARIANT == AW_VARIANT_B16) begin
      env.error("scale_extremes runs in the 8-bit variants");
      return;
    end
    tb_mem_cfg.set_random(100, 400, 20);

    // Scores near zero, so every weight is near 1, and V at 2^64 and -2^64
    j = window_job(2 * 64, 1, 1'b0, "kscale_2_m64_vscale_2_64");
    scale_bits(j, 0, SCALE_2_M64, SCALE_2_64);
    scale_bits(j, 1, SCALE_2_M64, {1'b1, SCALE_2_64[30:0]});
    v_extremes(j, 0, 0, 64);
    batch.push_back(j);

    // Dimension 0 alone: token 10 holds the smallest positive K element, so
    // its score is about 2^55 and it takes all the weight
    j = window_job(64, 0, 1'b0, "kscale_2_64_vscale_2_m64");
    q_first_dim(j, 1.0, 0.0);
    for (int t = 0; t < 64; t++)
      k_first_dim(j, 0, t, 0.0, t == 10 ? extreme_code(2) : t == 20 ? extreme_code(3) : 0);
    scale_bits(j, 0, SCALE_2_64, SCALE_2_M64);
    v_extremes(j, 0, 10, 1);
    batch.push_back(j);

    // One token, V elements of 1 under a V scale of 2^64
    j = window_job(1, 0, 1'b0, "one_token_vscale_2_64");
    scale_bits(j, 0, SCALE_2_M64, SCALE_2_64);
    for (int d = 0; d < 128; d++) kv_code(j, 0, 1, 0, d, one);
    batch.push_back(j);

    // The smallest V elements under a V scale of 2^-64. The sign follows
    // the dimension alone, because V values that cancel within a column
    // would leave the BF16 weights' rounding larger than the bound.
    j = window_job(64 + 40, 1, 1'b0, "smallest_v_vscale_2_m64");
    for (int p = 0; p < 2; p++) begin
      scale_bits(j, p, to_fp32(0.01), SCALE_2_M64);
      for (int t = 0; t < 64; t++)
        for (int d = 0; d < 128; d++) kv_code(j, p, 1, t, d, extreme_code(2 + d % 2));
    end
    batch.push_back(j);

    // Zero and subnormal scales, the other end of the range, on query pages
    j = window_job(64 + 12, 1, 1'b0, "kscale_zero_vscale_subnormal");
    scale_bits(j, 1, 32'h0000_0000, 32'h0000_0001);
    batch.push_back(j);
    j = window_job(2 * 64 + 50, 1, 1'b0, "kscale_subnormal_vscale_zero");
    scale_bits(j, 2, 32'h807F_FFFF, 32'h8000_0000);
    batch.push_back(j);

    submit(batch, 1'b0);
    wait_idle();
    foreach (batch[i]) begin
      expect_outcome(batch[i], AW_ST_OK, batch[i].visited.size());
      if (batch[i].exp.scale_out_of_range)
        env.error($sformatf("%s: a scale was taken as outside the range", batch[i].name));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Append under zero, subnormal, infinite and NaN scales
  // ---------------------------------------------------------------------------

  // Elements that decide the first rows of the append table, then ordinary
  // values: +0, -0, subnormals, infinities, NaN of both signs, numbers
  localparam bit [15:0] APPEND_EDGES[12] = '{
      16'h0000, 16'h8000, 16'h0001, 16'h807F, 16'h7F80, 16'hFF80, 16'h7FC1, 16'hFFC0,
      16'h3F80, 16'hBF80, 16'h4396, 16'hBA83
  };

  function automatic void append_edges(aw_tb_job j);
    foreach (APPEND_EDGES[i]) begin
      tb_mem.write16(j.job.apaddr[47:0] + 2 * i, APPEND_EDGES[i]);
      tb_mem.write16(j.job.apaddr[47:0] + 256 + 2 * (127 - i), APPEND_EDGES[i]);
    end
  endfunction

  // Elements of the source that are zero or subnormal, NaN, and the others
  function automatic void source_kinds(aw_tb_job j, int half, output int zero, output int nan,
                                       output int other);
    zero  = 0;
    nan   = 0;
    other = 0;
    for (int d = 0; d < 128; d++) begin
      bit [15:0] x = tb_mem.read16(j.job.apaddr[47:0] + 256 * half + 2 * d);
      if (x[14:7] == 0) zero++;
      else if (x[14:7] == 8'hFF && x[6:0] != 0) nan++;
      else other++;
    end
  endfunction

  // Zero and subnormal scales on a visited query page, each followed by a job
  // that reads the token back, then infinite and NaN scales on a query page
  // that the mask leaves out
  task automatic test_append_zero_scales();
    aw_tb_job    jobs  [$];
    aw_tb_job    j;
    aw_tb_seq    s;
    int unsigned globals[$] = '{0};
    bit   [31:0] kscales[4] = '{32'h0000_0000, 32'h0000_0001, 32'h7F80_0000, 32'hFF80_0000};
    bit   [31:0] vscales[4] = '{32'h8000_0000, 32'h807F_FFFF, 32'h7FC0_0000, 32'hFFC0_0000};
    if (VARIANT == AW_VARIANT_B16) begin
      env.error("append_zero_scales runs in the 8-bit variants");
      return;
    end
    tb_mem_cfg.set_random(100, 400, 20);
    for (int n = 0; n < 4; n++) begin
      string name = $sformatf("append_scales_%08h_%08h", kscales[n], vscales[n]);
      if (n < 2) begin
        j = window_job(70 + 9 * n, 1, 1'b1, name);
        append_edges(j);
        scale_bits(j, 1, kscales[n], vscales[n]);
        jobs.push_back(j);
        jobs.push_back(env.make_job(j.seq, j.job.len, 1'b0, env.window_mask(1), 1'b0,
                                    {name, "_reader"}));
      end else begin
        s = env.new_seq(4);
        j = env.make_job(s, 2 * 64 + 20 * n, 1'b1, env.global_mask(globals), 1'b0, name);
        append_edges(j);
        scale_bits(j, 2, kscales[n], vscales[n]);
        jobs.push_back(j);
      end
    end
    foreach (jobs[i]) submit_one(jobs[i], i % 3 == 2);
    wait_idle();

    // Saturations as the table has them: none for a zero or subnormal
    // element, one for every other element under a zero or subnormal scale
    // (infinite product) or a NaN scale (NaN product), and under an infinite
    // K scale one for each of the two infinite and two NaN elements
    foreach (jobs[i]) begin
      int zero[2];
      int nan[2];
      int other[2];
      int want;
      j = jobs[i];
      if (!j.job.append) continue;
      for (int half = 0; half < 2; half++)
        source_kinds(j, half, zero[half], nan[half], other[half]);
      if (i < 4) want = other[0] + nan[0] + other[1] + nan[1];
      else want = 4 + other[1] + nan[1];
      if (!j.exp.append_written || j.exp.saturations != want)
        env.error($sformatf("%s: %0d saturations predicted, built for %0d", j.name,
                            j.exp.saturations, want));
    end
    if (VARIANT == AW_VARIANT_F8) begin
      // -0 under a zero scale and +0 under a negative NaN scale give 0x80
      if (jobs[0].exp.append_k[1] != 8'h80 || jobs[0].exp.append_k[0] != 8'h00)
        env.error($sformatf("%s: zeros under a zero K scale predicted as %02h and %02h",
                            jobs[0].name, jobs[0].exp.append_k[0], jobs[0].exp.append_k[1]));
      if (jobs[$].exp.append_v[127] != 8'h80)
        env.error($sformatf("%s: +0 under the V scale ffc00000 predicted as %02h", jobs[$].name,
                            jobs[$].exp.append_v[127]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Append products either side of one half
  // ---------------------------------------------------------------------------

  // The K row sweeps every element of [0.125, 0.25) under r = 3 and the V row
  // every element of [0.25, 0.5) under r = -1.5. The products fill
  // [0.375, 0.75) at the lowest exponent sum that INT8 rounding keeps, so
  // those above one half must give +1 or -1.
  localparam bit [31:0] SCALE_THIRD = 32'h3EAA_AAAB;
  localparam bit [31:0] SCALE_TWO_THIRDS = 32'h3F2A_AAAB;

  task automatic test_append_small_products();
    aw_tb_job    j;
    aw_tb_seq    s;
    int unsigned globals[$] = '{0};
    if (VARIANT != AW_VARIANT_I8) begin
      env.error("append_small_products runs in -I8");
      return;
    end

    // Query page left out of the mask, so only the append uses its scales
    s = env.new_seq(3);
    j = env.make_job(s, 2 * 64 + 40, 1'b1, env.global_mask(globals), 1'b0,
                     "append_small_products");
    scale_bits(j, 2, SCALE_THIRD, {1'b1, SCALE_TWO_THIRDS[30:0]});
    for (int d = 0; d < 128; d++) begin
      tb_mem.write16(j.job.apaddr[47:0] + 2 * d, 16'h3E00 | 16'(d));
      tb_mem.write16(j.job.apaddr[47:0] + 256 + 2 * d, 16'h3E80 | 16'(d));
    end
    submit_one(j);
    wait_idle();

    // 0.125 x 3 and 0.1875 x 3, then 0.375 x -1.5
    if (!j.exp.append_written || j.exp.append_k[0] != 8'h00 || j.exp.append_k[64] != 8'h01 ||
        j.exp.append_v[64] != 8'hFF)
      env.error($sformatf("%s: products predicted as %02h %02h and %02h", j.name,
                          j.exp.append_k[0], j.exp.append_k[64], j.exp.append_v[64]));
  endtask

  // ---------------------------------------------------------------------------
  // Append under scales above 2^127
  // ---------------------------------------------------------------------------

  // The reciprocal of 0x7F000001 is subnormal and rounds up to exactly 2^-127.
  // 0x7E18 x 2^-127 is then the E4M3 tie 0.296875, so a reciprocal one unit
  // low gives 0x29 or 0xA9 instead of the even 0x2A or 0xAA.
  localparam bit [31:0] SCALE_ABOVE_2_127 = 32'h7F00_0001;
  localparam bit [15:0] TIE_UNDER_2_M127 = 16'h7E18;

  task automatic test_append_large_scales();
    aw_tb_job    j;
    aw_tb_seq    s;
    int unsigned globals[$] = '{0};
    if (VARIANT != AW_VARIANT_F8) begin
      env.error("append_large_scales runs in -F8");
      return;
    end

    // Query page left out of the mask, so only the append uses its scales
    s = env.new_seq(3);
    j = env.make_job(s, 2 * 64 + 30, 1'b1, env.global_mask(globals), 1'b0, "append_large_scales");
    scale_bits(j, 2, SCALE_ABOVE_2_127, {1'b1, SCALE_ABOVE_2_127[30:0]});
    tb_mem.write16(j.job.apaddr[47:0], TIE_UNDER_2_M127);
    tb_mem.write16(j.job.apaddr[47:0] + 2, {1'b1, TIE_UNDER_2_M127[14:0]});
    tb_mem.write16(j.job.apaddr[47:0] + 256, TIE_UNDER_2_M127);
    submit_one(j);
    wait_idle();

    if (!j.exp.append_written || j.exp.append_k[0] != 8'h2A || j.exp.append_k[1] != 8'hAA ||
        j.exp.append_v[0] != 8'hAA)
      env.error($sformatf("%s: ties predicted as %02h %02h and %02h", j.name, j.exp.append_k[0],
                          j.exp.append_k[1], j.exp.append_v[0]));
  endtask

  // ---------------------------------------------------------------------------
  // Descriptor checks
  // ---------------------------------------------------------------------------

  // Each of the eight descriptor checks, check 7 on SCADDR above 48 bits and
  // unaligned, on both rings, with a page fault, a bus error and a good job
  // beside them. SCADDR fails only in the 8-bit variants.
  task automatic test_bad_descriptor();
    aw_tb_job jobs [$];
    int       check[$];
    aw_tb_job j;
    aw_tb_seq s;
    bit       eight_bit = VARIANT != AW_VARIANT_B16;
    tb_mem_cfg.set_random(100, 400, 20);

    j = window_job(64, 0, 1'b0, "check_1_len");
    j.job.len = 1048577;
    jobs.push_back(j);
    check.push_back(1);
    j = window_job(0, 0, 1'b1, "check_2_len_zero_append");
    jobs.push_back(j);
    check.push_back(2);
    j = window_job(64, 0, 1'b0, "check_3_tree_len_zero");
    j.job.len  = 0;
    j.job.tree = 1'b1;
    jobs.push_back(j);
    check.push_back(3);
    j = window_job(64, 0, 1'b0, "check_4_head");
    j.job.head = 8'hFF;
    jobs.push_back(j);
    check.push_back(4);
    j = window_job(64, 0, 1'b0, "check_5_scale");
    j.job.scale = 32'hFF80_0000;
    jobs.push_back(j);
    check.push_back(5);
    j = window_job(64, 0, 1'b0, "check_6_outaddr");
    j.job.outaddr += 16;
    jobs.push_back(j);
    check.push_back(6);
    j = window_job(130, 1, 1'b0, "check_7_scaddr_bit_48");
    j.job.scaddr[48] = 1'b1;
    jobs.push_back(j);
    check.push_back(eight_bit ? 7 : 0);
    j = window_job(130, 1, 1'b1, "check_7_scaddr_unaligned");
    j.job.scaddr += 32;
    jobs.push_back(j);
    check.push_back(eight_bit ? 7 : 0);
    j = window_job(64, 0, 1'b1, "check_8_apaddr");
    j.job.apaddr[63] = 1'b1;
    jobs.push_back(j);
    check.push_back(8);
    foreach (jobs[i]) jobs[i].bad_fields = check[i] != 0;

    // Statuses other than bad descriptor
    s = env.new_seq(4);
    s.invalid[1] = 1'b1;
    jobs.push_back(env.make_job(s, 3 * 64, 1'b0, env.window_mask(2), 1'b0, "page_fault"));
    check.push_back(0);
    j = window_job(2 * 64, 1, 1'b0, "q_read_error");
    tb_mem.rd_err[(j.job.qaddr[47:0]+64*9)>>6] = 1'b1;
    jobs.push_back(j);
    check.push_back(0);
    jobs.push_back(window_job(2 * 64, 1, 1'b0, "good_job"));
    check.push_back(0);

    foreach (jobs[i]) submit_one(jobs[i], i % 2 == 1);
    wait_idle();
    foreach (jobs[i]) begin
      if (check[i] != 0) begin
        expect_fail_op(jobs[i], AW_OP_DESC_CHECK);
        if (jobs[i].exp.desc_check != check[i])
          env.error($sformatf("%s fails descriptor check %0d, built for %0d", jobs[i].name,
                              jobs[i].exp.desc_check, check[i]));
      end
    end
    expect_outcome(jobs[9], AW_ST_FAULT, 1);
    expect_outcome(jobs[10], AW_ST_BUSERR, 0);
    expect_outcome(jobs[11], AW_ST_OK, 2);
    if (!eight_bit) begin
      expect_outcome(jobs[6], AW_ST_OK, 2);
      expect_outcome(jobs[7], AW_ST_OK, 2);
    end
  endtask
