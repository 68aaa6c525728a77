// ============================================================================
// tb_aw_smax.sv : Softmax weights, sums and tree visibility
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_smax #(
    parameter VARIANT = 0
);

  `include "aw_params.vh"

  localparam bit I8 = (VARIANT != AW_VARIANT_B16);
  localparam int ROWS = AW_ROWS;
  localparam int BANKS = AW_SCORE_BANKS;
  localparam int TOKENS = AW_PAGE_TOKENS;
  localparam logic [31:0] NEG_INF = 32'hFF80_0000;
  localparam logic [31:0] POS_INF = 32'h7F80_0000;
  localparam logic [31:0] QNAN = 32'h7FC0_0000;
  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam logic [6:0] J0_NONE = 7'h40;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  int pages_total = 400;
  int errors = 0;
  int checks = 0;
  int hidden_weights = 0;
  int empty_rows = 0;
  int wild_scales = 0;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic rst_n = 1'b1;
  initial #0.5 rst_n = 1'b0;

  logic qk_sc_wr_en = 1'b0;
  logic [AW_SCORE_BANK_W-1:0] qk_sc_wr_bank = '0;
  logic [AW_SCORE_ADDR_W-1:0] qk_sc_wr_addr = '0;
  logic [AW_ROW_FP_W-1:0] qk_sc_wr_data = '0;
  logic qk_page_valid = 1'b0;
  logic smax_page_ready;
  logic [AW_SCORE_BANK_W-1:0] qk_page_bank = '0;
  logic qk_page_skip = 1'b0;
  logic [AW_SLOT_W-1:0] qk_page_slot = '0;
  logic [AW_CTX_W-1:0] qk_page_ctx = '0;
  logic qk_page_first = 1'b0;
  logic qk_page_last = 1'b0;
  logic [AW_COUNT_W-1:0] qk_page_count = '0;
  logic [AW_FP_W-1:0] qk_page_vscale = '0;
  logic [AW_ROW_FP_W-1:0] qk_page_max = '0;
  logic [AW_TREE_ROWS_W-1:0] qk_page_tree_rows = '0;
  logic [AW_TREE_J0_W-1:0] qk_page_j0 = '0;
  logic qk_page_block_only = 1'b0;
  logic [AW_CTX_NUM-1:0] sched_ctx_err = '0;
  logic smax_bank_free;
  logic [AW_SCORE_BANK_W-1:0] smax_bank_free_id;
  logic smax_pg_valid;
  logic pv_pg_ready = 1'b0;
  logic smax_pg_skip;
  logic [AW_SLOT_W-1:0] smax_pg_slot;
  logic [AW_CTX_W-1:0] smax_pg_ctx;
  logic smax_pg_first;
  logic smax_pg_last;
  logic [AW_COUNT_W-1:0] smax_pg_count;
  logic [AW_ROW_FP_W-1:0] smax_pg_alpha;
  logic [AW_ROW_FP_W-1:0] smax_pg_m;
  logic smax_p_valid;
  logic pv_p_ready = 1'b0;
  logic [AW_ROW_BF_W-1:0] smax_p_data;
  logic [AW_ROWS-1:0] smax_p_visible;
  logic [AW_TOKEN_W-1:0] smax_p_token;
  logic [AW_ROW_FP_W-1:0] smax_p_l;

  aw_smax #(
      .VARIANT(VARIANT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .qk_sc_wr_en       (qk_sc_wr_en),
      .qk_sc_wr_bank     (qk_sc_wr_bank),
      .qk_sc_wr_addr     (qk_sc_wr_addr),
      .qk_sc_wr_data     (qk_sc_wr_data),
      .qk_page_valid     (qk_page_valid),
      .smax_page_ready   (smax_page_ready),
      .qk_page_bank      (qk_page_bank),
      .qk_page_skip      (qk_page_skip),
      .qk_page_slot      (qk_page_slot),
      .qk_page_ctx       (qk_page_ctx),
      .qk_page_first     (qk_page_first),
      .qk_page_last      (qk_page_last),
      .qk_page_count     (qk_page_count),
      .qk_page_vscale    (qk_page_vscale),
      .qk_page_max       (qk_page_max),
      .qk_page_tree_rows (qk_page_tree_rows),
      .qk_page_j0        (qk_page_j0),
      .qk_page_block_only(qk_page_block_only),
      .sched_ctx_err     (sched_ctx_err),
      .smax_bank_free    (smax_bank_free),
      .smax_bank_free_id (smax_bank_free_id),
      .smax_pg_valid     (smax_pg_valid),
      .pv_pg_ready       (pv_pg_ready),
      .smax_pg_skip      (smax_pg_skip),
      .smax_pg_slot      (smax_pg_slot),
      .smax_pg_ctx       (smax_pg_ctx),
      .smax_pg_first     (smax_pg_first),
      .smax_pg_last      (smax_pg_last),
      .smax_pg_count     (smax_pg_count),
      .smax_pg_alpha     (smax_pg_alpha),
      .smax_pg_m         (smax_pg_m),
      .smax_p_valid      (smax_p_valid),
      .pv_p_ready        (pv_p_ready),
      .smax_p_data       (smax_p_data),
      .smax_p_visible    (smax_p_visible),
      .smax_p_token      (smax_p_token),
      .smax_p_l          (smax_p_l)
  );

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================
  // FP32 and FP64 by their bits, because not every simulator has shortreal
  function automatic real fp32_real(logic [31:0] bits);
    logic [63:0] wide;
    if (bits[30:23] == 8'd0) return bits[31] ? -(real'(bits[22:0]) * 2.0 ** -149) :
        real'(bits[22:0]) * 2.0 ** -149;
    if (bits[30:23] == 8'hFF) wide = {bits[31], 11'h7FF, bits[22:0], 29'd0};
    else wide = {bits[31], 11'(int'(bits[30:23]) - 127 + 1023), bits[22:0], 29'd0};
    return $bitstoreal(wide);
  endfunction

  // Truncates to FP32, for stimulus that is read back through fp32_real
  function automatic logic [31:0] real_fp32(real value);
    logic [63:0] wide;
    int exponent;
    wide = $realtobits(value);
    exponent = int'(wide[62:52]) - 1023 + 127;
    if (wide[62:0] == 63'd0 || exponent <= 0) return {wide[63], 31'd0};
    return {wide[63], 8'(exponent), wide[51:29]};
  endfunction

  function automatic logic [31:0] fp_max(logic [31:0] a, logic [31:0] b);
    logic [31:0] fa, fb, ka, kb;
    fa = (a[30:23] == 8'd0) ? {a[31], 31'd0} : a;
    fb = (b[30:23] == 8'd0) ? {b[31], 31'd0} : b;
    ka = fa[31] ? ~fa : {1'b1, fa[30:0]};
    kb = fb[31] ? ~fb : {1'b1, fb[30:0]};
    return (ka >= kb) ? fa : fb;
  endfunction

  function automatic bit close(real seen, real wanted, real relative, real absolute);
    real diff;
    diff = (seen > wanted) ? seen - wanted : wanted - seen;
    return (diff <= absolute) || (diff <= relative * ((wanted < 0.0) ? -wanted : wanted));
  endfunction

  function automatic bit is_nan(logic [31:0] bits);
    return (bits[30:23] == 8'hFF) && (bits[22:0] != 0);
  endfunction

  // ==========================================================================
  // Pages
  // ==========================================================================
  typedef struct {
    int ctx;
    bit first;
    bit last;
    bit skip;
    bit by_error;
    int count;
    logic [31:0] vscale;
    logic [255:0] rows;
    logic [6:0] j0;
    bit block_only;
    logic [31:0] score[TOKENS][ROWS];
    bit visible[TOKENS][ROWS];
    logic [31:0] page_max[ROWS];
  } page_t;

  page_t sent[$];
  bit job_dropped[AW_CTX_NUM];

  function automatic bit sees(int token, int row, int count, logic [255:0] rows, logic [6:0] j0,
                              bit block_only);
    int node;
    node = token + int'($signed(j0));
    if (token >= count) return 1'b0;
    if (node >= 0) return rows[16*row+(node%16)];
    return !block_only;
  endfunction

  // Tree fields of a page: a plain page, the query page of a block or the
  // page before it, with some zero row words
  task automatic tree_fields(ref page_t page);
    int shape;
    int tree_size;
    shape = $urandom_range(0, 3);
    page.rows = '0;
    for (int row = 0; row < ROWS; row++) begin
      if ($urandom_range(0, 4) != 0) page.rows[16*row+:16] = 16'($urandom());
    end
    page.block_only = 1'b0;
    if (shape == 0) begin
      page.j0 = J0_NONE;
    end else if (shape == 1) begin
      tree_size = $urandom_range(1, 16);
      if (tree_size > page.count) tree_size = page.count;
      page.j0 = 7'(tree_size - page.count);
      page.block_only = $urandom_range(0, 1);
    end else if (shape == 2) begin
      page.j0 = 7'($urandom_range(1, 15) - 64);
      page.block_only = $urandom_range(0, 1);
    end else begin
      page.j0 = 7'($urandom_range(0, 78) - 63);
      page.block_only = $urandom_range(0, 1);
    end
  endtask

  // Hidden and tail scores are mostly negative infinity, as aw_qk writes
  // them, but may be any value, because the weight must not depend on them.
  function automatic logic [31:0] hidden_score();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 6) return NEG_INF;
    if (pick == 6) return QNAN;
    if (pick == 7) return POS_INF;
    return real_fp32($urandom_range(0, 8000) / 100.0 - 40.0);
  endfunction

  task automatic make_page(ref page_t page, input int ctx, input bit first, input bit last);
    real spread;
    bit seen_any;
    page.ctx = ctx;
    page.first = first;
    page.last = last;
    // A page skipped by aw_qk or taken while its job is in error drops, and so
    // do the later pages of that job
    if (first) job_dropped[ctx] = 1'b0;
    if ($urandom_range(0, 39) == 0) job_dropped[ctx] = 1'b1;
    page.skip = job_dropped[ctx];
    page.by_error = page.skip && ($urandom_range(0, 1) == 1);
    page.count = last ? $urandom_range(1, TOKENS) : TOKENS;
    case ($urandom_range(0, 5))
      0: page.vscale = 32'h0000_0000;
      1: page.vscale = real_fp32(-($urandom_range(25, 400) / 100.0));
      default: page.vscale = real_fp32($urandom_range(25, 400) / 100.0);
    endcase
    tree_fields(page);
    spread = ($urandom_range(0, 3) == 0) ? 60.0 : 8.0;
    for (int row = 0; row < ROWS; row++) page.page_max[row] = NEG_INF;
    for (int token = 0; token < TOKENS; token++) begin
      for (int row = 0; row < ROWS; row++) begin
        page.visible[token][row] = sees(token, row, page.count, page.rows, page.j0, page.block_only);
        if (page.visible[token][row]) begin
          page.score[token][row] = real_fp32((($urandom_range(0, 20000) / 10000.0) - 1.0) * spread);
          page.page_max[row] = fp_max(page.page_max[row], page.score[token][row]);
        end else begin
          page.score[token][row] = hidden_score();
        end
      end
    end

    // A page that no row sees anything of may carry any V scale. Elsewhere a
    // NaN or infinite V scale leaves the rows that see a token undefined.
    seen_any = 1'b0;
    for (int row = 0; row < ROWS; row++) if (page.page_max[row] != NEG_INF) seen_any = 1'b1;
    if ((!seen_any && ($urandom_range(0, 1) == 1)) || ($urandom_range(0, 29) == 0)) begin
      page.vscale = $urandom_range(0, 1) ? QNAN : POS_INF;
      wild_scales++;
    end
  endtask

  // ==========================================================================
  // Score writer and page offer
  // ==========================================================================
  bit bank_held[BANKS];

  always @(posedge clk) begin
    if (smax_bank_free) bank_held[smax_bank_free_id] <= 1'b0;
  end

  task automatic offer(ref page_t page, input int bank);
    while (bank_held[bank]) @(posedge clk);
    for (int token = 0; token < TOKENS; token++) begin
      qk_sc_wr_en   <= 1'b1;
      qk_sc_wr_bank <= bank;
      qk_sc_wr_addr <= token;
      for (int row = 0; row < ROWS; row++) qk_sc_wr_data[32*row+:32] <= page.score[token][row];
      @(posedge clk);
    end
    qk_sc_wr_en <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);
    qk_page_valid      <= 1'b1;
    qk_page_bank       <= bank;
    qk_page_skip       <= page.skip && !page.by_error;
    qk_page_slot       <= $urandom_range(0, AW_SLOTS - 1);
    qk_page_ctx        <= page.ctx;
    qk_page_first      <= page.first;
    qk_page_last       <= page.last;
    qk_page_count      <= page.count;
    qk_page_vscale     <= page.vscale;
    qk_page_tree_rows  <= page.rows;
    qk_page_j0         <= page.j0;
    qk_page_block_only <= page.block_only;
    sched_ctx_err      <= page.by_error ? 4'(1 << page.ctx) : 4'd0;
    for (int row = 0; row < ROWS; row++) qk_page_max[32*row+:32] <= page.page_max[row];
    @(posedge clk);
    while (!smax_page_ready) @(posedge clk);
    bank_held[bank] = 1'b1;
    sent.push_back(page);
    qk_page_valid <= 1'b0;
    sched_ctx_err <= '0;
  endtask

  // ==========================================================================
  // Model and checks
  // ==========================================================================
  logic [31:0] m_state[AW_CTX_NUM][ROWS];
  bit undefined[AW_CTX_NUM][ROWS];
  logic [31:0] l_bits[AW_CTX_NUM][ROWS];
  real l_state[AW_CTX_NUM][ROWS];
  page_t current;
  logic [31:0] m_new[ROWS];
  logic [31:0] m_old[ROWS];
  real page_sum[ROWS];
  int next_token;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endtask

  task automatic check_header();
    logic [31:0] alpha;
    real wanted_alpha;
    if (sent.size() == 0) begin
      fail("page header without a page");
      return;
    end
    current = sent.pop_front();
    if (smax_pg_skip != current.skip) fail("skip flag differs");
    if (smax_pg_ctx != current.ctx) fail("header context differs");
    if (current.skip) return;
    for (int row = 0; row < ROWS; row++) begin
      if (current.first) undefined[current.ctx][row] = 1'b0;
      if (I8 && (current.vscale[30:23] == 8'hFF) && (current.page_max[row] != NEG_INF))
        undefined[current.ctx][row] = 1'b1;
      m_old[row] = current.first ? NEG_INF : m_state[current.ctx][row];
      m_new[row] = fp_max(m_old[row], current.page_max[row]);
      page_sum[row] = 0.0;
      checks++;
      if (smax_pg_m[32*row+:32] !== m_new[row])
        fail($sformatf("row %0d m %h, %h expected", row, smax_pg_m[32*row+:32], m_new[row]));
      alpha = smax_pg_alpha[32*row+:32];
      if (m_new[row] == m_old[row]) begin
        if (alpha !== ONE) fail($sformatf("row %0d alpha %h with a kept maximum", row, alpha));
      end else begin
        wanted_alpha = (m_old[row] == NEG_INF) ? 0.0 :
            2.0 ** (fp32_real(m_old[row]) - fp32_real(m_new[row]));
        if (is_nan(alpha) || !close(fp32_real(alpha), wanted_alpha, 2.0 ** -12, 1.0e-37))
          fail($sformatf("row %0d alpha %h, %g expected", row, alpha, wanted_alpha));
      end
      m_state[current.ctx][row] = m_new[row];
    end
    next_token = 0;
  endtask

  task automatic check_token();
    logic [15:0] weight;
    logic [31:0] l_seen;
    real power;
    real wanted;
    real l_wanted;
    int token;
    token = smax_p_token;
    if (token != next_token) fail($sformatf("token %0d, %0d expected", token, next_token));
    next_token = token + 1;
    for (int row = 0; row < ROWS; row++) begin
      weight = smax_p_data[16*row+:16];
      checks++;
      if (smax_p_visible[row] !== current.visible[token][row])
        fail($sformatf("token %0d row %0d visibility %b", token, row, smax_p_visible[row]));
      if (!current.visible[token][row]) begin
        hidden_weights++;
        if (weight !== 16'h0000) fail($sformatf("token %0d row %0d hidden weight %h", token, row, weight));
      end else if (!undefined[current.ctx][row]) begin
        power = 2.0 ** (fp32_real(current.score[token][row]) - fp32_real(m_new[row]));
        if (power < 2.0 ** -126) power = 0.0;
        wanted = I8 ? power * fp32_real(current.vscale) : power;
        if (is_nan({weight, 16'h0}) || !close(fp32_real({weight, 16'h0}), wanted, 2.0 ** -7, 1.0e-36))
          fail($sformatf("token %0d row %0d weight %h, %g expected", token, row, weight, wanted));
        page_sum[row] += power;
      end
    end
    if (token != TOKENS - 1) return;

    // Row sums with token 63
    for (int row = 0; row < ROWS; row++) begin
      l_seen = smax_p_l[32*row+:32];
      if (!undefined[current.ctx][row]) begin
        checks++;
        if (current.page_max[row] == NEG_INF) begin
          empty_rows++;
          if (l_seen !== (current.first ? 32'h0 : l_bits[current.ctx][row]))
            fail($sformatf("row %0d l %h changed by a page it sees nothing of", row, l_seen));
        end
        if (current.first || (m_old[row] == NEG_INF)) l_wanted = page_sum[row];
        else
          l_wanted = l_state[current.ctx][row] *
              2.0 ** (fp32_real(m_old[row]) - fp32_real(m_new[row])) + page_sum[row];
        if (is_nan(l_seen) || !close(fp32_real(l_seen), l_wanted, 2.0 ** -7, 1.0e-30))
          fail($sformatf("row %0d l %h, %g expected", row, l_seen, l_wanted));
        l_state[current.ctx][row] = l_wanted;
      end
      l_bits[current.ctx][row] = l_seen;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && smax_pg_valid && pv_pg_ready) check_header();
    if (rst_n && smax_p_valid && pv_p_ready) check_token();
  end

  // ---- Back-pressure ----
  always @(posedge clk) begin
    pv_pg_ready <= ($urandom_range(0, 3) != 0);
    pv_p_ready  <= ($urandom_range(0, 2) != 0);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int job_pages[AW_CTX_NUM];
  int job_done[AW_CTX_NUM];

  initial begin
    page_t page;
    int bank;
    int ctx;
    bank = 0;
    if ($value$plusargs("pages=%d", pages_total)) $display("pages %0d", pages_total);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    for (int index = 0; index < AW_CTX_NUM; index++) job_pages[index] = 0;
    for (int index = 0; index < pages_total; index++) begin
      ctx = $urandom_range(0, AW_CTX_NUM - 1);
      if (job_pages[ctx] == 0) begin
        job_pages[ctx] = $urandom_range(1, 6);
        job_done[ctx]  = 0;
      end
      make_page(page, ctx, job_done[ctx] == 0, job_done[ctx] == job_pages[ctx] - 1);
      job_done[ctx]++;
      if (job_done[ctx] == job_pages[ctx]) job_pages[ctx] = 0;
      offer(page, bank);
      bank = (bank + 1) % BANKS;
    end
    repeat (2000) @(posedge clk);
    if (sent.size() != 0) fail($sformatf("%0d pages never left", sent.size()));
    if (hidden_weights == 0 || empty_rows == 0) fail("no hidden token or empty row was sent");
    $display("checks %0d, hidden weights %0d, empty rows %0d, wild scales %0d", checks,
             hidden_weights, empty_rows, wild_scales);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED (timeout)");
    $finish;
  end

endmodule
