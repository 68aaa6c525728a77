// ============================================================================
// tb_aw_qk.sv : Score array scores, tail mask, skips and page period
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_qk #(
    parameter VARIANT = 0
);

  `include "aw_params.vh"

  localparam bit I8 = (VARIANT == AW_VARIANT_I8);
  localparam int K_BEATS = I8 ? 128 : 256;
  localparam int PAGE_PERIOD = 256;
  localparam int PERIOD_PAGES = 12;
  localparam int RANDOM_JOBS = 60;
  localparam int BANKS = AW_SCORE_BANKS;
  localparam int SKIP_PAGES_MIN = 10;
  localparam real LOG2E = 1.4426950408889634;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // ---- DUT ----
  // ==========================================================================
  // Reset falls before the first clock edge, so every asynchronous reset
  // sees an edge whatever the simulator's start values.
  logic rst_n = 1'b1;
  initial #0.5 rst_n = 1'b0;
  logic sched_slot_valid = 1'b0;
  logic qk_slot_ready;
  logic [AW_SLOT_W-1:0] sched_slot_id;
  logic [AW_CTX_W-1:0] sched_slot_ctx;
  logic sched_slot_first;
  logic sched_slot_last;
  logic [AW_COUNT_W-1:0] sched_slot_count;
  logic [AW_FP_W-1:0] sched_slot_scale;
  logic [AW_FP_W-1:0] sched_slot_kscale;
  logic [AW_FP_W-1:0] sched_slot_vscale;
  logic [AW_SLOTS-1:0] kvbuf_k_ready = '0;
  logic [AW_SLOTS-1:0] kvbuf_k_err = '0;
  logic [AW_CTX_NUM-1:0] sched_ctx_err;
  logic qk_buf_rd_en;
  logic [AW_SLOT_W-1:0] qk_buf_rd_slot;
  logic [AW_BUF_ADDR_W-1:0] qk_buf_rd_addr;
  logic [AW_DATA_W-1:0] kvbuf_k_rdata;
  logic qk_k_release;
  logic [AW_SLOT_W-1:0] qk_k_release_slot;
  logic qk_q_rd_en;
  logic [AW_QSTORE_ADDR_W-1:0] qk_q_rd_addr;
  logic sched_q_rd_gnt;
  logic sched_q_rd_valid;
  logic [AW_DATA_W-1:0] sched_q_rd_data;
  logic qk_sc_wr_en;
  logic [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank;
  logic [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr;
  logic [AW_ROW_FP_W-1:0] qk_sc_wr_data;
  logic qk_page_valid;
  logic smax_page_ready = 1'b0;
  logic [AW_SCORE_BANK_W-1:0] qk_page_bank;
  logic qk_page_skip;
  logic [AW_SLOT_W-1:0] qk_page_slot;
  logic [AW_CTX_W-1:0] qk_page_ctx;
  logic qk_page_first;
  logic qk_page_last;
  logic [AW_COUNT_W-1:0] qk_page_count;
  logic [AW_FP_W-1:0] qk_page_vscale;
  logic [AW_ROW_FP_W-1:0] qk_page_max;
  logic smax_bank_free = 1'b0;
  logic [AW_SCORE_BANK_W-1:0] smax_bank_free_id = '0;

  aw_qk #(
      .VARIANT(VARIANT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .sched_slot_valid (sched_slot_valid),
      .qk_slot_ready    (qk_slot_ready),
      .sched_slot_id    (sched_slot_id),
      .sched_slot_ctx   (sched_slot_ctx),
      .sched_slot_first (sched_slot_first),
      .sched_slot_last  (sched_slot_last),
      .sched_slot_count (sched_slot_count),
      .sched_slot_scale (sched_slot_scale),
      .sched_slot_kscale(sched_slot_kscale),
      .sched_slot_vscale(sched_slot_vscale),
      .kvbuf_k_ready    (kvbuf_k_ready),
      .kvbuf_k_err      (kvbuf_k_err),
      .sched_ctx_err    (sched_ctx_err),
      .qk_buf_rd_en     (qk_buf_rd_en),
      .qk_buf_rd_slot   (qk_buf_rd_slot),
      .qk_buf_rd_addr   (qk_buf_rd_addr),
      .kvbuf_k_rdata    (kvbuf_k_rdata),
      .qk_k_release     (qk_k_release),
      .qk_k_release_slot(qk_k_release_slot),
      .qk_q_rd_en       (qk_q_rd_en),
      .qk_q_rd_addr     (qk_q_rd_addr),
      .sched_q_rd_gnt   (sched_q_rd_gnt),
      .sched_q_rd_valid (sched_q_rd_valid),
      .sched_q_rd_data  (sched_q_rd_data),
      .qk_sc_wr_en      (qk_sc_wr_en),
      .qk_sc_wr_bank    (qk_sc_wr_bank),
      .qk_sc_wr_addr    (qk_sc_wr_addr),
      .qk_sc_wr_data    (qk_sc_wr_data),
      .qk_page_valid    (qk_page_valid),
      .smax_page_ready  (smax_page_ready),
      .qk_page_bank     (qk_page_bank),
      .qk_page_skip     (qk_page_skip),
      .qk_page_slot     (qk_page_slot),
      .qk_page_ctx      (qk_page_ctx),
      .qk_page_first    (qk_page_first),
      .qk_page_last     (qk_page_last),
      .qk_page_count    (qk_page_count),
      .qk_page_vscale   (qk_page_vscale),
      .qk_page_max      (qk_page_max),
      .smax_bank_free   (smax_bank_free),
      .smax_bank_free_id(smax_bank_free_id)
  );

  // ==========================================================================
  // ---- Settings of the current phase ----
  // ==========================================================================
  int grant_pct = 100;
  int take_pct = 100;
  int offer_pct = 100;
  int ready_delay_max = 0;
  int hold_min = 4;
  int hold_max = 4;
  int error_pct = 0;
  int job_error_pct = 0;
  int subnormal_pct = 0;
  int errors = 0;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("ERROR: %0d %s", cycle, text);
  endfunction

  // ==========================================================================
  // ---- Q store and K buffers ----
  // ==========================================================================
  logic [AW_DATA_W-1:0] q_store[AW_CTX_NUM][AW_ROWS*4];
  logic [AW_DATA_W-1:0] k_buf[AW_SLOTS][256];
  // The stimulus task and the clocked blocks below both write these flags,
  // so they are unpacked: Verilator commits a nonblocking write to one bit
  // of a packed vector by copying the whole vector, which would undo a
  // blocking write of another bit in the same time step.
  bit slot_busy[AW_SLOTS] = '{default: 1'b0};
  bit ctx_err[AW_CTX_NUM] = '{default: 1'b0};

  for (genvar c = 0; c < AW_CTX_NUM; c++) begin : g_ctx_err
    assign sched_ctx_err[c] = ctx_err[c];
  end

  logic [AW_SLOTS-1:0] slot_err = '0;
  logic [AW_CTX_W-1:0] slot_ctx[AW_SLOTS];
  longint ready_at[AW_SLOTS];

  // Q words return two cycles after their grant, in order
  logic [AW_QSTORE_ADDR_W-1:0] q_addr_d1;
  logic [AW_QSTORE_ADDR_W-1:0] q_addr_d2;
  logic q_take_d1 = 1'b0;
  logic q_take_d2 = 1'b0;

  always @(posedge clk) sched_q_rd_gnt <= rst_n && chance(grant_pct);

  always @(posedge clk) begin
    q_take_d1 <= qk_q_rd_en && sched_q_rd_gnt;
    q_addr_d1 <= qk_q_rd_addr;
    q_take_d2 <= q_take_d1;
    q_addr_d2 <= q_addr_d1;
  end

  assign sched_q_rd_valid = q_take_d2;
  assign sched_q_rd_data  = q_store[q_addr_d2[7:6]][q_addr_d2[5:0]];

  // K reads return AW_KVBUF_RD_LAT (two) cycles after the enable
  logic [AW_SLOT_W-1:0] k_slot_d1;
  logic [AW_BUF_ADDR_W-1:0] k_addr_d1;

  always @(posedge clk) begin
    k_slot_d1     <= qk_buf_rd_slot;
    k_addr_d1     <= qk_buf_rd_addr;
    kvbuf_k_rdata <= k_buf[k_slot_d1][k_addr_d1];
  end

  // A K half becomes ready after its delay and stays ready until released.
  // A half with a read error shows its flag from the same edge, and its job
  // is in error from then on.
  always @(posedge clk) begin
    for (int s = 0; s < AW_SLOTS; s++) begin
      if (slot_busy[s] && !kvbuf_k_ready[s] && (cycle >= ready_at[s])) begin
        kvbuf_k_ready[s] <= 1'b1;
        kvbuf_k_err[s]   <= slot_err[s];
        if (slot_err[s]) ctx_err[slot_ctx[s]] <= 1'b1;
      end
    end
    if (qk_k_release) begin
      kvbuf_k_ready[qk_k_release_slot] <= 1'b0;
      kvbuf_k_err[qk_k_release_slot]   <= 1'b0;
      slot_busy[qk_k_release_slot]     <= 1'b0;
    end
  end

  // ==========================================================================
  // ---- Reference model ----
  // ==========================================================================
  typedef struct {
    logic [AW_SLOT_W-1:0]  slot;
    logic [AW_CTX_W-1:0]   ctx;
    bit                    first;
    bit                    last;
    logic [AW_COUNT_W-1:0] count;
    logic [AW_FP_W-1:0]    scale;
    logic [AW_FP_W-1:0]    kscale;
    logic [AW_FP_W-1:0]    vscale;
    bit                    skip;
    bit                    may_skip;
    real                   score[AW_PAGE_TOKENS][AW_ROWS];
    real                   bound[AW_PAGE_TOKENS][AW_ROWS];
  } page_t;

  page_t entries [$];
  page_t expected[$];

  function automatic real fp32_real(logic [31:0] bits);
    return real'($bitstoshortreal(bits));
  endfunction

  function automatic real bf16_real(logic [15:0] bits);
    return fp32_real({bits, 16'h0000});
  endfunction

  function automatic logic [15:0] random_bf16();
    return {1'($urandom), 8'($urandom_range(130, 120)), 7'($urandom)};
  endfunction

  function automatic real q_value(logic [AW_CTX_W-1:0] ctx, int row, int dim);
    return bf16_real(q_store[ctx][row*4+dim/32][(dim%32)*16+:16]);
  endfunction

  function automatic real k_value(int slot, int token, int dim);
    if (I8) return real'($signed(k_buf[slot][token*2+dim/64][(dim%64)*8+:8]));
    return bf16_real(k_buf[slot][token*4+dim/32][(dim%32)*16+:16]);
  endfunction

  // The bound covers FP32 rounding in the products' tree, the chunk sums and
  // the page constant, whose exact value is also rounded to FP32.
  function automatic void predict(ref page_t page);
    real c;
    real sum;
    real magnitude;
    real product;
    c = fp32_real(page.scale) * LOG2E;
    // A subnormal K scale is read as zero
    if (I8) c = (page.kscale[30:23] == 8'd0) ? 0.0 : c * fp32_real(page.kscale);
    for (int t = 0; t < AW_PAGE_TOKENS; t++) begin
      for (int r = 0; r < AW_ROWS; r++) begin
        sum = 0.0;
        magnitude = 0.0;
        for (int d = 0; d < 128; d++) begin
          product = q_value(page.ctx, r, d) * k_value(page.slot, t, d);
          sum += product;
          magnitude += (product < 0.0) ? -product : product;
        end
        page.score[t][r] = c * sum;
        page.bound[t][r] = ((c < 0.0) ? -c : c) * magnitude * (2.0 ** -19) + 1.0e-30;
      end
    end
  endfunction

  // ==========================================================================
  // ---- Slot queue driver ----
  // ==========================================================================
  // The skip flag of the offered entry, for the page period monitor
  bit offer_skip = 1'b0;

  always @(posedge clk) begin
    if (sched_slot_valid && qk_slot_ready) begin
      void'(entries.pop_front());
      sched_slot_valid <= 1'b0;
    end else if (!sched_slot_valid && (entries.size() > 0) && chance(offer_pct)) begin
      sched_slot_valid  <= 1'b1;
      sched_slot_id     <= entries[0].slot;
      sched_slot_ctx    <= entries[0].ctx;
      sched_slot_first  <= entries[0].first;
      offer_skip        <= entries[0].skip;
      sched_slot_last   <= entries[0].last;
      sched_slot_count  <= entries[0].count;
      sched_slot_scale  <= entries[0].scale;
      sched_slot_kscale <= entries[0].kscale;
      sched_slot_vscale <= entries[0].vscale;
    end
  end

  // ==========================================================================
  // ---- Score banks and page consumer ----
  // ==========================================================================
  logic [AW_ROW_FP_W-1:0] bank_mem[BANKS][AW_PAGE_TOKENS];
  longint free_at[BANKS] = '{default: -1};
  int pages_done = 0;
  int pages_skipped = 0;
  int subnormal_pages = 0;

  always @(posedge clk) begin
    if (qk_sc_wr_en) bank_mem[qk_sc_wr_bank][qk_sc_wr_addr] <= qk_sc_wr_data;
  end

  always @(posedge clk) smax_page_ready <= rst_n && chance(take_pct);

  // One bank is returned a cycle at most, as aw_smax does
  always @(posedge clk) begin
    bit returned;
    returned = 1'b0;
    if (qk_page_valid && smax_page_ready) begin
      check_page(qk_page_bank);
      free_at[qk_page_bank] = cycle + $urandom_range(hold_max, hold_min);
    end
    for (int b = 0; b < BANKS; b++) begin
      if ((free_at[b] >= 0) && (cycle >= free_at[b]) && !returned) begin
        returned = 1'b1;
        smax_bank_free_id <= AW_SCORE_BANK_W'(b);
        free_at[b] = -1;
      end
    end
    smax_bank_free <= returned;
  end

  task automatic check_page(logic [AW_SCORE_BANK_W-1:0] bank);
    page_t page;
    logic [31:0] got;
    real value;
    real diff;
    if (expected.size() == 0) begin
      fail("page offered with none expected");
      return;
    end
    page = expected.pop_front();
    pages_done++;
    if ((qk_page_slot != page.slot) || (qk_page_ctx != page.ctx) ||
        (qk_page_first != page.first) || (qk_page_last != page.last) ||
        (qk_page_count != page.count) || (qk_page_vscale != page.vscale))
      fail($sformatf("page fields of slot %0d differ", page.slot));
    if ((qk_page_skip && !page.may_skip) || (!qk_page_skip && page.skip))
      fail(
          $sformatf(
          "page of slot %0d offered with skip %0b, expected %0b", page.slot, qk_page_skip, page.skip
          ));
    if (qk_page_skip) begin
      pages_skipped++;
      return;
    end
    if (page.kscale[30:23] == 8'd0) subnormal_pages++;
    for (int t = 0; t < AW_PAGE_TOKENS; t++) begin
      for (int r = 0; r < AW_ROWS; r++) begin
        got = bank_mem[bank][t][r*32+:32];
        if (t >= page.count) begin
          if (got != AW_FP_NEG_INF)
            fail($sformatf("token %0d row %0d past count %0d holds %h", t, r, page.count, got));
        end else begin
          value = fp32_real(got);
          diff  = value - page.score[t][r];
          if (diff < 0.0) diff = -diff;
          if (!(diff <= page.bound[t][r]))
            fail($sformatf("token %0d row %0d: %g, not %g", t, r, value, page.score[t][r]));
        end
      end
    end
  endtask

  // ==========================================================================
  // ---- Page period ----
  // ==========================================================================
  // A page starts with its first K read. Pages after the first of a job are
  // measured against the page before them. A skipped page is never read.
  longint last_start = -1;
  longint period_sum = 0;
  int period_count = 0;
  int period_worst = 0;
  int period_best = 0;
  bit next_first[$];

  always @(posedge clk) begin
    if (sched_slot_valid && qk_slot_ready && !offer_skip) next_first.push_back(sched_slot_first);
    if (qk_buf_rd_en && (qk_buf_rd_addr == '0)) begin
      if (next_first.size() == 0) begin
        fail("K read of a page that was never popped");
      end else if (!next_first.pop_front() && (last_start >= 0)) begin
        period_sum += cycle - last_start;
        period_count++;
        if (cycle - last_start > period_worst) period_worst = int'(cycle - last_start);
        if ((period_best == 0) || (cycle - last_start < period_best))
          period_best = int'(cycle - last_start);
      end
      last_start = cycle;
    end
  end

  task automatic period_reset();
    period_sum   = 0;
    period_count = 0;
    period_worst = 0;
    period_best  = 0;
    last_start   = -1;
  endtask

  // ==========================================================================
  // ---- Stimulus ----
  // ==========================================================================
  int pending[AW_CTX_NUM] = '{default: 0};
  int next_slot = 0;

  always @(posedge clk) begin
    if (qk_page_valid && smax_page_ready) pending[qk_page_ctx]--;
  end

  // A job in error skips every page. Otherwise a page with a read error is
  // skipped, and so is every later page of its job. The pages before it may
  // be skipped too, because the error can come before aw_qk reaches them.
  task automatic run_job(logic [AW_CTX_W-1:0] ctx, int pages, int last_count, bit subnormal = 1'b0);
    page_t page;
    logic [AW_FP_W-1:0] scale;
    logic [AW_FP_W-1:0] kscale;
    bit job_error;
    bit page_error[$];
    bit any_error;

    // the context's Q changes only while none of its pages is in flight
    while (pending[ctx] != 0) @(posedge clk);
    ctx_err[ctx] = 1'b0;
    job_error = chance(job_error_pct);
    for (int w = 0; w < AW_ROWS * 4; w++) begin
      for (int d = 0; d < 32; d++) q_store[ctx][w][d*16+:16] = random_bf16();
    end
    scale  = {1'b0, 8'($urandom_range(124, 121)), 23'($urandom)};
    kscale = {1'b0, 8'($urandom_range(122, 118)), 23'($urandom)};
    if (subnormal || chance(subnormal_pct)) kscale = {1'($urandom), 8'd0, 23'($urandom)};
    if (job_error) ctx_err[ctx] = 1'b1;
    any_error = job_error;
    for (int p = 0; p < pages; p++) begin
      page_error.push_back(chance(error_pct));
      any_error |= page_error[p];
    end

    for (int p = 0; p < pages; p++) begin
      while (slot_busy[next_slot]) @(posedge clk);
      for (int b = 0; b < K_BEATS; b++) begin
        for (int d = 0; d < AW_DATA_W / 16; d++) begin
          k_buf[next_slot][b][d*16+:16] = I8 ? 16'($urandom) : random_bf16();
        end
      end
      page.slot     = AW_SLOT_W'(next_slot);
      page.ctx      = ctx;
      page.first    = (p == 0);
      page.last     = (p == pages - 1);
      page.count    = (p == pages - 1) ? AW_COUNT_W'(last_count) : AW_COUNT_W'(AW_PAGE_TOKENS);
      page.scale    = scale;
      page.kscale   = I8 ? kscale : 32'h3F80_0000;
      page.vscale   = {1'b0, 8'($urandom_range(126, 110)), 23'($urandom)};
      page.skip     = job_error || page_error[p];
      page.may_skip = any_error;
      job_error     = page.skip;
      if (!page.skip) predict(page);
      slot_err[next_slot]  = page_error[p];
      slot_ctx[next_slot]  = ctx;
      slot_busy[next_slot] = 1'b1;
      ready_at[next_slot]  = cycle + $urandom_range(ready_delay_max);
      pending[ctx]++;
      entries.push_back(page);
      expected.push_back(page);
      next_slot = (next_slot + 1) % AW_SLOTS;
    end
  endtask

  task automatic drain();
    longint limit = cycle + 20000;
    while (((expected.size() != 0) || (free_at[0] >= 0) || (free_at[1] >= 0) || (free_at[2] >= 0)) &&
           (cycle < limit))
      @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d pages never offered", expected.size()));
    repeat (8) @(posedge clk);
  endtask

  task automatic report_period(string name);
    $display("%s: %0d pages measured, period %0.1f cycles (best %0d, worst %0d)", name,
             period_count, (period_count == 0) ? 0.0 : real'(period_sum) / period_count,
             period_best, period_worst);
  endtask

  // ==========================================================================
  // ---- Main ----
  // ==========================================================================
  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Back-to-back pages of one job, banks returned at once
    period_reset();
    run_job(2'd1, PERIOD_PAGES, 64);
    drain();
    report_period("prompt bank return");
    if (period_count != PERIOD_PAGES - 1) fail("page starts of the period run missing");
    if (period_worst > PAGE_PERIOD)
      fail($sformatf("page period %0d above %0d cycles", period_worst, PAGE_PERIOD));

    // The same with each bank held as long as the softmax unit holds it
    hold_min = 257;
    hold_max = 257;
    period_reset();
    run_job(2'd2, PERIOD_PAGES, 64);
    drain();
    report_period("bank held 257 cycles");
    if (period_count != PERIOD_PAGES - 1) fail("page starts of the held-bank run missing");
    if (period_worst > PAGE_PERIOD)
      fail($sformatf("page period %0d above %0d cycles with banks held", period_worst, PAGE_PERIOD
           ));

    // One job with a subnormal K scale, whose scores are all zero
    hold_min = 4;
    hold_max = 4;
    run_job(2'd3, 2, 40, 1'b1);
    drain();

    // Random contexts, counts, grants, delays and hand-over stalls
    grant_pct       = 60;
    take_pct        = 50;
    offer_pct       = 70;
    ready_delay_max = 600;
    hold_min        = 1;
    hold_max        = 300;
    error_pct       = 10;
    job_error_pct   = 10;
    subnormal_pct   = 5;
    for (int j = 0; j < RANDOM_JOBS; j++) begin
      run_job(AW_CTX_W'($urandom), $urandom_range(4, 1), $urandom_range(64, 1));
    end
    drain();

    $display("pages %0d, of them %0d skipped and %0d with a subnormal K scale", pages_done,
             pages_skipped, subnormal_pages);
    if (pages_done < 2 * PERIOD_PAGES + RANDOM_JOBS) fail("too few pages checked");
    if (pages_skipped < SKIP_PAGES_MIN) fail("too few skipped pages");
    if (I8 && (subnormal_pages < 2)) fail("too few pages with a subnormal K scale");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "tb_aw_qk failed");
    end
    $finish;
  end

  initial begin
    #(64'd2_000_000);
    $display("TEST FAILED (timeout)");
    $fatal(1, "tb_aw_qk timeout");
  end

endmodule
