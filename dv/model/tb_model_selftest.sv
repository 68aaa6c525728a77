// ============================================================================
// tb_model_selftest.sv : Reference model against hand-computed cases
// ============================================================================

`timescale 1ns / 1ps

module tb_model_selftest;
  import aw_model_pkg::*;

  // ---- Layout of the test memory ----
  localparam bit [47:0] KV_BASE = 48'h0001_0000_0000;
  localparam bit [47:0] Q_ADDR = 48'h0000_0001_0000;
  localparam bit [47:0] BT_ADDR = 48'h0000_0002_0000;
  localparam bit [47:0] SC_ADDR = 48'h0000_0003_0000;
  localparam bit [47:0] MASK_ADDR = 48'h0000_0004_0000;
  localparam bit [47:0] OUT_ADDR = 48'h0000_0005_0000;
  localparam bit [47:0] AP_ADDR = 48'h0000_0006_0000;
  localparam bit [47:0] REC_ADDR = 48'h0000_0007_0000;
  localparam int HEADS = 2;
  localparam int HEAD = 1;

  aw_model model;
  int      errors;
  int      checks;

  // ---- Reporting ----
  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      $display("MISMATCH %s", what);
    end
  endfunction

  function automatic void expect_outcome(aw_expect e, bit [1:0] status, int unsigned pages,
                                         string what);
    expect_true(e.status == status && e.pages == pages, $sformatf(
                "%s: status %0d pages %0d, expected status %0d pages %0d",
                what,
                e.status,
                e.pages,
                status,
                pages
                ));
    expect_true(
        e.record[AW_REC_STATUS_LSB+:2] == status && e.record[AW_REC_PAGES_LSB+:16] == 16'(pages),
        $sformatf("%s: record %032h", what, e.record));
  endfunction

  function automatic string list_text(int unsigned pages[$]);
    string text;
    text = "";
    foreach (pages[i]) text = {text, $sformatf(" %0d", pages[i])};
    return text;
  endfunction

  function automatic void expect_pages(int unsigned got[$], int unsigned want[$], string what);
    expect_true(got == want, $sformatf(
                "%s: visited%s, expected%s", what, list_text(got), list_text(want)));
  endfunction

  // ---- Environment ----
  function automatic aw_cfg make_cfg(int variant);
    aw_cfg cfg;
    cfg          = new();
    cfg.variant  = variant;
    cfg.kv_base  = KV_BASE;
    cfg.kv_heads = HEADS;
    return cfg;
  endfunction

  function automatic aw_job make_job(int unsigned len, bit append);
    aw_job job;
    job          = new();
    job.tag      = 32'hC0DE_0000 + len;
    job.seq      = 32'd7;
    job.len      = len;
    job.append   = append;
    job.head     = 8'(HEAD);
    job.scale    = 32'h3F00_0000;
    job.qaddr    = 64'(Q_ADDR);
    job.btaddr   = 64'(BT_ADDR);
    job.scaddr   = 64'(SC_ADDR);
    job.maskaddr = 64'(MASK_ADDR);
    job.outaddr  = 64'(OUT_ADDR);
    job.apaddr   = 64'(AP_ADDR);
    return job;
  endfunction

  function automatic aw_maskd window_mask(int w);
    aw_maskd mask;
    mask        = new();
    mask.win_en = 1'b1;
    mask.w      = 8'(w);
    return mask;
  endfunction

  // Block-table entries: logical page p holds PPN 100 + p
  function automatic void map_pages(aw_mem mem, int unsigned count);
    for (int unsigned p = 0; p < count; p++) begin
      mem.write32(BT_ADDR + 48'(4 * p), 32'h8000_0000 | (100 + p));
    end
  endfunction

  function automatic bit [47:0] page_base(aw_cfg cfg, int unsigned ppn);
    return KV_BASE + ((48'(ppn) * HEADS + HEAD) << cfg.page_shift());
  endfunction

  function automatic void put_bf16(aw_mem mem, bit [47:0] addr, real value);
    mem.write16(addr, real_to_bf16(value));
  endfunction

  // Writes what a correct block would write for e
  function automatic void write_outcome(aw_mem mem, aw_expect e);
    bit [127:0] record;
    if (e.writes_results) begin
      for (int r = 0; r < 16; r++) begin
        for (int d = 0; d < 128; d++) begin
          if (e.nan_k || e.nan_v[d]) mem.write16(OUT_ADDR + 48'(256 * r + 2 * d), 16'h7FC0);
          else put_bf16(mem, OUT_ADDR + 48'(256 * r + 2 * d), e.result[r][d]);
        end
        if (e.nan_k) mem.write32(OUT_ADDR + 48'(4096 + 4 * r), 32'h7FC0_0000);
        else mem.write32(OUT_ADDR + 48'(4096 + 4 * r), real_to_fp32(e.lse[r]));
      end
    end
    if (e.zero_results) begin
      for (int i = 0; i < 64; i++) mem.write_line(OUT_ADDR + 48'(64 * i), '0, '1);
      for (int r = 0; r < 16; r++) mem.write32(OUT_ADDR + 48'(4096 + 4 * r), 32'hFF80_0000);
    end
    if (e.append_written) begin
      foreach (e.append_k[b]) mem.write8(e.append_k_addr + 48'(b), e.append_k[b]);
      foreach (e.append_v[b]) mem.write8(e.append_v_addr + 48'(b), e.append_v[b]);
    end
    record         = e.record;
    record[127:96] = 32'd1234;
    mem.write64(REC_ADDR, record[63:0]);
    mem.write64(REC_ADDR + 8, record[127:64]);
  endfunction

  function automatic bit passes(aw_mem mem, aw_cfg cfg, aw_expect e, output real worst);
    string msg;
    bit    pass;
    e.record_addr = REC_ADDR;
    pass          = model.check(mem, cfg, e, msg, worst);
    return pass;
  endfunction

  // ---- One token per row with known numbers ----
  // Q row r has q[0] = r + 1, K has k[0] = 4, the scale is 0.5, so the
  // score is 2(r + 1). One token makes the result V and the log-sum-exp the
  // score itself.
  task automatic test_one_token();
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    aw_mem    after;
    real      worst;
    bit       exact;
    mem = new();
    cfg = make_cfg(0);
    job = make_job(1, 1'b0);
    window_mask(0).store(mem, MASK_ADDR);
    map_pages(mem, 1);
    for (int r = 0; r < 16; r++) put_bf16(mem, Q_ADDR + 48'(256 * r), real'(r + 1));
    put_bf16(mem, page_base(cfg, 100), 4.0);
    for (int d = 0; d < 128; d++) begin
      put_bf16(mem, page_base(cfg, 100) + 48'(16384 + 2 * d), real'(d - 64) / 16.0);
    end
    for (int t = 1; t < 64; t++) begin
      mem.write16(page_base(cfg, 100) + 48'(256 * t), 16'h7FC0);
      mem.write16(page_base(cfg, 100) + 48'(16384 + 256 * t), 16'h7F80);
    end

    e = model.predict(mem, cfg, job, 1'b0, 1'b1, 16'd9);
    expect_outcome(e, AW_ST_OK, 1, "one token");
    expect_pages(e.visited, '{0}, "one token");
    expect_true(e.writes_results && !e.zero_results, "one token: results are written");
    exact = 1'b1;
    for (int r = 0; r < 16; r++) begin
      if (e.lse[r] != real'(2 * (r + 1))) exact = 1'b0;
      for (int d = 0; d < 128; d++) if (e.result[r][d] != real'(d - 64) / 16.0) exact = 1'b0;
    end
    expect_true(exact, "one token: results equal V and log-sum-exp equals the score");
    expect_true(e.record == {32'd0, 16'd0, 16'd1, 16'd9, 11'd0, 1'b1, 2'd0, 2'd0, job.tag},
                $sformatf("one token: record %032h", e.record));

    // The check passes on correct memory and fails on each planted fault
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst) && worst == 0.0, "one token: check of correct memory");
    after = mem.clone();
    write_outcome(after, e);
    put_bf16(after, OUT_ADDR + 48'(256 * 3 + 2 * 10), 1.0);
    expect_true(!passes(after, cfg, e, worst) && worst > 1.0,
                "one token: check finds a wrong result");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 5), 16'h7FC1);
    expect_true(!passes(after, cfg, e, worst), "one token: check finds a NaN");
    after = mem.clone();
    write_outcome(after, e);
    after.write32(OUT_ADDR + 48'(4096 + 4 * 2), real_to_fp32(6.01));
    expect_true(!passes(after, cfg, e, worst), "one token: check finds a log-sum-exp off by 2^-9");
    after = mem.clone();
    write_outcome(after, e);
    after.write32(REC_ADDR + 12, 32'd0);
    expect_true(!passes(after, cfg, e, worst), "one token: check finds CYCLES of 0");
    after = mem.clone();
    write_outcome(after, e);
    after.write8(REC_ADDR + 8, 8'd2);
    expect_true(!passes(after, cfg, e, worst), "one token: check finds a wrong page count");
  endtask

  // ---- Equal scores over two pages ----
  // K is zero, so every token has weight 1: the log-sum-exp is ln 65 and the
  // result the mean of V, (64 x 1 + 66) / 65 = 2.
  task automatic test_mean_two_pages();
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    bit       exact;
    mem = new();
    cfg = make_cfg(0);
    job = make_job(65, 1'b0);
    window_mask(1).store(mem, MASK_ADDR);
    map_pages(mem, 2);
    for (int r = 0; r < 16; r++) begin
      for (int d = 0; d < 128; d++) put_bf16(mem, Q_ADDR + 48'(256 * r + 2 * d), 1.5);
    end
    for (int t = 0; t < 64; t++) begin
      for (int d = 0; d < 128; d++) begin
        put_bf16(mem, page_base(cfg, 100) + 48'(16384 + 256 * t + 2 * d), 1.0);
      end
    end
    for (int d = 0; d < 128; d++) put_bf16(mem, page_base(cfg, 101) + 48'(16384 + 2 * d), 66.0);
    mem.write16(page_base(cfg, 101) + 48'(256), 16'h7F80);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "mean");
    exact = 1'b1;
    for (int r = 0; r < 16; r++) begin
      if (e.lse[r] - $ln(65.0) > 1.0e-12 || $ln(65.0) - e.lse[r] > 1.0e-12) exact = 1'b0;
      for (int d = 0; d < 128; d++) begin
        if (e.result[r][d] - 2.0 > 1.0e-12 || 2.0 - e.result[r][d] > 1.0e-12) exact = 1'b0;
      end
    end
    expect_true(exact, "mean: results are 2 and log-sum-exp is ln 65");
  endtask

  // ---- Visited pages ----
  task automatic test_visited();
    aw_maskd     mask;
    aw_job       job;
    int unsigned pages[$];
    mask            = new();
    mask.win_en     = 1'b1;
    mask.w          = 8'd2;
    mask.n          = 8'd3;
    mask.d          = 8'd4;
    mask.g          = 4'd2;
    mask.globals[0] = 16'd50;
    mask.globals[1] = 16'd1;
    mask.globals[2] = 16'd3;
    mask.bitmap     = 1'b1;
    mask.summary[0] = 1'b1;
    mask.leaves.push_back(64'h0000_0000_0000_0021);
    job = make_job(20 * 64, 1'b0);
    model.visited_pages(job, mask, pages);
    expect_pages(pages, '{0, 1, 5, 7, 11, 15, 17, 18, 19}, "window, dilated, global and bitmap");

    job.len = 19 * 64 + 1;
    model.visited_pages(job, mask, pages);
    expect_pages(pages, '{0, 1, 5, 7, 11, 15, 17, 18, 19}, "tail page with one token");

    job.len     = 3 * 64;
    mask.w      = 8'd255;
    mask.bitmap = 1'b0;
    model.visited_pages(job, mask, pages);
    expect_pages(pages, '{0, 1, 2}, "window wider than the context");

    job.len = 0;
    model.visited_pages(job, mask, pages);
    expect_true(pages.size() == 0, "length 0 visits no page");

    mask              = new();
    mask.bitmap       = 1'b1;
    mask.summary[3]   = 1'b1;
    mask.summary[255] = 1'b1;
    mask.leaves.push_back(64'h1);
    mask.leaves.push_back(64'h8000_0000_0000_0000);
    job.len = 1048576;
    model.visited_pages(job, mask, pages);
    expect_pages(pages, '{192, 16383}, "bitmap bit at the last page");

    mask    = new();
    mask.n  = 8'd64;
    mask.d  = 8'd64;
    job.len = 64 * 200;
    model.visited_pages(job, mask, pages);
    expect_pages(pages, '{7, 71, 135}, "dilation to near page 0");
  endtask

  // ---- Descriptor and mask checks ----
  task automatic test_bad_descriptors();
    aw_mem    mem;
    aw_cfg    cfg;
    aw_cfg    cfg_i8;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    string    names[$];
    int       check_number[13] = '{1, 2, 3, 4, 5, 5, 6, 6, 6, 6, 7, 8, 8};
    mem    = new();
    cfg    = make_cfg(0);
    cfg_i8 = make_cfg(1);
    map_pages(mem, 4);
    window_mask(3).store(mem, MASK_ADDR);

    for (int kind = 0; kind < 13; kind++) begin
      job = make_job(200, 1'b1);
      case (kind)
        0:  job.len = 1048577;
        1: begin
          job.len = 0;
          job.append = 1'b1;
        end
        2:  job.rsvd = 2'b10;
        3:  job.head = 8'(HEADS);
        4:  job.scale = 32'h7F80_0000;
        5:  job.scale = 32'hFFC0_0000;
        6:  job.qaddr = 64'(Q_ADDR) | 64'h20;
        7:  job.btaddr = 64'h0001_0000_0000_0000 | 64'(BT_ADDR);
        8:  job.maskaddr = 64'(MASK_ADDR) | 64'h40;
        9:  job.outaddr = 64'(OUT_ADDR) | 64'h4;
        10: job.scaddr = 64'(SC_ADDR) | 64'h8;
        11: job.apaddr = 64'(AP_ADDR) | 64'h10;
        12: job.apaddr = 64'h8000_0000_0000_0000;
      endcase
      e = model.predict(mem, kind == 10 ? cfg_i8 : cfg, job, 1'b0, 1'b0, 16'd3);
      if (kind == 10) begin
        aw_expect e_f8;
        e_f8 = model.predict(mem, make_cfg(AW_VARIANT_F8), job, 1'b0, 1'b0, 16'd3);
        expect_true(e_f8.status == AW_ST_BADDESC && e_f8.desc_check == 7,
                    "descriptor check 7 in -F8");
      end
      expect_outcome(e, AW_ST_BADDESC, 0, $sformatf("descriptor check %0d", kind));
      expect_true(!e.append_written && !e.writes_results && e.visited.size() == 0, $sformatf(
                  "descriptor check %0d writes nothing", kind));
      expect_true(!e.append_unchanged, $sformatf(
                  "descriptor check %0d watches no append slot", kind));
      expect_true(e.fail_op == AW_OP_DESC_CHECK && e.desc_check == check_number[kind], $sformatf(
                  "descriptor check %0d reported as check %0d", kind, e.desc_check));
    end

    // Fields that the variant or the flags do not use
    job        = make_job(200, 1'b0);
    job.scaddr = 64'hFFFF_0000_0000_0001;
    job.apaddr = 64'hFFFF_0000_0000_0001;
    e          = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd3);
    expect_outcome(e, AW_ST_OK, 4, "unused SCADDR and APADDR");

    // Mask checks
    for (int kind = 0; kind < 9; kind++) begin
      mask = window_mask(1);
      case (kind)
        0: mask.rsvd0 = 6'h1;
        1: mask.rsvd1 = 28'h800_0000;
        2: mask.rsvd2 = 64'h1;
        3: begin
          mask.n = 8'd65;
          mask.d = 8'd1;
        end
        4: mask.n = 8'd1;
        5: begin
          mask.n = 8'd1;
          mask.d = 8'd65;
        end
        6: mask.g = 4'd9;
        7: begin
          mask.g = 4'd3;
          mask.globals[2] = 16'd16384;
        end
        8: begin
          mask.g = 4'd2;
          mask.globals[2] = 16'hFFFF;
          mask.d = 8'd200;
        end
      endcase
      mask.store(mem, MASK_ADDR);
      job = make_job(200, 1'b1);
      e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd3);
      if (kind == 8) expect_outcome(e, AW_ST_OK, 3, "ignored GLOBAL and D");
      else begin
        expect_outcome(e, AW_ST_BADDESC, 0, $sformatf("mask check %0d", kind));
        expect_true(e.append_unchanged && !e.append_written, $sformatf(
                    "mask check %0d leaves the append slot", kind));
      end
    end

    // Length 0 reads no mask
    mem.rd_err[MASK_ADDR[47:6]] = 1'b1;
    job = make_job(0, 1'b0);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd3);
    expect_outcome(e, AW_ST_OK, 0, "length 0");
    expect_true(e.zero_results && !e.writes_results, "length 0 writes zeros");

    // Descriptor read error
    e = model.predict(mem, cfg, make_job(200, 1'b0), 1'b1, 1'b1, 16'd77);
    expect_outcome(e, AW_ST_BUSERR, 0, "descriptor read error");
    expect_true(e.record[31:0] == 0 && e.record[63:48] == 16'd77 && e.record[36],
                "descriptor read error: TAG 0, ring and index kept");
  endtask

  // ---- Program order of errors ----
  task automatic test_fault_order();
    aw_mem    mem;
    aw_mem    base;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    base = new();
    cfg  = make_cfg(0);
    job  = make_job(116 * 64, 1'b0);
    window_mask(20).store(base, MASK_ADDR);
    map_pages(base, 116);

    // Invalid entry at page 115, SLVERR in page 104's V half: visited pages
    // are 95 to 115, so page 104 is ordinal 9.
    mem = base.clone();
    mem.write32(BT_ADDR + 4 * 115, 32'd0);
    mem.rd_err[(page_base(cfg, 204)+48'h5000)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 9, "bus error before a later fault");
    expect_true(e.out_unchanged && !e.writes_results, "bus error: results untouched");

    mem = base.clone();
    mem.write32(BT_ADDR + 4 * 104, 32'h0000_00CC);
    mem.rd_err[page_base(cfg, 215)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_FAULT, 9, "fault before a later bus error");

    // A block-table line fails at its first visited entry (page 96)
    mem = base.clone();
    mem.rd_err[(BT_ADDR+4*100)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 1, "block-table line error");

    // A line of the same table that no visited page needs
    mem = base.clone();
    mem.rd_err[(BT_ADDR+4*40)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 21, "unused block-table line");

    // Result write error keeps the full page count
    mem = base.clone();
    mem.wr_err[(OUT_ADDR+4096)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 21, "result write error");
    expect_true(!e.writes_results && !e.out_unchanged, "result write error: results unchecked");

    // Control reads: mask line 1, Q, then a bad mask before Q
    mem = base.clone();
    mem.rd_err[(MASK_ADDR+64)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 21, "mask line 1 error without a needed leaf");
    mem = base.clone();
    mem.rd_err[(Q_ADDR+4032)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "Q error");
    mem.write8(MASK_ADDR, 8'h05);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BADDESC, 0, "bad mask before the Q error");
  endtask

  // ---- Leaf lines ----
  task automatic test_leaf_lines();
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    mem = new();
    cfg = make_cfg(0);
    mask = new();
    mask.bitmap = 1'b1;
    for (int i = 0; i < 10; i++) begin
      mask.summary[i] = 1'b1;
      mask.leaves.push_back(64'h1 << i);
    end
    mask.store(mem, MASK_ADDR);
    map_pages(mem, 640);
    mem.rd_err[(MASK_ADDR+128)>>6] = 1'b1;

    // Eight summary bits up to the query page need line 1 alone
    job = make_job(8 * 64 * 64, 1'b0);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 8, "leaf line 2 not needed");
    job = make_job(8 * 64 * 64 + 1, 1'b0);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "leaf line 2 needed");

    // Line 1 comes with the header and fails only a job that needs a leaf
    mem.rd_err.delete((MASK_ADDR+128)>>6);
    mem.rd_err[(MASK_ADDR+64)>>6] = 1'b1;
    job = make_job(64, 1'b0);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "leaf line 1 needed");
  endtask

  function automatic string burst_text(aw_job job);
    bit    [47:0] addrs[$];
    int           beats[$];
    string        text;
    aw_model::mask_read_bursts(job, addrs, beats);
    text = "";
    foreach (addrs[i]) text = {text, $sformatf(" %012h+%0d", addrs[i], beats[i])};
    return text;
  endfunction

  // ---- Mask lines of the start read ----
  // Summary bits 0 to 3 and 20 to 31 are set, so leaf words 4 to 15 belong
  // to summary bits above the query page's group for qp below 1,280.
  task automatic test_mask_lines();
    aw_mem    mem;
    aw_mem    base;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    aw_expect clean;
    int       lines;

    job = make_job(0, 1'b0);
    expect_true(aw_model::mask_read_lines(job) == 0, "LEN 0 reads no mask line");
    job.len = 1;
    expect_true(aw_model::mask_read_lines(job) == 2, "qp 0 reads lines 0 and 1");
    job.len = 512 * 64;
    expect_true(aw_model::mask_read_lines(job) == 2, "qp 511 reads lines 0 and 1");
    job.len = 512 * 64 + 1;
    expect_true(aw_model::mask_read_lines(job) == 3, "qp 512 reads lines 0 to 2");
    job.len = 1048576;
    expect_true(aw_model::mask_read_lines(job) == 33, "qp 16,383 reads lines 0 to 32");

    // Burst split: 16 lines, 4 KiB boundaries, the last line
    expect_true(burst_text(job) == " 000000040000+16 000000040400+16 000000040800+1",
                $sformatf("33 lines from a 4 KiB boundary:%s", burst_text(job)));
    job.maskaddr = 64'(MASK_ADDR + 4096 - 128);
    expect_true(burst_text(job) == " 000000040f80+2 000000041000+16 000000041400+15",
                $sformatf("33 lines from 128 bytes below a boundary:%s", burst_text(job)));
    job.maskaddr = 64'(MASK_ADDR + 1024 + 128);
    expect_true(burst_text(job) == " 000000040480+16 000000040880+16 000000040c80+1",
                $sformatf("33 lines inside one page:%s", burst_text(job)));
    job.len      = 1;
    job.maskaddr = 64'(48'hFFFF_FFFF_FF80);
    expect_true(burst_text(job) == " ffffffffff80+2", $sformatf("two lines at the top:%s",
                                                                 burst_text(job)));
    job.len = 0;
    expect_true(burst_text(job) == "", "LEN 0 issues no mask burst");

    base = new();
    cfg  = make_cfg(0);
    mask = new();
    mask.bitmap = 1'b1;
    for (int i = 0; i < 32; i++) begin
      if (i < 4 || i >= 20) begin
        mask.summary[i] = 1'b1;
        mask.leaves.push_back(64'h1 << i);
      end
    end
    mask.store(base, MASK_ADDR);
    map_pages(base, 2048);

    // qp 700 reads lines 0 to 2, and needs only line 1
    job   = make_job(700 * 64 + 5, 1'b0);
    clean = model.predict(base, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(clean, AW_ST_OK, 4, "qp 700 with four leaf words");
    mem = base.clone();
    mem.rd_err[(MASK_ADDR+128)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 4, "leaf line 2 read but not needed");
    mem.rd_err[(MASK_ADDR+64)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "leaf line 1 needed at qp 700");
    expect_true(e.fail_op == AW_OP_LEAF_READ, "leaf line 1 error is a leaf read");

    // qp 1,400 reaches summary bit 21, whose leaf word 5 sits in line 1
    job = make_job(1400 * 64 + 1, 1'b0);
    mem = base.clone();
    mem.rd_err[(MASK_ADDR+128)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 6, "qp 1,400 needs line 1 alone");

    // qp 1,600 reaches summary bit 25, leaf word 9 in line 2
    job = make_job(1600 * 64 + 1, 1'b0);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "qp 1,600 needs line 2");

    // BITMAP clear: no leaf line counts, whatever the query page
    mem.write8(MASK_ADDR, 8'h01);
    mem.rd_err[(MASK_ADDR+64)>>6] = 1'b1;
    mem.rd_err[(MASK_ADDR+192)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "BITMAP clear ignores leaf line errors");

    // A dump lists every line of the start read
    model.collect = 1'b1;
    e = model.predict(base, cfg, job, 1'b0, 1'b0, 16'd0);
    model.collect = 1'b0;
    lines = 0;
    for (int i = 0; i < 40; i++) lines += model.touched.exists((MASK_ADDR >> 6) + i);
    expect_true(lines == 5, $sformatf("qp 1,600 touches %0d mask lines, expected 5", lines));
  endtask

  // ---- Subnormal K and V scales ----
  // Each subnormal scale must give the prediction of a zero scale
  function automatic bit same_prediction(aw_expect a, aw_expect b);
    if (a.record != b.record || a.append_k != b.append_k || a.append_v != b.append_v) return 1'b0;
    for (int r = 0; r < 16; r++) begin
      if (a.lse[r] != b.lse[r]) return 1'b0;
      for (int d = 0; d < 128; d++) if (a.result[r][d] != b.result[r][d]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_subnormal_scales();
    aw_mem       base;
    aw_mem       mem;
    aw_cfg       cfg;
    aw_job       job;
    aw_expect    e;
    aw_expect    zero;
    bit   [31:0] normal;
    bit   [31:0] tiny     [3];
    normal = 32'h3C00_0000;
    tiny   = '{32'h0000_0001, 32'h0040_0000, 32'h007F_FFFF};

    base = new();
    cfg  = make_cfg(1);
    window_mask(1).store(base, MASK_ADDR);
    map_pages(base, 2);
    for (int r = 0; r < 16; r++) put_bf16(base, Q_ADDR + 48'(256 * r + 2 * r), 1.0 + r / 8.0);
    for (int p = 0; p < 2; p++) begin
      base.write64(SC_ADDR + 8 * (p * HEADS + HEAD), {normal, normal});
      for (int t = 0; t < 64; t++) begin
        base.write8(page_base(cfg, 100 + p) + 48'(128 * t + t % 16), 8'(t * 3 - 90));
        base.write8(page_base(cfg, 100 + p) + 48'(8192 + 128 * t + t % 7), 8'(t - 30));
      end
    end
    for (int d = 0; d < 128; d++) begin
      put_bf16(base, AP_ADDR + 48'(2 * d), real'(d - 60) / 1024.0);
      put_bf16(base, AP_ADDR + 48'(256 + 2 * d), d % 3 == 0 ? 0.0 : 0.5);
    end
    job = make_job(100, 1'b1);

    foreach (tiny[i]) begin
      // K scale of the query page
      mem = base.clone();
      mem.write32(SC_ADDR + 8 * (HEADS + HEAD), 32'h0);
      zero = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
      mem.write32(SC_ADDR + 8 * (HEADS + HEAD), tiny[i]);
      e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
      expect_true(same_prediction(e, zero) && e.saturations == 127, $sformatf(
                  "K scale %08h acts as zero (%0d saturations)", tiny[i], e.saturations));

      // V scale of both pages
      mem = base.clone();
      mem.write32(SC_ADDR + 8 * HEAD + 4, 32'h0);
      mem.write32(SC_ADDR + 8 * (HEADS + HEAD) + 4, 32'h0);
      zero = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
      mem.write32(SC_ADDR + 8 * HEAD + 4, tiny[i]);
      mem.write32(SC_ADDR + 8 * (HEADS + HEAD) + 4, tiny[i]);
      e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
      expect_true(same_prediction(e, zero) && e.saturations == 85, $sformatf(
                  "V scale %08h acts as zero (%0d saturations)", tiny[i], e.saturations));
    end

    // A V scale of zero leaves every result at zero
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    begin
      bit all_zero = 1'b1;
      for (int r = 0; r < 16; r++)
        for (int d = 0; d < 128; d++) if (e.result[r][d] != 0.0) all_zero = 1'b0;
      expect_true(all_zero && e.writes_results, "subnormal V scales give zero results");
    end

    // The smallest normal scale is kept
    expect_true(aw_model::scale_value(32'h0080_0000) == fp_pow2(-126), "smallest normal scale");
    expect_true(aw_model::scale_value(32'h8000_0001) == 0.0, "negative subnormal scale is zero");
  endtask

  // ---- Append ----
  task automatic test_append();
    aw_mem    mem;
    aw_mem    base;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    aw_mem    after;
    real      worst;
    base = new();
    cfg  = make_cfg(0);
    window_mask(1).store(base, MASK_ADDR);
    map_pages(base, 4);
    for (int b = 0; b < 512; b++) base.write8(AP_ADDR + 48'(b), 8'(b * 7 + 1));

    // Length 65 opens page 1 at slot 0
    job = make_job(65, 1'b1);
    e   = model.predict(base, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "append opens a page");
    expect_true(e.append_written && e.append_k_addr == page_base(cfg, 101
                ) && e.append_v_addr == page_base(cfg, 101
                ) + 16384 && e.append_k.size() == 256 && e.append_k[5] == 8'd36 &&
                    e.append_v[0] == 8'(256 * 7 + 1),
                $sformatf("append opens a page: K at %h", e.append_k_addr));
    after = base.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "append: check of correct memory");
    after.write8(e.append_v_addr + 255, 8'h00);
    expect_true(!passes(after, cfg, e, worst), "append: check finds a wrong byte");

    // Q error: no append
    mem = base.clone();
    mem.rd_err[(Q_ADDR+64*63)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "Q error with append");
    expect_true(!e.append_written && e.append_unchanged, "Q error with append leaves the slot");

    // Fault below the tail page
    mem = base.clone();
    mem.write32(BT_ADDR, 32'd0);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_FAULT, 0, "fault below the tail with append");
    expect_true(!e.append_written && e.append_unchanged, "fault below the tail leaves the slot");

    // KV error below the tail: the append may or may not land
    mem = base.clone();
    mem.rd_err[(page_base(cfg, 100)+48'h100)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "KV error below the tail with append");
    expect_true(e.append_optional && !e.append_written, "KV error below the tail: append optional");

    // KV error on the tail page itself comes after the append
    mem = base.clone();
    mem.rd_err[(page_base(cfg, 101)+48'h4000)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 1, "KV error on the tail page");
    expect_true(e.append_written, "KV error on the tail page: append written");

    // Append write error
    mem = base.clone();
    mem.wr_err[(page_base(cfg, 101)+48'h4000)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 1, "append write error");

    // Tail page outside the mask: translated and appended after page 0
    mask            = new();
    mask.g          = 4'd1;
    mask.globals[0] = 16'd0;
    mask.store(base, MASK_ADDR);
    job = make_job(130, 1'b1);
    e   = model.predict(base, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "append to an unvisited tail");
    expect_true(e.append_written && e.append_k_addr == page_base(cfg, 102) + 48'(256 * 1),
                "append to an unvisited tail: slot 1 of page 2");
    mem = base.clone();
    mem.write32(BT_ADDR + 8, 32'h7FFF_FFFF);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_FAULT, 1, "invalid unvisited tail");

    // No visited page at all
    mask.g = 4'd0;
    mask.store(base, MASK_ADDR);
    e = model.predict(base, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 0, "append with no visited page");
    expect_true(e.append_written && e.zero_results, "append with no visited page: zeros and token");
  endtask

  // ---- -I8 quantization ----
  task automatic test_quantize();
    aw_mem              mem;
    aw_cfg              cfg;
    aw_job              job;
    aw_expect           e;
    real                inputs      [12];
    bit          [ 7:0] want        [12];
    bit          [15:0] bits;
    int unsigned        saturations;
    inputs = '{1.25, 1.75, -2.25, 100.0, -100.0, 0.0, 63.75, 63.25, 0.5, -63.75, 20.0, -0.25};
    want = '{
        8'd2,
        8'd4,
        -8'sd4,
        8'd127,
        -8'sd127,
        8'd0,
        8'd127,
        8'd126,
        8'd1,
        -8'sd127,
        8'd40,
        8'd0
    };
    saturations = 0;
    foreach (inputs[i]) begin
      bit [7:0] got;
      got = aw_model::quantize(real_to_bf16(inputs[i]), real_to_fp32(2.0), saturations);
      expect_true(got == want[i], $sformatf(
                  "quantize %g x 2: %0d, expected %0d", inputs[i], $signed(got), $signed(want[i])));
    end
    expect_true(saturations == 4, $sformatf("quantize: %0d saturations, expected 4", saturations));
    saturations = 0;
    expect_true(aw_model::quantize(16'h7FC0, real_to_fp32(2.0), saturations
                ) == 0 && saturations == 1, "quantize: NaN gives 0 and saturates");
    expect_true(aw_model::quantize(16'hFF80, real_to_fp32(2.0), saturations
                ) == -8'sd127 && saturations == 2, "quantize: -Inf saturates");
    expect_true(aw_model::quantize(real_to_bf16(0.001), 32'h7F80_0000, saturations
                ) == 8'd127 && saturations == 3, "quantize: infinite reciprocal saturates");
    expect_true(aw_model::quantize(16'h0000, 32'h7F80_0000, saturations
                ) == 8'd0 && saturations == 3,
                "quantize: zero with an infinite reciprocal gives 0");
    expect_true(aw_model::reciprocal(3.0) == 32'h3EAA_AAAB, "reciprocal of 3");
    expect_true(aw_model::reciprocal(fp32_to_real(32'h3A83_126F)) == 32'h4479_FFFF,
                "reciprocal of 0.001 is rounded once");
    expect_true(aw_model::reciprocal(0.0) == 32'h7F80_0000, "reciprocal of 0");

    // One -I8 append job: K scale 0.5, V scale 0
    mem = new();
    cfg = make_cfg(1);
    window_mask(0).store(mem, MASK_ADDR);
    map_pages(mem, 1);
    mem.write64(SC_ADDR + 8 * HEAD, {32'h0000_0000, 32'h3F00_0000});
    for (int d = 0; d < 128; d++) begin
      put_bf16(mem, AP_ADDR + 48'(2 * d), real'(d) / 4.0);
      put_bf16(mem, AP_ADDR + 48'(256 + 2 * d), d % 2 == 0 ? 0.0 : 1.0);
    end
    job = make_job(10, 1'b1);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "-I8 append");
    expect_true(e.append_k_addr == page_base(cfg, 100
                ) + 48'(128 * 9) && e.append_v_addr == page_base(cfg, 100
                ) + 48'(8192 + 128 * 9) && e.append_k.size() == 128, "-I8 append addresses");
    expect_true(
        e.append_k[3] == 8'd2 && e.append_k[5] == 8'd2 && e.append_k[127] == 8'd64 &&
                e.append_v[0] == 8'd0 && e.append_v[1] == 8'd127,
        $sformatf(
        "-I8 append bytes %0d %0d %0d %0d %0d",
        e.append_k[3],
        e.append_k[5],
        e.append_k[127],
        e.append_v[0],
        e.append_v[1]
        ));
    expect_true(e.saturations == 64 && e.record[AW_REC_SAT_LSB+:16] == 16'd64, $sformatf(
                "-I8 append: %0d saturations, expected 64", e.saturations));
  endtask

  // ---- E4M3 elements and the -F8 append ----
  function automatic bit [7:0] quantize_f8(bit [15:0] x, bit [31:0] recip, bit scale_sign,
                                           ref aw_quant_tally_t tally);
    return aw_model::quantize_e4m3(x, recip, scale_sign, tally);
  endfunction

  task automatic test_e4m3();
    aw_quant_tally_t        tally;
    bit              [ 7:0] codes   [9];
    real                    values  [9];
    bit              [15:0] inputs  [18];
    bit              [31:0] recips  [18];
    bit                     signs   [18];
    bit              [ 7:0] want    [18];
    bit              [31:0] eight;
    bit              [31:0] big_recip;

    // Decoding
    codes  = '{8'h7E, 8'h01, 8'h08, 8'h38, 8'h77, 8'h81, 8'hFE, 8'h07, 8'h00};
    values = '{448.0, fp_pow2(-9), fp_pow2(-6), 1.0, 240.0, -fp_pow2(-9), -448.0,
               7.0 * fp_pow2(-9), 0.0};
    foreach (codes[i]) begin
      expect_true(e4m3_to_real(codes[i]) == values[i], $sformatf(
                  "E4M3 %02h reads %g, expected %g", codes[i], e4m3_to_real(codes[i]), values[i]));
    end
    expect_true(fp_is_nan(e4m3_to_real(8'h7F)) && fp_is_nan(e4m3_to_real(8'hFF)) &&
                    $realtobits(e4m3_to_real(8'h80)) == 64'h8000_0000_0000_0000,
                "E4M3 0x7F and 0xFF are NaN and 0x80 is -0");

    // Quantization, one row of the append table after another
    eight     = real_to_fp32(8.0);
    big_recip = aw_model::scale_reciprocal(32'h7F40_0000);
    expect_true(big_recip == 32'h002A_AAAB, $sformatf(
                "reciprocal of 0x7F400000 is the subnormal %08h", big_recip));
    inputs = '{
        real_to_bf16(58.0), real_to_bf16(60.0), real_to_bf16(-60.0), 16'h7FC1, 16'h0000,
        16'h8000, 16'h0001, real_to_bf16(1.0), 16'h7F80, 16'h7F80, 16'hFF80,
        real_to_bf16(fp_pow2(-13)), 16'h3901, real_to_bf16(7.5 * fp_pow2(-12)),
        real_to_bf16(6.5 * fp_pow2(-12)), 16'h7F70, real_to_bf16(1.0), real_to_bf16(468.0)
    };
    recips = '{
        eight, eight, eight, eight, 32'h7FC0_0000, 32'h7FC0_0000, 32'h7F80_0000, 32'h7F80_0000,
        32'h0000_0000, eight, eight, eight, eight, eight, eight, big_recip, 32'hBF80_0000,
        AW_FP_ONE
    };
    signs = '{0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 0};
    want = '{
        8'h7E, 8'h7E, 8'hFE, 8'h00, 8'h80, 8'h80, 8'h00, 8'h7E, 8'h00, 8'h7E, 8'hFE, 8'h00,
        8'h01, 8'h08, 8'h06, 8'h3A, 8'hB8, 8'h7E
    };
    tally = '{default: 0};
    foreach (inputs[i]) begin
      bit [7:0] got;
      got = quantize_f8(inputs[i], recips[i], signs[i], tally);
      expect_true(got == want[i], $sformatf(
                  "E4M3 append of %04h with reciprocal %08h: %02h, expected %02h", inputs[i],
                  recips[i], got, want[i]));
    end
    expect_true(tally.saturations == 8 && tally.nans == 2 && tally.ties == 4, $sformatf(
                "E4M3 append: %0d saturations, %0d NaN and %0d ties, expected 8, 2 and 4",
                tally.saturations, tally.nans, tally.ties));
  endtask

  // One -F8 token with a NaN V element, then a NaN K element, then a scale
  // outside the range of the bound
  task automatic test_nan_elements();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    real      worst;
    mem = new();
    cfg = make_cfg(AW_VARIANT_F8);
    job = make_job(1, 1'b0);
    window_mask(0).store(mem, MASK_ADDR);
    map_pages(mem, 1);
    mem.write64(SC_ADDR + 8 * HEAD, {real_to_fp32(0.5), real_to_fp32(0.25)});
    for (int r = 0; r < 16; r++) put_bf16(mem, Q_ADDR + 48'(256 * r), real'(r + 1));
    for (int d = 0; d < 128; d++) begin
      mem.write8(page_base(cfg, 100) + 48'(d), 8'(d % 120));
      mem.write8(page_base(cfg, 100) + 48'(8192 + d), 8'(d + 3));
    end
    mem.write8(page_base(cfg, 100) + 48'(128), 8'hFF);
    mem.write8(page_base(cfg, 100) + 48'(8192 + 128 + 9), 8'hFF);

    // V NaN at dimension 124 (code 0x7F), NaN codes in the masked token 1
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(!e.nan_k && e.nan_v[124] && !e.nan_v[9] && !e.scale_out_of_range,
                "NaN V element of the valid token found, those of the masked token left out");
    expect_true(e4m3_to_real(8'h03) * 0.5 == e.result[7][0], "-F8 result is the dequantized V");
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "NaN V: check of correct memory");
    after.write16(OUT_ADDR + 48'(256 * 4 + 2 * 124), 16'hFFC0);
    expect_true(!passes(after, cfg, e, worst), "NaN V: check finds a NaN that is not 7fc0");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 4 + 2 * 30), 16'h7FC0);
    expect_true(!passes(after, cfg, e, worst), "NaN V: check finds a NaN in another dimension");

    // K NaN: every result and log-sum-exp is the canonical NaN
    mem.write8(page_base(cfg, 100) + 48'(77), 8'hFF);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(e.nan_k, "NaN K element found");
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "NaN K: check of correct memory");
    after.write32(OUT_ADDR + 48'(4096 + 4 * 15), 32'hFFC0_0000);
    expect_true(!passes(after, cfg, e, worst),
                "NaN K: check finds a log-sum-exp that is not 7fc00000");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 15 + 2 * 127), 16'h3F80);
    expect_true(!passes(after, cfg, e, worst), "NaN K: check finds a number");

    // Scales at the limits of the range, then past them
    mem.write8(page_base(cfg, 100) + 48'(77), 8'h00);
    mem.write64(SC_ADDR + 8 * HEAD, {32'h5F80_0000, 32'h1F80_0000});
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(!e.scale_out_of_range, "scales of 2^64 and 2^-64 lie inside the range");
    mem.write64(SC_ADDR + 8 * HEAD, {32'h3F80_0000, 32'h6000_0000});
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(e.scale_out_of_range, "a V scale of 2^65 lies outside the range");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(2 * 3), 16'h4000);
    expect_true(passes(after, cfg, e, worst), "results outside the range are not compared");
    after.write8(REC_ADDR, 8'h00);
    expect_true(!passes(after, cfg, e, worst), "the record is compared outside the range");
    mem.write64(SC_ADDR + 8 * HEAD, {32'h8000_0000, 32'h7FC0_0000});
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(e.scale_out_of_range, "a NaN K scale lies outside the range");
    mem.write64(SC_ADDR + 8 * HEAD, {32'h8000_0000, 32'h0000_0001});
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(!e.scale_out_of_range, "zero and subnormal scales lie inside the range");
  endtask

  // ---- Special values ----
  // Q row 1 holds +Inf and row 2 a NaN against one token with k[0] = 4.
  // Neither log-sum-exp may be a number, and the other rows stay finite.
  task automatic test_special_values();
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    real      nan;
    bit       finite;
    nan = fp_inf(1'b0) - fp_inf(1'b0);
    expect_true(fp_is_nan(nan) && fp_is_nan($bitstoreal(64'h7FF0_0000_0000_0001)),
                "fp_is_nan finds a NaN");
    expect_true(!fp_is_nan(fp_inf(1'b0)) && !fp_is_nan(fp_inf(1'b1)) && !fp_is_nan(0.0) &&
                !fp_is_nan(-3.4028235e38), "fp_is_nan passes infinities and numbers");
    expect_true(fp_is_inf(fp_inf(1'b1)) && !fp_is_inf(nan) && !fp_is_inf(1.0e300),
                "fp_is_inf finds an infinity only");

    mem = new();
    cfg = make_cfg(0);
    job = make_job(1, 1'b0);
    window_mask(0).store(mem, MASK_ADDR);
    map_pages(mem, 1);
    for (int r = 0; r < 16; r++) put_bf16(mem, Q_ADDR + 48'(256 * r), real'(r + 1));
    mem.write16(Q_ADDR + 48'(256 * 1), 16'h7F80);
    mem.write16(Q_ADDR + 48'(256 * 2), 16'h7FC0);
    put_bf16(mem, page_base(cfg, 100), 4.0);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    finite = 1'b1;
    for (int r = 0; r < 16; r++)
      if (r != 1 && r != 2 && (fp_is_nan(e.lse[r]) || fp_is_inf(e.lse[r]))) finite = 1'b0;
    expect_true((fp_is_nan(e.lse[1]) || fp_is_inf(e.lse[1])) && fp_is_nan(e.lse[2]) && finite,
                $sformatf("special Q: log-sum-exps %g %g %g", e.lse[0], e.lse[1], e.lse[2]));
  endtask

  // ---- Descriptor packing ----
  task automatic test_packing();
    aw_job         job;
    aw_job         back;
    bit    [511:0] d;
    job      = make_job(1048576, 1'b1);
    job.rsvd = 2'b01;
    job.head = 8'hA5;
    d        = job.pack();
    expect_true(
        d[84:64] == 21'h10_0000 && d[85] && d[87] && d[95:88] == 8'hA5 &&
                d[127:96] == 32'h3F00_0000 && d[511:448] == 64'(AP_ADDR),
        "descriptor fields sit at their bits");
    back = new();
    back.unpack(d);
    expect_true(back.pack() == d && back.len == 1048576, "descriptor unpacks to the same fields");
  endtask

  // ---- Sequence ----
  initial begin
    errors = 0;
    checks = 0;
    model  = new();
    test_one_token();
    test_mean_two_pages();
    test_visited();
    test_bad_descriptors();
    test_fault_order();
    test_leaf_lines();
    test_mask_lines();
    test_append();
    test_quantize();
    test_subnormal_scales();
    test_special_values();
    test_e4m3();
    test_nan_elements();
    test_packing();
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end
endmodule
