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
  localparam bit [47:0] LIST_ADDR = 48'h0000_0008_0000;
  localparam bit [47:0] PART_ADDR = 48'h0000_0010_0000;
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
    if (e.writes_results && e.merge) begin
      for (int r = 0; r < 16; r++) begin
        for (int d = 0; d < 128; d++) begin
          bit [15:0] element;
          if (e.row_nan[r] || e.result_nan[r][d]) element = 16'h7FC0;
          else if (e.row_empty[r]) element = 16'h0000;
          else if (e.result_inf[r][d] != 0) element = e.result_inf[r][d] == 1 ? 16'h7F80 : 16'hFF80;
          else element = real_to_bf16(e.result[r][d]);
          mem.write16(OUT_ADDR + 48'(256 * r + 2 * d), element);
        end
        if (e.row_nan[r]) mem.write32(OUT_ADDR + 48'(4096 + 4 * r), 32'h7FC0_0000);
        else if (e.row_empty[r]) mem.write32(OUT_ADDR + 48'(4096 + 4 * r), 32'hFF80_0000);
        else mem.write32(OUT_ADDR + 48'(4096 + 4 * r), real_to_fp32(e.lse[r]));
      end
    end else if (e.writes_results) begin
      for (int r = 0; r < 16; r++) begin
        bit row_nan;
        row_nan = e.nan_k || (e.tree && e.row_nan_k[r]);
        for (int d = 0; d < 128; d++) begin
          if (e.tree && e.row_empty[r]) mem.write16(OUT_ADDR + 48'(256 * r + 2 * d), 16'h0000);
          else if (row_nan || e.nan_v[d] || (e.tree && e.row_nan_v[r][d]))
            mem.write16(OUT_ADDR + 48'(256 * r + 2 * d), 16'h7FC0);
          else put_bf16(mem, OUT_ADDR + 48'(256 * r + 2 * d), e.result[r][d]);
        end
        if (e.tree && e.row_empty[r]) mem.write32(OUT_ADDR + 48'(4096 + 4 * r), 32'hFF80_0000);
        else if (row_nan) mem.write32(OUT_ADDR + 48'(4096 + 4 * r), 32'h7FC0_0000);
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
        2: begin
          job.len    = 0;
          job.append = 1'b0;
          job.rsvd   = 2'b10;
        end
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

  // ---- Merge jobs ----
  // Partial e sits at PART_ADDR + 8 KiB x e unless a test moves it
  function automatic aw_job make_merge(int k);
    aw_job job;
    job        = make_job(k, 1'b0);
    job.tag    = 32'hAE00_0000 + k;
    job.kind   = 1'b1;
    job.qaddr  = 64'(LIST_ADDR);
    job.scale  = 32'h7FC0_0000;
    job.btaddr = 64'hFFFF_FFFF_FFFF_FFFF;
    return job;
  endfunction

  function automatic bit [47:0] partial_addr(int e);
    return PART_ADDR + 48'(8192 * e);
  endfunction

  function automatic void put_list(aw_mem mem, int k);
    for (int e = 0; e < k; e++) mem.write64(LIST_ADDR + 48'(8 * e), 64'(partial_addr(e)));
  endfunction

  // Row r of the partial at addr: log-sum-exp bits and one value in every dimension
  function automatic void put_row(aw_mem mem, bit [47:0] addr, int r, bit [31:0] lse, real value);
    for (int d = 0; d < 128; d++) put_bf16(mem, addr + 48'(256 * r + 2 * d), value);
    mem.write32(addr + 48'(4096 + 4 * r), lse);
  endfunction

  function automatic bit near(real got, real want, real tolerance);
    real diff;
    diff = got - want;
    if (diff < 0.0) diff = -diff;
    return diff <= tolerance * (want < 0.0 ? -want : (want > 0.0 ? want : 1.0));
  endfunction

  function automatic string reads_text(aw_expect e);
    string text;
    text = "";
    foreach (e.reads[i]) begin
      string owner;
      owner = e.reads[i].partial < 0 ? "L" : $sformatf("p%0d", e.reads[i].partial);
      text  = {text, $sformatf(" %0h+%0d", e.reads[i].addr, e.reads[i].beats), owner};
      if (!e.reads[i].need) text = {text, "?"};
    end
    return text;
  endfunction

  // K = 1 gives the partial back, K = 2 with equal log-sum-exps the mean and
  // ln 2, and a maximum that rises by 60 leaves the first partial a weight
  // of e^-60.
  task automatic test_merge_values();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    real      worst;
    bit       exact;
    cfg = make_cfg(0);

    mem = new();
    put_list(mem, 1);
    for (int r = 0; r < 16; r++) begin
      for (int d = 0; d < 128; d++) begin
        put_bf16(mem, partial_addr(0) + 48'(256 * r + 2 * d), real'(d - r) / 8.0);
      end
      mem.write32(partial_addr(0) + 48'(4096 + 4 * r), real_to_fp32(real'(r) - 2.5));
    end
    job = make_merge(1);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b1, 16'd21);
    expect_outcome(e, AW_ST_OK, 1, "merge K = 1");
    expect_true(e.record == {32'd0, 16'd0, 16'd1, 16'd21, 11'd0, 1'b1, 2'd0, 2'd0, job.tag},
                $sformatf("merge K = 1: record %032h", e.record));
    expect_true(e.merge && e.writes_results && e.partials.size() == 1 &&
                e.partials[0] == partial_addr(0), "merge K = 1: one partial read");
    exact = 1'b1;
    for (int r = 0; r < 16; r++) begin
      if (e.lse[r] != real'(r) - 2.5 || e.row_nan[r] || e.row_empty[r]) exact = 1'b0;
      for (int d = 0; d < 128; d++) if (e.result[r][d] != real'(d - r) / 8.0) exact = 1'b0;
    end
    expect_true(exact, "merge K = 1: results and log-sum-exp equal the partial's");
    expect_true(reads_text(e) == {" 80000+1L 101000+1p0 100000+16p0 100400+16p0 100800+16p0",
                                  " 100c00+16p0"},
                $sformatf("merge K = 1 reads:%s", reads_text(e)));
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst) && worst == 0.0,
                "merge K = 1: check of correct memory");
    after.write16(OUT_ADDR + 48'(256 * 2 + 2 * 40), real_to_bf16(0.0));
    expect_true(!passes(after, cfg, e, worst) && worst > 1.0,
                "merge K = 1: check finds a wrong result");
    after = mem.clone();
    write_outcome(after, e);
    after.write32(OUT_ADDR + 48'(4096 + 4 * 9), real_to_fp32(6.5 + 0.01));
    expect_true(!passes(after, cfg, e, worst),
                "merge K = 1: check finds a log-sum-exp off by 0.01");
    after = mem.clone();
    write_outcome(after, e);
    after.write8(REC_ADDR + 8, 8'd0);
    expect_true(!passes(after, cfg, e, worst), "merge K = 1: check finds a page count of 0");

    // K = 2, equal log-sum-exps of 0
    mem = new();
    put_list(mem, 2);
    for (int r = 0; r < 16; r++) begin
      put_row(mem, partial_addr(0), r, 32'h0000_0000, 1.0 + r);
      put_row(mem, partial_addr(1), r, 32'h0000_0000, 3.0 - r);
    end
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "merge K = 2");
    exact = 1'b1;
    for (int r = 0; r < 16; r++) begin
      if (e.lse[r] != $ln(2.0)) exact = 1'b0;
      for (int d = 0; d < 128; d++) if (e.result[r][d] != 2.0) exact = 1'b0;
    end
    expect_true(exact, "merge K = 2: results 2 and log-sum-exp ln 2");
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "merge K = 2: check of correct memory");

    // Maximum rises by 60 at the second partial and falls back at the third.
    // Row r: L = 0, 60, 59 + ln(r + 1) with results 5, -2 and 7, so the
    // result is (5 e^-60 - 2 + 7 (r + 1) / e) / (e^-60 + 1 + (r + 1) / e).
    mem = new();
    put_list(mem, 3);
    for (int r = 0; r < 16; r++) begin
      put_row(mem, partial_addr(0), r, 32'h0000_0000, 5.0);
      put_row(mem, partial_addr(1), r, real_to_fp32(60.0), -2.0);
      put_row(mem, partial_addr(2), r, real_to_fp32(59.0 + $ln(r + 1.0)), 7.0);
    end
    e = model.predict(mem, cfg, make_merge(3), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 3, "merge with a rising maximum");
    exact = 1'b1;
    for (int r = 0; r < 16; r++) begin
      real lse2;
      real share;
      real want;
      lse2  = fp32_to_real(real_to_fp32(59.0 + $ln(r + 1.0)));
      share = $exp(lse2 - 60.0);
      want  = (5.0 * $exp(-60.0) - 2.0 + 7.0 * share) / ($exp(-60.0) + 1.0 + share);
      if (!near(e.result[r][0], want, 1.0e-12)) exact = 1'b0;
      if (!near(e.result[r][127], want, 1.0e-12)) exact = 1'b0;
      if (!near(e.lse[r], 60.0 + $ln($exp(-60.0) + 1.0 + share), 1.0e-14)) exact = 1'b0;
    end
    expect_true(exact, $sformatf("merge with a rising maximum: row 0 %g, row 15 %g", e.result[0][0],
                                 e.result[15][0]));
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "rising maximum: check of correct memory");
  endtask

  // Special log-sum-exps and NaN and Inf elements, one row each
  task automatic test_merge_special_rows();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_expect e;
    real      worst;
    bit       ok;
    cfg = make_cfg(0);
    mem = new();
    put_list(mem, 2);
    for (int r = 0; r < 16; r++) begin
      put_row(mem, partial_addr(0), r, real_to_fp32(1.0), 2.0);
      put_row(mem, partial_addr(1), r, real_to_fp32(1.0), 4.0);
    end

    // Row 1: partial 0 at -inf holds NaN and Inf, and adds nothing
    put_row(mem, partial_addr(0), 1, AW_FP_NEG_INF, 0.0);
    mem.write16(partial_addr(0) + 48'(256 + 2 * 3), 16'h7FC0);
    mem.write16(partial_addr(0) + 48'(256 + 2 * 4), 16'hFF80);
    // Row 2: both at -inf
    put_row(mem, partial_addr(0), 2, AW_FP_NEG_INF, 1.0);
    put_row(mem, partial_addr(1), 2, AW_FP_NEG_INF, 1.0);
    // Rows 3 to 5: NaN, +inf, and a finite L whose product overflows
    mem.write32(partial_addr(0) + 48'(4096 + 4 * 3), 32'hFFC0_0001);
    mem.write32(partial_addr(1) + 48'(4096 + 4 * 4), 32'h7F80_0000);
    mem.write32(partial_addr(0) + 48'(4096 + 4 * 5), 32'h7F40_0000);
    // Row 6: a large negative L whose product overflows to -inf, with a NaN
    // that must not count
    mem.write32(partial_addr(1) + 48'(4096 + 4 * 6), 32'hFF40_0000);
    mem.write16(partial_addr(1) + 48'(256 * 6 + 2 * 2), 16'h7FC0);
    // Row 7: NaN at dimension 5 of partial 1; row 8: +Inf at 7 of partial 0;
    // row 9: +Inf and -Inf at 8
    mem.write16(partial_addr(1) + 48'(256 * 7 + 2 * 5), 16'hFFC3);
    mem.write16(partial_addr(0) + 48'(256 * 8 + 2 * 7), 16'h7F80);
    mem.write16(partial_addr(0) + 48'(256 * 9 + 2 * 8), 16'h7F80);
    mem.write16(partial_addr(1) + 48'(256 * 9 + 2 * 8), 16'hFF80);
    // Row 10: subnormal results read as zero, subnormal L as zero
    put_row(mem, partial_addr(0), 10, 32'h0000_0001, 0.0);
    for (int d = 0; d < 128; d++) mem.write16(partial_addr(0) + 48'(256 * 10 + 2 * d), 16'h0042);
    mem.write32(partial_addr(1) + 48'(4096 + 4 * 10), 32'h0000_0000);

    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "special merge rows");
    ok = e.result[0][0] == 3.0 && e.lse[0] == 1.0 + $ln(2.0) && !e.row_nan[0] && !e.row_empty[0];
    expect_true(ok, $sformatf("row 0 is the mean 3, got %g", e.result[0][0]));
    ok = !e.row_nan[1] && !e.row_empty[1] && e.result[1][3] == 4.0 && e.result[1][4] == 4.0 &&
        e.lse[1] == 1.0 && !e.result_nan[1][3] && e.result_inf[1][4] == 0;
    expect_true(ok, "row 1: a partial at -inf adds nothing, NaN and Inf included");
    expect_true(e.row_empty[2] && !e.row_nan[2] && e.result[2][9] == 0.0 && fp_is_inf(e.lse[2]),
                "row 2: every partial at -inf gives zeros and -inf");
    expect_true(e.row_nan[3] && e.row_nan[4] && e.row_nan[5], "rows 3 to 5 are marked NaN");
    expect_true(!e.row_nan[6] && e.result[6][0] == 2.0 && e.result[6][2] == 2.0 &&
                !e.result_nan[6][2] && e.lse[6] == 1.0,
                "row 6: -1.5 x 2^127 x log2(e) is -inf and adds nothing");
    expect_true(e.result_nan[7][5] && !e.result_nan[7][4] && e.result[7][4] == 3.0,
                "row 7: a NaN element makes its dimension NaN alone");
    expect_true(e.result_inf[8][7] == 2'd1 && !e.result_nan[8][7] && e.result_inf[8][6] == 0,
                "row 8: +Inf element gives +Inf");
    ok = e.merge_out_of_range && !e.row_out_of_range[0] && !e.row_out_of_range[1] &&
        !e.row_out_of_range[2] && !e.row_out_of_range[10];
    for (int r = 3; r < 10; r++) ok &= e.row_out_of_range[r];
    expect_true(ok, "rows 3 to 9 lie outside the range of the bound, rows 0 to 2 and 10 inside");
    expect_true(e.result_nan[9][8] && e.result_inf[9][8] == 0, "row 9: both infinities give NaN");
    expect_true(e.result[10][0] == 2.0 && e.lse[10] == $ln(2.0),
                $sformatf("row 10: subnormals read as zero, got %g", e.result[10][0]));

    // Correct memory passes, each planted fault fails
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "special rows: check of correct memory");
    after.write16(OUT_ADDR + 48'(256 * 8 + 2 * 7), 16'h7FC0);
    expect_true(!passes(after, cfg, e, worst), "special rows: check finds NaN for an Inf element");
    after.write16(OUT_ADDR + 48'(256 * 8 + 2 * 7), 16'hFF80);
    expect_true(!passes(after, cfg, e, worst), "special rows: check finds -Inf for a +Inf element");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 2 + 2 * 100), 16'h8000);
    expect_true(!passes(after, cfg, e, worst), "special rows: check finds -0 in a row at -inf");
    after = mem.clone();
    write_outcome(after, e);
    after.write32(OUT_ADDR + 48'(4096 + 4 * 2), 32'h0000_0000);
    expect_true(!passes(after, cfg, e, worst),
                "special rows: check finds a log-sum-exp of 0 at -inf");
    after = mem.clone();
    write_outcome(after, e);
    after.write32(OUT_ADDR + 48'(4096 + 4 * 4), 32'hFFC0_0000);
    expect_true(!passes(after, cfg, e, worst),
                "special rows: check finds a NaN that is not 7fc00000");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 5 + 2 * 1), 16'h3F80);
    expect_true(!passes(after, cfg, e, worst), "special rows: check finds a number in a NaN row");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 7 + 2 * 5), 16'h4040);
    expect_true(!passes(after, cfg, e, worst),
                "special rows: check finds a number for a NaN element");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 7 + 2 * 6), real_to_bf16(3.5));
    expect_true(passes(after, cfg, e, worst),
                "special rows: values of a row outside the range not compared");
    after.write16(OUT_ADDR + 48'(256 * 0 + 2 * 6), real_to_bf16(3.5));
    expect_true(!passes(after, cfg, e, worst),
                "special rows: check finds a wrong value in a row inside the range");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 1 + 2 * 3), 16'h7FC0);
    expect_true(!passes(after, cfg, e, worst),
                "special rows: check finds a NaN where a partial at -inf held one");
  endtask

  // exp2 of an FP32 difference below -126 is +0, which turns an infinite
  // element into NaN. Row r: partial 0 at y = 0 holds +Inf at dimension 0
  // (rows 0 and 1) or partial 1 does (rows 2 to 5), whose y is listed.
  task automatic test_merge_flush();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_expect e;
    real      worst;
    real      second_y[6] = '{125.9, 126.00005, -125.9, -126.00005, -127.0, -128.0};
    bit       want_nan[6] = '{0, 1, 0, 1, 1, 1};
    cfg = make_cfg(0);
    mem = new();
    put_list(mem, 2);
    for (int r = 0; r < 16; r++) begin
      put_row(mem, partial_addr(0), r, 32'h0000_0000, 1.0);
      put_row(mem, partial_addr(1), r, 32'h0000_0000, 2.0);
    end
    foreach (second_y[r]) begin
      put_row(mem, partial_addr(1), r, real_to_fp32(second_y[r] * $ln(2.0)), 2.0);
      mem.write16(partial_addr(r < 2 ? 0 : 1) + 48'(256 * r), 16'h7F80);
    end
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    foreach (second_y[r]) begin
      bit [1:0] want_inf;
      want_inf = want_nan[r] ? 2'd0 : 2'd1;
      expect_true(e.result_nan[r][0] == want_nan[r] && e.result_inf[r][0] == want_inf &&
                  !e.result_nan[r][1] && e.result_inf[r][1] == 0, $sformatf(
                  "+Inf element with y = %g: NaN %0d, Inf %0d", second_y[r], e.result_nan[r][0],
                  e.result_inf[r][0]));
    end
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "flushed weights: check of correct memory");
    after.write16(OUT_ADDR + 48'(256 * 3), 16'h7F80);
    expect_true(!passes(after, cfg, e, worst), "flushed weights: check finds +Inf for NaN");

    // Range of the bound: L within 87 of the row's largest, A in range
    mem = new();
    put_list(mem, 2);
    for (int r = 0; r < 16; r++) begin
      put_row(mem, partial_addr(0), r, real_to_fp32(3.0), 1.0);
      put_row(mem, partial_addr(1), r, real_to_fp32(3.0 - 86.0), 2.0);
    end
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    expect_true(!e.merge_out_of_range, "L 86 below the largest lies inside the range");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 3 + 2 * 6), 16'h7FC0);
    expect_true(!passes(after, cfg, e, worst), "inside the range: check finds a NaN result");
    put_row(mem, partial_addr(1), 9, real_to_fp32(3.0 - 87.5), 2.0);
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    expect_true(e.row_out_of_range[9] && !e.row_out_of_range[8],
                "L 87.5 below the largest puts its row outside the range");
    put_row(mem, partial_addr(1), 9, real_to_fp32(3.0), 16'h0000);
    for (int d = 0; d < 128; d++) begin
      mem.write16(partial_addr(0) + 48'(256 * 9 + 2 * d), 16'h7F7F);
      mem.write16(partial_addr(1) + 48'(256 * 9 + 2 * d), 16'h7F7F);
    end
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    expect_true(e.row_out_of_range[9] && !e.row_out_of_range[10],
                "two results of 0x7F7F overflow A of their row");
  endtask

  // Descriptor checks 9 to 13, and the fields a merge leaves unchecked
  task automatic test_merge_checks();
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    int       want[9] = '{9, 9, 10, 10, 10, 11, 12, 12, 13};
    cfg = make_cfg(0);
    mem = new();
    put_list(mem, 64);
    for (int kind = 0; kind < 9; kind++) begin
      job = make_merge(4);
      case (kind)
        0: job.len = 0;
        1: job.len = 65;
        2: job.append = 1'b1;
        3: job.tree = 1'b1;
        4: job.rsvd = 2'b10;
        5: job.head = 8'(HEADS);
        6: job.qaddr = 64'(LIST_ADDR) | 64'h8;
        7: job.qaddr = 64'h0001_0000_0000_0000 | 64'(LIST_ADDR);
        8: job.outaddr = 64'(OUT_ADDR) | 64'h20;
      endcase
      e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd5);
      expect_outcome(e, AW_ST_BADDESC, 0, $sformatf("merge check %0d", want[kind]));
      expect_true(e.desc_check == want[kind] && e.fail_op == AW_OP_DESC_CHECK &&
                  e.reads.size() == 0 && !e.writes_results, $sformatf(
                  "merge check %0d: reported as %0d, %0d reads", want[kind], e.desc_check,
                  e.reads.size()));
    end
    expect_true(e.out_unchanged == 1'b0, "misaligned OUTADDR names no area to watch");

    // K = 64 passes, and SCALE, BTADDR, SCADDR, MASKADDR and APADDR are not checked
    job          = make_merge(64);
    job.maskaddr = 64'hFFFF_0000_0000_0040;
    job.scaddr   = 64'h1;
    job.apaddr   = 64'h3;
    e            = model.predict(mem, make_cfg(1), job, 1'b0, 1'b0, 16'd5);
    expect_outcome(e, AW_ST_OK, 64, "merge of 64 with unused fields set");
    expect_true(e.reads.size() == 1 + 64 * 5 && e.reads[0].beats == 8,
                $sformatf("merge of 64 reads %0d bursts", e.reads.size()));

    // TREE with LEN 0 is check 3 of an attention job, and bit 85 alone makes a merge
    job      = make_job(0, 1'b0);
    job.tree = 1'b1;
    e        = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd5);
    expect_true(e.status == AW_ST_BADDESC && e.desc_check == 3 && !e.merge,
                "TREE with LEN 0 is check 3");
    job      = make_job(4, 1'b0);
    job.qaddr = 64'(LIST_ADDR);
    job.rsvd = 2'b01;
    e        = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd5);
    expect_true(e.merge && e.status == AW_ST_OK && e.pages == 4 && e.job.kind,
                "bit 85 makes a merge");
    begin
      bit [511:0] packed_bits;
      aw_job      back;
      packed_bits = job.pack();
      back        = new();
      back.unpack(packed_bits);
      expect_true(packed_bits[87:85] == 3'b001 && back.kind && !back.tree && back.rsvd == 0 &&
                  back.is_merge(), "KIND packs at bit 85 and unpacks");
    end
    e = model.predict(mem, cfg, make_merge(4), 1'b1, 1'b1, 16'd6);
    expect_outcome(e, AW_ST_BUSERR, 0, "merge descriptor read error");
    expect_true(e.record[31:0] == 0 && e.reads.size() == 0, "merge descriptor read error: TAG 0");
  endtask

  // Program order of errors (K = 8), list entries and PAGES
  task automatic test_merge_errors();
    aw_mem    base;
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_expect e;
    cfg  = make_cfg(0);
    base = new();
    put_list(base, 8);
    for (int p = 0; p < 8; p++) begin
      for (int r = 0; r < 16; r++) begin
        put_row(base, partial_addr(p), r, real_to_fp32(p * 0.25), p - 3.0);
      end
    end
    job = make_merge(8);
    for (int i = 0; i < AW_OUT_BEATS; i++) begin
      base.write_line(OUT_ADDR + 48'(64 * i), {16{32'h1234_5678}}, '1);
    end

    // List read error on its one line, which also beats a bad entry
    mem = base.clone();
    mem.rd_err[LIST_ADDR[47:6]] = 1'b1;
    mem.write64(LIST_ADDR + 8 * 5, 64'(partial_addr(5)) | 64'h1);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "list read error");
    expect_true(e.fail_op == AW_OP_LIST_READ && e.partials.size() == 0 && e.partial_check < 0 &&
                reads_text(e) == " 80000+1L" && e.out_unchanged, $sformatf(
                "list read error: op %0d, reads%s", e.fail_op, reads_text(e)));

    // Bad entries: unaligned, then bit 48
    mem.rd_err.delete();
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BADDESC, 0, "unaligned entry 5");
    expect_true(e.fail_op == AW_OP_LIST_CHECK && e.partial_check == 5 && e.reads.size() == 1 &&
                e.out_unchanged, "unaligned entry 5: list check, no partial read");
    mem = base.clone();
    mem.write64(LIST_ADDR + 8 * 7, 64'h0001_0000_0000_0000 | 64'(partial_addr(7)));
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.partial_check == 7, "entry 7 with bit 48 set");

    // Entries past K in the last line are not checked
    mem = base.clone();
    mem.write64(LIST_ADDR + 8 * 6, 64'hFFFF_FFFF_FFFF_FFFF);
    mem.write64(LIST_ADDR + 8 * 7, 64'h3);
    e = model.predict(mem, cfg, make_merge(6), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 6, "entries past K ignored");

    // DR-19: SLVERR on partial 6's log-sum-exp line gives PAGES 6
    mem = base.clone();
    mem.rd_err[(partial_addr(6)+48'd4096)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 6, "log-sum-exp line error on partial 6");
    expect_true(e.fail_op == AW_OP_LSE_READ && e.fail_partial == 6 && e.out_unchanged &&
                !e.writes_results, "log-sum-exp line error: op and result area");
    expect_true(e.reads.size() == 1 + 7 * 5 + 5 && e.reads[31].need && e.reads[31].partial == 6 &&
                !e.reads[32].need && !e.reads[36].need && e.reads[36].partial == 7 &&
                e.reads[30].need, $sformatf("log-sum-exp line error reads:%s", reads_text(e)));

    // Result burst error on partial 2, and a later one on partial 1
    mem = base.clone();
    mem.rd_err[(partial_addr(2)+48'h9C0)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 2, "result burst error on partial 2");
    expect_true(e.fail_op == AW_OP_PARTIAL_READ && e.reads.size() == 1 + 3 * 5 + 3 * 5 &&
                e.reads[11].need && e.reads[13].need && e.reads[14].need && !e.reads[15].need &&
                e.reads[$].partial == 5, $sformatf("result burst error reads:%s", reads_text(e)));
    mem.rd_err[(partial_addr(1)+48'h40)>>6] = 1'b1;
    mem.rd_err[(partial_addr(1)+48'h1000)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 1, "errors on partials 1 and 2");
    expect_true(e.fail_op == AW_OP_LSE_READ && e.reads[6].need && !e.reads[7].need &&
                !e.reads[11].need,
                "two failing bursts of partial 1 need the first");
    mem = base.clone();
    mem.rd_err[partial_addr(0)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "result burst error on partial 0");

    // Result write error keeps PAGES K, and a record write error changes nothing
    mem = base.clone();
    mem.wr_err[(OUT_ADDR+48'd4096)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 8, "merge result write error");
    expect_true(e.fail_op == AW_OP_RESULT_WRITE && !e.out_unchanged && !e.writes_results,
                "merge result write error: area not watched");
    mem = base.clone();
    mem.wr_err[REC_ADDR[47:6]] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    model.note_record_write(mem, e, REC_ADDR);
    expect_outcome(e, AW_ST_OK, 8, "merge record write error");
    expect_true(e.record_write_err && e.record_addr == REC_ADDR, "record write error noted");

    // Two entries with one address are read and merged twice
    mem = base.clone();
    mem.write64(LIST_ADDR + 8, 64'(partial_addr(0)));
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_OK && e.result[3][3] == -3.0 && e.reads.size() == 11 &&
                e.reads[6].addr == partial_addr(0) + 48'd4096, "a partial listed twice");
  endtask

  // Bursts across 4 KiB boundaries
  task automatic test_merge_bursts();
    aw_job     job;
    aw_burst_t bursts[$];
    string     text;
    text = "";
    aw_model::merge_partial_bursts(48'h12_3F40, 3, 1'b1, bursts);
    foreach (bursts[i]) text = {text, $sformatf(" %0h+%0d", bursts[i].addr, bursts[i].beats)};
    expect_true(text == " 124f40+1 123f40+3 124000+13 124340+16 124740+16 124b40+16",
                $sformatf("partial across a boundary:%s", text));
    bursts.delete();
    text = "";
    aw_model::merge_partial_bursts(48'h12_3C00, 0, 1'b1, bursts);
    foreach (bursts[i]) text = {text, $sformatf(" %0h+%0d", bursts[i].addr, bursts[i].beats)};
    expect_true(text == " 124c00+1 123c00+16 124000+16 124400+16 124800+16",
                $sformatf("partial at 1 KiB below a boundary:%s", text));
    bursts.delete();
    text = "";
    aw_model::merge_partial_bursts(48'hFFFF_FFFF_EFC0, 0, 1'b1, bursts);
    foreach (bursts[i]) text = {text, $sformatf(" %0h+%0d", bursts[i].addr, bursts[i].beats)};
    expect_true(text == {" ffffffffffc0+1 ffffffffefc0+1 fffffffff000+15 fffffffff3c0+16",
                         " fffffffff7c0+16 fffffffffbc0+16"},
                $sformatf("partial at the top:%s", text));
    bursts.delete();
    text = "";
    job       = make_merge(40);
    job.qaddr = 64'(LIST_ADDR + 4096 - 128);
    aw_model::merge_list_bursts(job, bursts);
    foreach (bursts[i]) text = {text, $sformatf(" %0h+%0d", bursts[i].addr, bursts[i].beats)};
    expect_true(text == " 80f80+2 81000+3", $sformatf("list across a boundary:%s", text));
    bursts.delete();
    text = "";
    job.len = 16;
    aw_model::merge_list_bursts(job, bursts);
    foreach (bursts[i]) text = {text, $sformatf(" %0h+%0d", bursts[i].addr, bursts[i].beats)};
    expect_true(text == " 80f80+2", $sformatf("list up to a boundary:%s", text));
  endtask

  // ---- Whole-context bound ----
  // Two one-page attention jobs over pages 0 and 1 are merged and compared
  // with the two-page job.
  task automatic test_whole_context();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    part_job;
    aw_maskd  mask;
    aw_expect whole;
    aw_expect parts[$];
    aw_expect e;
    real      bound[16];
    real      worst;
    string    msg;
    bit       ok;
    cfg = make_cfg(0);
    mem = new();
    map_pages(mem, 2);
    for (int r = 0; r < 16; r++) begin
      for (int d = 0; d < 128; d++) begin
        put_bf16(mem, Q_ADDR + 48'(256 * r + 2 * d), real'((r * 7 + d) % 5 - 2) / 4.0);
      end
    end
    for (int p = 0; p < 2; p++) begin
      for (int t = 0; t < 64; t++) begin
        for (int d = 0; d < 128; d++) begin
          put_bf16(mem, page_base(cfg, 100 + p) + 48'(256 * t + 2 * d),
                   real'((t * 3 + d * 5 + p) % 9 - 4) / 8.0);
          put_bf16(mem, page_base(cfg, 100 + p) + 48'(16384 + 256 * t + 2 * d),
                   real'((t * 11 + d * 7 + 3 * p) % 13 - 6) / 3.0);
        end
      end
    end
    window_mask(1).store(mem, MASK_ADDR);
    whole = model.predict(mem, cfg, make_job(128, 1'b0), 1'b0, 1'b0, 16'd0);

    // Each partial as a correct block writes it
    for (int p = 0; p < 2; p++) begin
      aw_mem scratch;
      scratch         = mem.clone();
      mask            = new();
      mask.g          = 4'd1;
      mask.globals[0] = 16'(p);
      mask.store(scratch, MASK_ADDR);
      part_job = make_job(128, 1'b0);
      parts.push_back(model.predict(scratch, cfg, part_job, 1'b0, 1'b0, 16'd0));
      for (int r = 0; r < 16; r++) begin
        for (int d = 0; d < 128; d++) begin
          put_bf16(mem, partial_addr(p) + 48'(256 * r + 2 * d), parts[p].result[r][d]);
        end
        mem.write32(partial_addr(p) + 48'(4096 + 4 * r), real_to_fp32(parts[p].lse[r]));
      end
    end
    put_list(mem, 2);
    e = model.predict(mem, cfg, make_merge(2), 1'b0, 1'b0, 16'd0);
    after = mem.clone();
    write_outcome(after, e);
    model.whole_context_bound(mem, e, parts, whole, bound);
    ok = model.check_whole_context(after, OUT_ADDR, whole, bound, msg, worst);
    expect_true(ok && worst > 0.0 && worst < 1.0, $sformatf(
                "two-page merge within the whole-context bound (%.3f of it) %s", worst, msg));
    after.write16(OUT_ADDR + 48'(256 * 4 + 2 * 9), real_to_bf16(e.result[4][9] + 2.0 * bound[4]));
    expect_true(!model.check_whole_context(after, OUT_ADDR, whole, bound, msg, worst),
                "whole-context check finds a result off by twice the bound");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 6 + 2 * 100), 16'h7F80);
    expect_true(!model.check_whole_context(after, OUT_ADDR, whole, bound, msg, worst),
                "whole-context check finds an infinity");
  endtask

  // 64 partials with L = 0 and exact results 3 H(e, (d + r) mod 64) + t,
  // t = 0.49 x 2^-6, which BF16 rounds to 3 H. The merge cancels to 3 in
  // the two dimensions of column 0 and to 0 elsewhere, while the whole
  // context is t above that in every dimension.
  task automatic test_whole_context_dr18();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_expect whole;
    aw_expect parts[$];
    aw_expect e;
    real      bound[16];
    real      worst;
    real      offset;
    real      want;
    string    msg;
    bit       ok;
    cfg    = make_cfg(0);
    offset = 0.49 / 64.0;
    mem    = new();
    whole  = new();
    put_list(mem, 64);
    for (int p = 0; p < 64; p++) begin
      aw_expect part;
      part = new();
      parts.push_back(part);
    end
    for (int r = 0; r < 16; r++) begin
      whole.lse[r] = $ln(64.0);
      for (int d = 0; d < 128; d++) whole.result[r][d] = ((d + r) % 64 == 0 ? 3.0 : 0.0) + offset;
      for (int p = 0; p < 64; p++) begin
        mem.write32(partial_addr(p) + 48'(4096 + 4 * r), 32'h0);
        parts[p].lse[r] = 0.0;
        for (int d = 0; d < 128; d++) begin
          real sign;
          sign = $countones(p & ((d + r) % 64)) % 2 ? -1.0 : 1.0;
          parts[p].result[r][d] = 3.0 * sign + offset;
          put_bf16(mem, partial_addr(p) + 48'(256 * r + 2 * d), parts[p].result[r][d]);
        end
      end
    end
    e  = model.predict(mem, cfg, make_merge(64), 1'b0, 1'b0, 16'd0);
    ok = e.status == AW_ST_OK && e.result[0][0] == 3.0 && e.result[0][64] == 3.0 &&
        e.result[0][1] == 0.0 && e.result[5][59] == 3.0 && e.result[5][60] == 0.0;
    expect_true(ok, $sformatf("orthogonal partials cancel: %g %g", e.result[0][0], e.result[0][1]));

    // Bound by hand: ||m|| = 3 sqrt(2), q = 1/64, eps = 2^-8, ||O_e|| = 3 sqrt(128)
    want = 3.0 * $sqrt(2.0) / 256.0;
    for (int p = 0; p < 64; p++) begin
      int plus;
      plus = 0;
      for (int d = 0; d < 128; d++) plus += $countones(p & ((d + 7) % 64)) % 2 ? 0 : 1;
      want += ($sqrt(plus * (3.0 + offset) ** 2 + (128 - plus) * (3.0 - offset) ** 2) / 256.0 +
               ($exp(2.0 / 256.0) - 1.0) * 3.0 * $sqrt(128.0)) / 64.0;
    end
    model.whole_context_bound(mem, e, parts, whole, bound);
    expect_true(near(bound[7], want, 1.0e-12), $sformatf(
                "bound of orthogonal partials %g, expected %g", bound[7], want));
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "orthogonal partials: check against the FP64 merge");
    ok = model.check_whole_context(after, OUT_ADDR, whole, bound, msg, worst);
    expect_true(ok && near(worst, offset * $sqrt(128.0) / bound[0], 1.0e-9), $sformatf(
                "orthogonal partials within the whole-context bound (%.4f of it)", worst));
    for (int r = 0; r < 16; r++) for (int d = 0; d < 128; d++) whole.result[r][d] += 0.05;
    expect_true(!model.check_whole_context(after, OUT_ADDR, whole, bound, msg, worst),
                "a whole context 0.05 further in every dimension exceeds the bound");
  endtask

  // ---- Tree jobs ----
  function automatic aw_job make_tree_job(int unsigned len, bit append);
    aw_job job;
    job      = make_job(len, append);
    job.tree = 1'b1;
    return job;
  endfunction

  // Token t of a physical page: k[0] = key, and value in every V dimension
  function automatic void put_token(aw_mem mem, aw_cfg cfg, int unsigned ppn, int t, real key,
                                    real value);
    put_bf16(mem, page_base(cfg, ppn) + 48'(256 * t), key);
    for (int d = 0; d < 128; d++) begin
      put_bf16(mem, page_base(cfg, ppn) + 48'(16384 + 256 * t + 2 * d), value);
    end
  endfunction

  // Every result of row r is value and the log-sum-exp is lse, to 1e-12
  function automatic bit row_is(aw_expect e, int r, real value, real lse);
    if (e.row_empty[r] || !near(e.lse[r], lse, 1.0e-12)) return 1'b0;
    for (int d = 0; d < 128; d++) if (!near(e.result[r][d], value, 1.0e-12)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit row_is_empty(aw_expect e, int r);
    if (!e.row_empty[r] || !fp_is_inf(e.lse[r]) || e.lse[r] > 0.0) return 1'b0;
    for (int d = 0; d < 128; d++) if (e.result[r][d] != 0.0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int flag_count(bit flags[16]);
    int count;
    count = 0;
    foreach (flags[i]) count += flags[i];
    return count;
  endfunction

  function automatic int cell_count(bit cells[16][128]);
    int count;
    count = 0;
    foreach (cells[r, d]) count += cells[r][d];
    return count;
  endfunction

  function automatic string int_text(int values[$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  // Visited pages with their block_only and j0 fields
  function automatic void expect_tree_pages(aw_expect e, int unsigned pages[$], int block_only[$],
                                            int j0[$], string what);
    int got_block_only[$];
    expect_pages(e.visited, pages, what);
    foreach (e.block_only[i]) got_block_only.push_back(int'(e.block_only[i]));
    expect_true(got_block_only == block_only && e.j0 == j0, $sformatf(
                "%s: block_only%s and j0%s, expected%s and%s",
                what,
                int_text(
                    got_block_only
                ),
                int_text(
                    e.j0
                ),
                int_text(
                    block_only
                ),
                int_text(
                    j0
                )
                ));
  endfunction

  // LEN = T = 4 on page 0, which the mask does not select. K is zero, so
  // every seen token has weight 1, and node j holds V = j + 1. Tokens past
  // LEN hold a NaN K and an infinite V, and row word bits at or above T
  // are ignored.
  task automatic test_tree_len_t();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    real      worst;
    mem = new();
    cfg = make_cfg(0);
    job = make_tree_job(4, 1'b0);
    mask = new();
    mask.t = 5'd4;
    mask.rows = '{
        16'h0001,
        16'h0003,
        16'h0005,
        16'h000F,
        16'h0000,
        16'h0008,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1,
        16'hFFF1
    };
    mask.store(mem, MASK_ADDR, 1'b1);
    map_pages(mem, 1);
    for (int t = 0; t < 4; t++) put_token(mem, cfg, 100, t, 0.0, real'(t + 1));
    for (int t = 4; t < 64; t++) begin
      mem.write16(page_base(cfg, 100) + 48'(256 * t), 16'h7FC0);
      mem.write16(page_base(cfg, 100) + 48'(16384 + 256 * t), 16'h7F80);
    end

    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "tree LEN = T");
    expect_tree_pages(e, '{0}, '{1}, '{0}, "tree LEN = T");
    expect_true(e.tree && e.tree_t == 4 && e.rows[5] == 16'h0008 && e.writes_results,
                "tree LEN = T: T and row words as read");
    expect_true(row_is(e, 0, 1.0, 0.0) && row_is(e, 1, 1.5, $ln(2.0)) && row_is(e, 2, 2.0, $ln(2.0)
                ) && row_is(e, 3, 2.5, $ln(4.0)) && row_is(e, 5, 4.0, 0.0),
                "tree LEN = T: rows 0 to 3 and 5");
    expect_true(row_is_empty(e, 4) && e.row_tokens[4] == 0 && e.row_tokens[3] == 4,
                "tree LEN = T: a zero row word sees no token");
    begin
      bit ignored;
      ignored = 1'b1;
      for (int r = 6; r < 16; r++) ignored &= row_is(e, r, 1.0, 0.0);
      expect_true(ignored, "tree LEN = T: row word bits at or above T are ignored");
    end
    expect_true(!e.nan_k && flag_count(e.row_nan_k) == 0, "tree LEN = T: no NaN row");

    // The check takes the exact zero row
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "tree LEN = T: check of correct memory");
    after.write16(OUT_ADDR + 48'(256 * 4 + 2 * 9), 16'h0001);
    expect_true(!passes(after, cfg, e, worst),
                "tree LEN = T: check finds a result in the zero row");
    after = mem.clone();
    write_outcome(after, e);
    after.write32(OUT_ADDR + 48'(4096 + 4 * 4), 32'h0000_0000);
    expect_true(!passes(after, cfg, e, worst),
                "tree LEN = T: check finds a finite log-sum-exp in the zero row");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 4), 16'h7FC0);
    expect_true(!passes(after, cfg, e, worst), "tree LEN = T: check finds a NaN in the zero row");

    // A NaN K at node 2 reaches rows 2 and 3 alone, a NaN V at node 3 dimension 7
    // rows 3 and 5 alone
    mem.write16(page_base(cfg, 100) + 48'(256 * 2 + 2 * 5), 16'h7FC0);
    mem.write16(page_base(cfg, 100) + 48'(16384 + 256 * 3 + 2 * 7), 16'hFFC1);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "tree NaN");
    begin
      int nan_rows[$];
      int nan_columns;
      nan_columns = 0;
      for (int r = 0; r < 16; r++) if (e.row_nan_k[r]) nan_rows.push_back(r);
      foreach (e.nan_v[d]) nan_columns += e.nan_v[d];
      expect_true(int_text(nan_rows) == " 2 3" && !e.nan_k, $sformatf(
                  "tree NaN: NaN K rows%s, expected 2 3", int_text(nan_rows)));
      expect_true(e.row_nan_v[3][7] && e.row_nan_v[5][7] && cell_count(e.row_nan_v
                  ) == 2 && nan_columns == 0, "tree NaN: NaN V at rows 3 and 5 dimension 7");
    end
    expect_true(row_is(e, 0, 1.0, 0.0) && row_is(e, 1, 1.5, $ln(2.0)) && row_is_empty(e, 4),
                "tree NaN: other rows keep their values");
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "tree NaN: check of correct memory");
    put_bf16(after, OUT_ADDR + 48'(256 * 2 + 2 * 100), 2.0);
    expect_true(!passes(after, cfg, e, worst), "tree NaN: check finds a number in a NaN K row");
    after = mem.clone();
    write_outcome(after, e);
    put_bf16(after, OUT_ADDR + 48'(256 * 5 + 2 * 7), 4.0);
    expect_true(!passes(after, cfg, e, worst), "tree NaN: check finds a number at a NaN V");
    after = mem.clone();
    write_outcome(after, e);
    after.write16(OUT_ADDR + 48'(256 * 6 + 2 * 7), 16'h7FC0);
    expect_true(!passes(after, cfg, e, worst),
                "tree NaN: check finds a NaN in a row that sees none");
  endtask

  // T = 16 across a page boundary: LEN = 197, so the block is tokens 181 to
  // 196, tokens 53 to 63 of page 2 (nodes 0 to 10) and 0 to 4 of page 3
  // (nodes 11 to 15). The mask selects page 3 alone, so page 2 is visited
  // for the block and its tokens 0 to 52, with a score of 50 and a NaN V in
  // token 10, are hidden from every row. Node j holds V = j + 1 and K zero.
  task automatic test_tree_boundary();
    aw_mem    base;
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    real      worst;
    base = new();
    cfg  = make_cfg(0);
    job  = make_tree_job(197, 1'b0);
    map_pages(base, 4);
    for (int r = 0; r < 16; r++) put_bf16(base, Q_ADDR + 48'(256 * r), 1.0);
    for (int t = 0; t < 53; t++) put_token(base, cfg, 102, t, 100.0, 1000.0);
    base.write16(page_base(cfg, 102) + 48'(16384 + 256 * 10), 16'h7FC0);
    for (int t = 53; t < 64; t++) put_token(base, cfg, 102, t, 0.0, real'(t - 53 + 1));
    for (int t = 0; t < 5; t++) put_token(base, cfg, 103, t, 0.0, real'(t + 12));
    for (int t = 5; t < 64; t++) begin
      base.write16(page_base(cfg, 103) + 48'(256 * t), 16'h7FC0);
      base.write16(page_base(cfg, 103) + 48'(16384 + 256 * t), 16'h7F80);
    end
    for (int t = 0; t < 64; t++) put_token(base, cfg, 101, t, 0.0, 100.0);
    mask = window_mask(0);
    mask.t = 5'd16;
    mask.rows = '{
        16'hF800,
        16'h0001,
        16'hFFFF,
        16'h0000,
        16'h0C00,
        16'h0020,
        16'h0040,
        16'h0080,
        16'h0100,
        16'h0200,
        16'h0400,
        16'h0800,
        16'h1000,
        16'h2000,
        16'h4000,
        16'h8000
    };

    // Row 0 sees only the query page, and no token of page 2, its first page
    mem = base.clone();
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "tree block across a page boundary");
    expect_tree_pages(e, '{2, 3}, '{1, 0}, '{-53, 11}, "tree block across a page boundary");
    expect_true(row_is(e, 0, 14.0, $ln(5.0)) && row_is(e, 1, 1.0, 0.0) && row_is(
                e, 2, 8.5, $ln(16.0)) && row_is(e, 4, 11.5, $ln(2.0)),
                "tree block across a page boundary: rows 0, 1, 2 and 4");
    begin
      bit nodes;
      nodes = 1'b1;
      for (int r = 5; r < 16; r++) nodes &= row_is(e, r, real'(r + 1), 0.0);
      expect_true(nodes && row_is_empty(e, 3),
                  "tree block across a page boundary: rows 3 and 5 to 15");
    end
    expect_true(cell_count(e.row_nan_v) == 0 && flag_count(e.row_nan_k) == 0,
                "tree block across a page boundary: a hidden NaN V reaches no row");
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "tree block across a page boundary: check");

    // A global page 1, seen by every row, ahead of the block
    mem             = base.clone();
    mask.g          = 4'd1;
    mask.globals[0] = 16'd1;
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 3, "tree block with a global page");
    expect_tree_pages(e, '{1, 2, 3}, '{0, 1, 0}, '{-64, -53, 11}, "tree block with a global page");
    expect_true(row_is(e, 3, 100.0, $ln(64.0)) && row_is(e, 0, 6470.0 / 69.0, $ln(69.0)) && row_is(
                e, 1, 6401.0 / 65.0, $ln(65.0)) && row_is(e, 2, 6536.0 / 80.0, $ln(80.0)),
                "tree block with a global page: rows 0 to 3");

    // An invalid entry of the page visited for the block counts in PAGES
    mem.write32(BT_ADDR + 4 * 2, 32'h0000_0066);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_FAULT, 1, "tree fault on a block page");
    expect_true(e.fail_op == AW_OP_INVALID && !e.writes_results,
                "tree fault on a block page: no results");

    // The window reaches page 2, so its tokens before the block are seen by every row
    mem = base.clone();
    mask = window_mask(1);
    mask.t = 5'd16;
    mask.rows[0] = 16'h0001;
    mask.store(mem, MASK_ADDR, 1'b1);
    for (int t = 0; t < 53; t++) put_token(mem, cfg, 102, t, 0.0, 2.0);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_tree_pages(e, '{2, 3}, '{0, 0}, '{-53, 11}, "tree block on selected pages");
    expect_true(row_is(e, 0, 107.0 / 54.0, $ln(54.0)) && row_is(e, 1, 2.0, $ln(53.0)
                ) && e.row_tokens[1] == 53, "tree block on selected pages: rows 0 and 1");
  endtask

  // -I8 with LEN = 197 and T = 16 as above: a NaN V scale on page 2, which
  // is visited for the block, leaves only the rows that see its nodes
  // outside the range of the bound
  task automatic test_tree_scale_range();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    real      worst;
    mem = new();
    cfg = make_cfg(1);
    job = make_tree_job(197, 1'b0);
    map_pages(mem, 4);
    mem.write64(SC_ADDR + 8 * (2 * HEADS + HEAD), {32'hFFC0_0000, 32'h3F80_0000});
    mem.write64(SC_ADDR + 8 * (3 * HEADS + HEAD), {32'h3F80_0000, 32'h3F80_0000});
    for (int t = 0; t < 5; t++) begin
      for (int d = 0; d < 128; d++)
      mem.write8(page_base(cfg, 103) + 48'(8192 + 128 * t + d), 8'(t + 12));
    end
    mask = window_mask(0);
    mask.t = 5'd16;
    mask.rows[0] = 16'hF800;
    mask.rows[1] = 16'h0001;
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "tree scale range");
    expect_true(!e.scale_out_of_range && flag_count(e.row_out_of_range
                ) == 1 && e.row_out_of_range[1],
                "tree scale range: row 1 alone is outside the range");
    expect_true(row_is(e, 0, 14.0, $ln(5.0)) && row_is_empty(e, 2),
                "tree scale range: rows 0 and 2 keep their values");
    after = mem.clone();
    write_outcome(after, e);
    put_bf16(after, OUT_ADDR + 48'(256 * 1), 77.0);
    expect_true(passes(after, cfg, e, worst), "tree scale range: row 1 is not compared");
    put_bf16(after, OUT_ADDR + 48'(256 * 0), 77.0);
    expect_true(!passes(after, cfg, e, worst), "tree scale range: row 0 is compared");
  endtask

  // Mask checks of T and their rank
  task automatic test_tree_checks();
    aw_mem    base;
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    int       bad_t[3] = '{0, 17, 31};
    base = new();
    cfg  = make_cfg(0);
    map_pages(base, 2);

    foreach (bad_t[i]) begin
      mem = base.clone();
      mask = window_mask(0);
      mask.t = 5'(bad_t[i]);
      mask.store(mem, MASK_ADDR, 1'b1);
      e = model.predict(mem, cfg, make_tree_job(100, 1'b1), 1'b0, 1'b0, 16'd0);
      expect_outcome(e, AW_ST_BADDESC, 0, $sformatf("tree T = %0d", bad_t[i]));
      expect_true(
          e.fail_op == AW_OP_MASK_CHECK && e.mask_check == 6 && e.append_unchanged &&
                  !e.append_written && e.out_unchanged,
          $sformatf("tree T = %0d fails mask check 6 and writes nothing", bad_t[i]));
    end

    // T above LEN fails, T equal to LEN passes
    mem = base.clone();
    mask = window_mask(0);
    mask.t = 5'd4;
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, make_tree_job(3, 1'b0), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.mask_check == 6, "tree T = 4 above LEN = 3");
    e = model.predict(mem, cfg, make_tree_job(4, 1'b0), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "tree T = LEN = 4");

    // Without TREE a nonzero T is a reserved bit, and with TREE bits [63:41] are
    e = model.predict(mem, cfg, make_job(100, 1'b0), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.mask_check == 1, "T without TREE is reserved");
    mask.rsvd1 = 28'h20;
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, make_tree_job(100, 1'b0), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.mask_check == 1, "tree with bit 41 set");
    mask.rsvd1 = 28'h0;
    mask.t     = 5'd16;
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, make_tree_job(100, 1'b0), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "tree T = 16");

    // TREE with LEN 0 is descriptor check 3, after check 2
    e = model.predict(mem, cfg, make_tree_job(0, 1'b0), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.desc_check == 3, "TREE with LEN 0");
    e = model.predict(mem, cfg, make_tree_job(0, 1'b1), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.desc_check == 2, "TREE with LEN 0 and APPEND");

    // A read error on line 0 or line 1 ranks ahead of every check, and a bad T
    // ahead of the Q read
    mem = base.clone();
    mask = window_mask(0);
    mask.t = 5'd0;
    mask.n = 8'd65;
    mask.store(mem, MASK_ADDR, 1'b1);
    mem.rd_err[(MASK_ADDR+64)>>6] = 1'b1;
    e = model.predict(mem, cfg, make_tree_job(100, 1'b1), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "tree line 1 error before a bad header");
    expect_true(e.fail_op == AW_OP_MASK_READ, "tree line 1 error is the mask header read's");
    mem.rd_err.delete((MASK_ADDR + 64) >> 6);
    mem.rd_err[MASK_ADDR>>6] = 1'b1;
    e = model.predict(mem, cfg, make_tree_job(100, 1'b1), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BUSERR && e.fail_op == AW_OP_MASK_READ, "tree line 0 error");
    mem.rd_err.delete(MASK_ADDR >> 6);
    mem.rd_err[(Q_ADDR+64)>>6] = 1'b1;
    mask.n = 8'd0;
    mask.store(mem, MASK_ADDR, 1'b1);
    e = model.predict(mem, cfg, make_tree_job(100, 1'b1), 1'b0, 1'b0, 16'd0);
    expect_true(e.status == AW_ST_BADDESC && e.mask_check == 6, "tree bad T before a Q error");
  endtask

  // Extent, bursts, line 1 and the leaf lines of a tree job
  task automatic test_tree_lines();
    aw_mem    base;
    aw_mem    mem;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    int       lines;

    job = make_tree_job(1, 1'b0);
    expect_true(aw_model::mask_read_lines(job) == 3 && aw_model::mask_header_lines(job
                ) == 2 && aw_model::mask_leaf_line(job) == 2, "tree qp 0 reads lines 0 to 2");
    job.len = 512 * 64;
    expect_true(aw_model::mask_read_lines(job) == 3 && burst_text(job) == " 000000040000+3",
                $sformatf("tree qp 511:%s", burst_text(job)));
    job.len = 512 * 64 + 1;
    expect_true(aw_model::mask_read_lines(job) == 4 && burst_text(job) == " 000000040000+4",
                $sformatf("tree qp 512:%s", burst_text(job)));
    job.len = 1048576;
    expect_true(aw_model::mask_read_lines(job) == 34 && burst_text(job
                ) == " 000000040000+16 000000040400+16 000000040800+2", $sformatf(
                "tree qp 16,383:%s", burst_text(job)));
    job.maskaddr = 64'(MASK_ADDR + 3968);
    expect_true(burst_text(job) == " 000000040f80+2 000000041000+16 000000041400+16", $sformatf(
                "tree qp 16,383 at offset 3,968:%s", burst_text(job)));
    job.len = 512 * 64;
    expect_true(burst_text(job) == " 000000040f80+2 000000041000+1", $sformatf(
                "tree qp 511 at offset 3,968:%s", burst_text(job)));
    job.len = 512 * 64 + 1;
    expect_true(burst_text(job) == " 000000040f80+2 000000041000+2", $sformatf(
                "tree qp 512 at offset 3,968:%s", burst_text(job)));

    // Line 1 error with BITMAP clear: bus error, no append, no results
    base = new();
    cfg  = make_cfg(0);
    map_pages(base, 520);
    for (int b = 0; b < 512; b++) base.write8(AP_ADDR + 48'(b), 8'(b + 3));
    mem = base.clone();
    mask = window_mask(0);
    mask.t = 5'd3;
    mask.rows = '{default: 16'h0007};
    mask.store(mem, MASK_ADDR, 1'b1);
    mem.rd_err[(MASK_ADDR+64)>>6] = 1'b1;
    e = model.predict(mem, cfg, make_tree_job(100, 1'b1), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "tree line 1 error with append");
    expect_true(
        e.fail_op == AW_OP_MASK_READ && !e.append_written && !e.append_optional &&
                e.append_unchanged && !e.writes_results && e.out_unchanged,
        "tree line 1 error: nothing written but the record");
    mask.t = 5'd0;
    mask.store(mem, MASK_ADDR);
    e = model.predict(mem, cfg, make_job(100, 1'b1), 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 1, "line 1 error without TREE or BITMAP");
    expect_true(e.append_written, "line 1 error without TREE: append written");

    // Leaf words from line 2: summary bits 0 to 9 with leaf word i = 1 << i
    mask = new();
    mask.bitmap = 1'b1;
    mask.t = 5'd1;
    for (int r = 0; r < 16; r++) mask.rows[r] = 16'h1 << r;
    for (int i = 0; i < 10; i++) begin
      mask.summary[i] = 1'b1;
      mask.leaves.push_back(64'h1 << i);
    end
    mem = base.clone();
    mask.store(mem, MASK_ADDR, 1'b1);
    job = make_tree_job(512 * 64, 1'b0);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 9, "tree bitmap at qp 511");
    expect_tree_pages(e, '{0, 65, 130, 195, 260, 325, 390, 455, 511}, '{0, 0, 0, 0, 0, 0, 0, 0, 1},
                      '{-64, -64, -64, -64, -64, -64, -64, -64, -63}, "tree bitmap at qp 511");
    expect_true(
        e.row_tokens[0] == 8 * 64 + 1 && e.row_tokens[1] == 8 * 64,
        "tree bitmap at qp 511: row 0 sees node 0 and the selected pages, row 1 these alone");
    mem.rd_err[(MASK_ADDR+192)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 9, "tree leaf line 3 not needed at c = 8");
    mem.rd_err[(MASK_ADDR+128)>>6] = 1'b1;
    e = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "tree leaf line 2 needed");
    expect_true(e.fail_op == AW_OP_LEAF_READ, "tree leaf line 2 error is a leaf read");
    mem.rd_err.delete((MASK_ADDR + 128) >> 6);
    job = make_tree_job(512 * 64 + 1, 1'b0);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_BUSERR, 0, "tree leaf line 3 needed at c = 9");

    // A dump lists lines 0 to 3 at qp 512
    model.collect = 1'b1;
    e = model.predict(base, cfg, job, 1'b0, 1'b0, 16'd0);
    model.collect = 1'b0;
    lines = 0;
    for (int i = 0; i < 40; i++) lines += model.touched.exists((MASK_ADDR >> 6) + i);
    expect_true(lines == 4, $sformatf("tree qp 512 touches %0d mask lines, expected 4", lines));
  endtask

  // LEN = 67, T = 5: nodes 0 and 1 are tokens 62 and 63 of page 0, which is
  // visited for the block, and nodes 2 to 4 tokens 0 to 2 of page 1. The
  // append writes node 4, whose V of 5 replaces 1,000 in memory. Rows 3 to
  // 15 have zero row words, and page 1 holds no token before the block.
  task automatic test_tree_append();
    aw_mem    mem;
    aw_mem    after;
    aw_cfg    cfg;
    aw_job    job;
    aw_maskd  mask;
    aw_expect e;
    real      worst;
    bit       empty;
    mem = new();
    cfg = make_cfg(0);
    map_pages(mem, 2);
    put_token(mem, cfg, 100, 62, 0.0, 1.0);
    put_token(mem, cfg, 100, 63, 0.0, 2.0);
    put_token(mem, cfg, 101, 0, 0.0, 3.0);
    put_token(mem, cfg, 101, 1, 0.0, 4.0);
    put_token(mem, cfg, 101, 2, 3.0, 1000.0);
    for (int d = 0; d < 128; d++) put_bf16(mem, AP_ADDR + 48'(256 + 2 * d), 5.0);
    mask = window_mask(0);
    mask.t = 5'd5;
    mask.rows[0] = 16'h0010;
    mask.rows[1] = 16'h001F;
    mask.rows[2] = 16'h0003;
    mask.store(mem, MASK_ADDR, 1'b1);
    job = make_tree_job(67, 1'b1);
    e   = model.predict(mem, cfg, job, 1'b0, 1'b0, 16'd0);
    expect_outcome(e, AW_ST_OK, 2, "tree append");
    expect_tree_pages(e, '{0, 1}, '{1, 0}, '{-62, 2}, "tree append");
    expect_true(e.append_written && e.append_k_addr == page_base(cfg, 101
                ) + 48'(256 * 2) && e.append_v_addr == page_base(cfg, 101) + 48'(16384 + 256 * 2),
                $sformatf("tree append: slot 2 of page 1, K at %h", e.append_k_addr));
    expect_true(row_is(e, 0, 5.0, 0.0) && row_is(e, 1, 3.0, $ln(5.0)) && row_is(e, 2, 1.5, $ln(2.0)
                ), "tree append: rows 0 to 2 see the appended node");
    empty = 1'b1;
    for (int r = 3; r < 16; r++) empty &= row_is_empty(e, r);
    expect_true(empty, "tree append: rows with zero words see no token of a selected page");
    after = mem.clone();
    write_outcome(after, e);
    expect_true(passes(after, cfg, e, worst), "tree append: check of correct memory");
  endtask

  // Model functions of the token fields
  task automatic test_tree_fields();
    aw_job       job;
    aw_maskd     mask;
    int          parent    [5] = '{-1, 0, 0, 1, 3};
    int unsigned pages     [$];
    bit          block_only[$];
    int          j0        [$];
    expect_true(aw_maskd::path_word(parent, 4) == 16'h001B && aw_maskd::path_word(parent, 2
                ) == 16'h0005 && aw_maskd::path_word(parent, 0) == 16'h0001,
                "row words of a parent array");
    mask   = window_mask(0);
    mask.t = 5'd16;
    for (int r = 0; r < 16; r++) mask.rows[r] = 16'h1 << r;
    job = make_tree_job(197, 1'b0);
    expect_true(aw_model::tree_j0(job, mask, 3) == 11 && aw_model::tree_j0(job, mask, 2
                ) == -53 && aw_model::tree_j0(job, mask, 1) == -64 && aw_model::tree_j0(
                make_job(197, 1'b0), mask, 3) == -64, "j0 of pages 1 to 3");
    expect_true(aw_model::token_rows(job, mask, 2, 1'b1, 52) == 16'h0000 && aw_model::token_rows(
                job, mask, 2, 1'b1, 53) == 16'h0001 && aw_model::token_rows(job, mask, 2, 1'b0, 10
                ) == 16'hFFFF && aw_model::token_rows(job, mask, 3, 1'b0, 4
                ) == 16'h8000 && aw_model::token_rows(job, mask, 3, 1'b0, 5
                ) == 16'h0000 && aw_model::token_rows(make_job(197, 1'b0), mask, 3, 1'b0, 4
                ) == 16'hFFFF, "visibility vectors");
    model.tree_pages(job, mask, pages, block_only, j0);
    expect_true(
        list_text(pages
        ) == " 2 3" && block_only.size() == 2 && block_only[0] && !block_only[1] && int_text(j0
        ) == " -53 11" && model.page_selected(job, mask, 3) && !model.page_selected(job, mask, 2),
        "tree pages of LEN 197");
    job.len = 64 * 3 + 16;
    model.tree_pages(job, mask, pages, block_only, j0);
    expect_true(list_text(pages) == " 3" && int_text(j0) == " 0",
                "block at token 0 of the query page");
  endtask

  // ---- Tree rules written out a second time ----
  function automatic bit [31:0] sweep_next(ref bit [63:0] state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  // Random tree jobs: the visited pages, their fields, the pages that the
  // mask selects and the rows that see each token, each against the rules
  // of the interface taken one by one. Every job also goes through predict,
  // whose rows must see the same tokens, token by token in seen_rows and in
  // their counts.
  task automatic test_tree_sweep();
    bit [63:0] state;
    aw_mem     mem;
    aw_cfg     cfg;
    int        wrong;
    int        bitmaps;
    int        tokens;
    state   = 64'h7A5E_1234_9876_0001;
    wrong   = 0;
    bitmaps = 0;
    tokens  = 0;
    cfg     = make_cfg(0);
    mem     = new();
    map_pages(mem, 400);
    for (int n = 0; n < 400; n++) begin
      aw_job       job;
      aw_maskd     mask;
      aw_expect    e;
      aw_mem       job_mem;
      int unsigned len;
      int unsigned qp;
      int unsigned t;
      int unsigned first;
      int unsigned limit;
      int unsigned groups;
      bit          selected   [];
      int unsigned want       [$];
      int unsigned got        [$];
      bit          block_only [$];
      int          j0         [$];
      int unsigned seen_count [16];

      // Length at the page ends, LEN = T, anywhere, or across several
      // summary groups
      case (sweep_next(state) % 5)
        0: len = 64 * (1 + sweep_next(state) % 40) + 1 + sweep_next(state) % 16;
        1: len = 1 + sweep_next(state) % 16;
        2: len = 64 * (1 + sweep_next(state) % 40) - sweep_next(state) % 3;
        3: len = 64 * (60 + sweep_next(state) % 320) + 1 + sweep_next(state) % 64;
        default: len = 1 + sweep_next(state) % 2900;
      endcase
      limit = len < 16 ? len : 16;
      t     = sweep_next(state) % 3 == 0 ? limit : 1 + sweep_next(state) % limit;
      qp    = (len - 1) / 64;
      first = len - t;

      mask        = new();
      mask.t      = 5'(t);
      mask.win_en = sweep_next(state) % 2 == 1;
      mask.w      = 8'(sweep_next(state) % 4);
      mask.n      = 8'(sweep_next(state) % 3);
      mask.d      = 8'(1 + sweep_next(state) % 8);
      mask.g      = 4'(sweep_next(state) % 3);
      for (int g = 0; g < 8; g++) mask.globals[g] = 16'(sweep_next(state) % (qp + 3));
      for (int r = 0; r < 16; r++) begin
        mask.rows[r] = sweep_next(state) % 5 == 0 ? 16'h0 : 16'(sweep_next(state));
      end

      // A bitmap in one job of three, over the groups up to the query
      // page's and one above it. Leaf words are sparse, and one in four is
      // zero.
      if (sweep_next(state) % 3 == 0) begin
        mask.bitmap = 1'b1;
        bitmaps++;
        groups = qp / 64 + 2;
        for (int unsigned i = 0; i < groups; i++) begin
          bit [63:0] leaf;
          if (sweep_next(state) % 4 == 0) continue;
          leaf = '1;
          for (int k = 0; k < 6; k++) leaf[32*(k%2)+:32] &= sweep_next(state);
          if (sweep_next(state) % 4 == 0) leaf = '0;
          mask.summary[i] = 1'b1;
          mask.leaves.push_back(leaf);
        end
      end
      job = make_tree_job(len, 1'b0);

      // Rules 1 to 4 select, rule 5 adds the pages from LEN - T to LEN - 1.
      // The leaf word of a summary bit is found by counting the set bits
      // below it.
      selected = new[qp + 1];
      for (int unsigned p = 0; p <= qp; p++) begin
        selected[p] = mask.win_en && int'(qp) - int'(mask.w) <= int'(p);
        for (int k = 1; k <= mask.n; k++) begin
          if (int'(p) == int'(qp) - k * int'(mask.d)) selected[p] = 1'b1;
        end
        for (int g = 0; g < mask.g; g++) if (p == 32'(mask.globals[g])) selected[p] = 1'b1;
        if (mask.bitmap && mask.summary[p/64]) begin
          int leaf = 0;
          for (int unsigned i = 0; i < p / 64; i++) leaf += mask.summary[i];
          if (mask.leaves[leaf][p%64]) selected[p] = 1'b1;
        end
        if (selected[p] || p >= first / 64) want.push_back(p);
        if (model.page_selected(job, mask, p) != selected[p]) wrong++;
      end
      model.tree_pages(job, mask, got, block_only, j0);
      if (got != want) begin
        wrong++;
        $display("MISMATCH sweep LEN %0d T %0d: visited%s, expected%s", len, t, list_text(got),
                 list_text(want));
        continue;
      end

      job_mem = mem.clone();
      mask.store(job_mem, MASK_ADDR, 1'b1);
      e = model.predict(job_mem, cfg, job, 1'b0, 1'b0, 16'd0);
      if (e.status != AW_ST_OK || e.visited != want) begin
        wrong++;
        $display("MISMATCH sweep LEN %0d T %0d: status %0d, predicted%s, expected 0 and%s", len, t,
                 e.status, list_text(e.visited), list_text(want));
        continue;
      end

      // Node j = 64p + t - (LEN - T) on a page of the block, row bit j for
      // tokens of the block, the page's selection for the tokens before it.
      // Tokens at or past LEN are masked, and no row sees them.
      seen_count = '{default: 0};
      foreach (got[i]) begin
        int unsigned p;
        int          want_j0;
        p       = got[i];
        want_j0 = p >= first / 64 ? int'(64 * p) - int'(first) : -64;
        if (block_only[i] != !selected[p] || j0[i] != want_j0) begin
          wrong++;
          $display("MISMATCH sweep LEN %0d T %0d page %0d: block_only %0d j0 %0d, expected %0d %0d",
                   len, t, p, block_only[i], j0[i], !selected[p], want_j0);
        end
        for (int token = 0; token < 64; token++) begin
          int unsigned index;
          bit   [15:0] rows;
          index = 64 * p + 32'(token);
          for (int r = 0; r < 16; r++) begin
            if (index >= len) rows[r] = 1'b0;
            else if (index >= first) rows[r] = mask.rows[r][index-first];
            else rows[r] = selected[p];
            seen_count[r] += rows[r];
          end
          if (aw_model::token_rows(job, mask, p, !selected[p], token) != rows) begin
            wrong++;
            $display("MISMATCH sweep LEN %0d T %0d page %0d token %0d: rows %04h, expected %04h",
                     len, t, p, token, aw_model::token_rows(job, mask, p, !selected[p], token),
                     rows);
          end
          if (index < len) begin
            tokens++;
            if (model.seen_rows(e, i, token) != rows) begin
              wrong++;
              $display("MISMATCH sweep LEN %0d T %0d page %0d token %0d: predict sees rows %04h, expected %04h",
                       len, t, p, token, model.seen_rows(e, i, token), rows);
            end
          end
        end
      end

      // A row that sees no token is empty
      for (int r = 0; r < 16; r++) begin
        if (e.row_tokens[r] != seen_count[r] || e.row_empty[r] != (seen_count[r] == 0)) begin
          wrong++;
          $display("MISMATCH sweep LEN %0d T %0d row %0d: %0d tokens seen, expected %0d", len, t,
                   r, e.row_tokens[r], seen_count[r]);
        end
      end
    end
    $display("tree sweep: 400 jobs, %0d with a bitmap, %0d tokens", bitmaps, tokens);
    expect_true(wrong == 0 && bitmaps > 100, $sformatf(
                "400 random tree jobs (%0d with a bitmap, %0d tokens) against the page and row rules: %0d differences",
                bitmaps, tokens, wrong));
  endtask

  // Start-read bursts at every 128-byte offset in a 4 KiB page, with and
  // without TREE, built line by line: a burst starts at line 0, after 16
  // lines and at a 4 KiB boundary
  task automatic test_mask_burst_sweep();
    int unsigned qps[6] = '{0, 511, 512, 1023, 8191, 16383};
    int          wrong;
    wrong = 0;
    for (int tree = 0; tree < 2; tree++) begin
      foreach (qps[q]) begin
        for (int offset = 0; offset < 32; offset++) begin
          aw_job        job;
          bit    [47:0] addrs       [$];
          int           beats       [$];
          bit    [47:0] want_addrs  [$];
          int           want_beats  [$];
          int unsigned  last;
          job          = make_job(64 * qps[q] + 1, 1'b0);
          job.tree     = tree == 1;
          job.maskaddr = 64'(MASK_ADDR) + 64'(128 * offset);
          last         = 32'(1 + tree) + qps[q] / 512;
          for (int unsigned line = 0; line <= last; line++) begin
            bit [47:0] addr;
            addr = job.maskaddr[47:0] + 48'(64 * line);
            if (line == 0 || want_beats[$] == 16 || addr[11:0] == 0) begin
              want_addrs.push_back(addr);
              want_beats.push_back(0);
            end
            want_beats[$]++;
          end
          aw_model::mask_read_bursts(job, addrs, beats);
          if (addrs != want_addrs || beats != want_beats || beats.size() > 3 || beats[0] < 2 ||
              aw_model::mask_read_lines(job) != last + 1) begin
            wrong++;
            $display("MISMATCH bursts TREE %0d qp %0d offset %0d:%s", tree, qps[q], 128 * offset,
                     burst_text(job));
          end
        end
      end
    end
    expect_true(wrong == 0, $sformatf("mask start bursts at 32 offsets: %0d differences", wrong));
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
    test_merge_values();
    test_merge_special_rows();
    test_merge_flush();
    test_merge_checks();
    test_merge_errors();
    test_merge_bursts();
    test_whole_context();
    test_whole_context_dr18();
    test_tree_len_t();
    test_tree_boundary();
    test_tree_scale_range();
    test_tree_checks();
    test_tree_lines();
    test_tree_append();
    test_tree_fields();
    test_tree_sweep();
    test_mask_burst_sweep();
    $display("%0d checks, %0d mismatches", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED");
    $finish;
  end
endmodule
