// ============================================================================
// tb_aw_pv.sv : Value array results with hidden tree tokens
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_pv #(
    parameter VARIANT = 0
);

  `include "aw_params.vh"

  localparam bit KV8 = (VARIANT != AW_VARIANT_B16);
  localparam bit F8 = (VARIANT == AW_VARIANT_F8);
  localparam int ROWS = AW_ROWS;
  localparam int DIMS = AW_HEAD_DIM;
  localparam int TOKENS = AW_PAGE_TOKENS;
  localparam int HALF_WORDS = 1 << AW_BUF_ADDR_W;
  localparam logic [31:0] ONE = 32'h3F80_0000;

  logic clk = 1'b0;
  always #1.25 clk = ~clk;

  int jobs_total = 40;
  int errors = 0;
  int checks = 0;
  int nan_planted = 0;
  int nan_expected = 0;
  int partial_tokens = 0;

  // ==========================================================================
  // DUT
  // ==========================================================================
  logic rst_n = 1'b1;
  initial #0.5 rst_n = 1'b0;

  logic smax_pg_valid = 1'b0;
  logic pv_pg_ready;
  logic smax_pg_skip = 1'b0;
  logic [AW_SLOT_W-1:0] smax_pg_slot = '0;
  logic [AW_CTX_W-1:0] smax_pg_ctx = '0;
  logic smax_pg_first = 1'b0;
  logic smax_pg_last = 1'b0;
  logic [AW_COUNT_W-1:0] smax_pg_count = '0;
  logic [AW_ROW_FP_W-1:0] smax_pg_alpha = '0;
  logic [AW_ROW_FP_W-1:0] smax_pg_m = '0;
  logic smax_p_valid = 1'b0;
  logic pv_p_ready;
  logic [AW_ROW_BF_W-1:0] smax_p_data = '0;
  logic [AW_ROWS-1:0] smax_p_visible = '0;
  logic [AW_TOKEN_W-1:0] smax_p_token = '0;
  logic [AW_ROW_FP_W-1:0] smax_p_l = '0;
  logic [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_ready = '1;
  logic [AW_SLOTS*AW_PARTS-1:0] kvbuf_v_err = '0;
  logic [AW_CTX_NUM-1:0] sched_ctx_err = '0;
  logic pv_buf_rd_en;
  logic [AW_SLOT_W-1:0] pv_buf_rd_slot;
  logic [AW_BUF_ADDR_W-1:0] pv_buf_rd_addr;
  logic [AW_DATA_W-1:0] kvbuf_v_rdata;
  logic pv_v_release;
  logic [AW_SLOT_W-1:0] pv_v_release_slot;
  logic [AW_PARTS-1:0] pv_v_release_part;
  logic pv_v_release_drop;
  logic pv_acc_en;
  logic pv_acc_we;
  logic [AW_ACC_ADDR_W-1:0] pv_acc_addr;
  logic [AW_ACC_W-1:0] pv_acc_wdata;
  logic [AW_ACC_W-1:0] sched_acc_rdata;
  logic pv_out_valid;
  logic out_pv_ready = 1'b0;
  logic [AW_CTX_W-1:0] pv_out_ctx;
  logic [AW_ROW_W-1:0] pv_out_row;
  logic [AW_CHUNK_W-1:0] pv_out_chunk;
  logic [AW_ACC_W-1:0] pv_out_data;
  logic pv_out_last;
  logic [AW_ROW_FP_W-1:0] pv_out_m;
  logic [AW_ROW_FP_W-1:0] pv_out_l;

  aw_pv #(
      .VARIANT(VARIANT)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .smax_pg_valid    (smax_pg_valid),
      .pv_pg_ready      (pv_pg_ready),
      .smax_pg_skip     (smax_pg_skip),
      .smax_pg_slot     (smax_pg_slot),
      .smax_pg_ctx      (smax_pg_ctx),
      .smax_pg_first    (smax_pg_first),
      .smax_pg_last     (smax_pg_last),
      .smax_pg_count    (smax_pg_count),
      .smax_pg_alpha    (smax_pg_alpha),
      .smax_pg_m        (smax_pg_m),
      .smax_p_valid     (smax_p_valid),
      .pv_p_ready       (pv_p_ready),
      .smax_p_data      (smax_p_data),
      .smax_p_visible   (smax_p_visible),
      .smax_p_token     (smax_p_token),
      .smax_p_l         (smax_p_l),
      .kvbuf_v_ready    (kvbuf_v_ready),
      .kvbuf_v_err      (kvbuf_v_err),
      .sched_ctx_err    (sched_ctx_err),
      .pv_buf_rd_en     (pv_buf_rd_en),
      .pv_buf_rd_slot   (pv_buf_rd_slot),
      .pv_buf_rd_addr   (pv_buf_rd_addr),
      .kvbuf_v_rdata    (kvbuf_v_rdata),
      .pv_v_release     (pv_v_release),
      .pv_v_release_slot(pv_v_release_slot),
      .pv_v_release_part(pv_v_release_part),
      .pv_v_release_drop(pv_v_release_drop),
      .pv_acc_en        (pv_acc_en),
      .pv_acc_we        (pv_acc_we),
      .pv_acc_addr      (pv_acc_addr),
      .pv_acc_wdata     (pv_acc_wdata),
      .sched_acc_rdata  (sched_acc_rdata),
      .pv_out_valid     (pv_out_valid),
      .out_pv_ready     (out_pv_ready),
      .pv_out_ctx       (pv_out_ctx),
      .pv_out_row       (pv_out_row),
      .pv_out_chunk     (pv_out_chunk),
      .pv_out_data      (pv_out_data),
      .pv_out_last      (pv_out_last),
      .pv_out_m         (pv_out_m),
      .pv_out_l         (pv_out_l)
  );

  // ---- Accumulator store, as aw_sched holds it ----
  aw_lib_ram_sp #(
      .WIDTH(AW_ACC_W),
      .DEPTH(AW_ACC_DEPTH)
  ) u_acc_store (
      .clk  (clk),
      .en   (pv_acc_en),
      .we   (pv_acc_we),
      .addr (pv_acc_addr),
      .wdata(pv_acc_wdata),
      .rdata(sched_acc_rdata)
  );

  // ---- V half of each slot, read as aw_kvbuf does ----
  logic [AW_DATA_W-1:0] v_mem[AW_SLOTS][HALF_WORDS];
  logic v_rd_s1;
  logic [AW_DATA_W-1:0] v_word_s1;

  always @(posedge clk) begin
    v_rd_s1 <= pv_buf_rd_en;
    if (pv_buf_rd_en) v_word_s1 <= v_mem[pv_buf_rd_slot][pv_buf_rd_addr];
    if (v_rd_s1) kvbuf_v_rdata <= v_word_s1;
  end

  // ==========================================================================
  // Element values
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

  function automatic real bf16_real(logic [15:0] bits);
    return fp32_real({bits, 16'h0});
  endfunction

  function automatic logic [15:0] real_bf16(real value);
    logic [31:0] bits;
    bits = real_fp32(value);
    return bits[31:16];
  endfunction

  function automatic bit code_nan(logic [7:0] code);
    return F8 && (code[6:0] == 7'h7F);
  endfunction

  function automatic real code_real(logic [7:0] code);
    real magnitude;
    int exponent;
    exponent = code[6:3];
    if (!F8) return real'($signed(code));
    if (exponent == 0) magnitude = real'(code[2:0]) * 2.0 ** -9;
    else magnitude = (1.0 + real'(code[2:0]) / 8.0) * 2.0 ** (exponent - 7);
    return code[7] ? -magnitude : magnitude;
  endfunction

  function automatic bit is_nan32(logic [31:0] bits);
    return (bits[30:23] == 8'hFF) && (bits[22:0] != 0);
  endfunction

  // ==========================================================================
  // Jobs
  // ==========================================================================
  // Each page of a job holds its weights, visibility and V elements. A NaN
  // or infinity is planted only where no row or only some rows see it.
  typedef struct {
    int ctx;
    int slot;
    bit first;
    bit last;
    int count;
    logic [31:0] alpha[ROWS];
    logic [31:0] m[ROWS];
    logic [31:0] l[ROWS];
    logic [15:0] weight[TOKENS][ROWS];
    bit visible[TOKENS][ROWS];
    bit special[TOKENS][DIMS];
    real value[TOKENS][DIMS];
  } page_t;

  // Per row and dimension: running result and whether a seen NaN reached it
  real acc[AW_CTX_NUM][ROWS][DIMS];
  real acc_size[AW_CTX_NUM][ROWS][DIMS];
  bit acc_nan[AW_CTX_NUM][ROWS][DIMS];
  page_t last_page[AW_CTX_NUM];
  int outstanding[$];

  task automatic fill_page(ref page_t page, input int ctx, input int slot, input bit first,
                           input bit last);
    int shape;
    logic [7:0] code;
    logic [15:0] element;
    page.ctx = ctx;
    page.slot = slot;
    page.first = first;
    page.last = last;
    page.count = last ? $urandom_range(1, TOKENS) : TOKENS;
    for (int row = 0; row < ROWS; row++) begin
      case ($urandom_range(0, 3))
        0: page.alpha[row] = 32'h0000_0000;
        1: page.alpha[row] = real_fp32($urandom_range(1, 1000) / 1000.0);
        default: page.alpha[row] = ONE;
      endcase
      page.m[row] = $urandom();
      page.l[row] = $urandom();
    end
    for (int token = 0; token < TOKENS; token++) begin
      // Token shape: seen by all, by some, or by no row
      shape = $urandom_range(0, 3);
      for (int row = 0; row < ROWS; row++) begin
        page.visible[token][row] = (token < page.count) &&
            ((shape == 0) || ((shape == 1) && ($urandom_range(0, 1) == 1)));
        page.weight[token][row] = page.visible[token][row] ?
            real_bf16($urandom_range(0, 1000) / 1000.0) : 16'h0000;
      end
      if (shape == 1) partial_tokens++;
      for (int dim = 0; dim < DIMS; dim++) begin
        page.special[token][dim] = (shape != 0) && ($urandom_range(0, 15) == 0);
        if (KV8) begin
          code = $urandom();
          if (F8) begin
            if (page.special[token][dim]) code = {code[7], 7'h7F};
            else if (code[6:0] == 7'h7F) code = 8'h3C;
          end
          page.value[token][dim] = code_real(code);
          page.special[token][dim] = code_nan(code);
          v_mem[slot][(2*token+dim/64)%HALF_WORDS][8*(dim%64)+:8] = code;
        end else begin
          element = real_bf16($urandom_range(0, 4000) / 1000.0 - 2.0);
          if (page.special[token][dim]) element = $urandom_range(0, 1) ? 16'h7FC1 : 16'hFF80;
          page.value[token][dim] = bf16_real(element);
          v_mem[slot][4*token+dim/32][16*(dim%32)+:16] = element;
        end
        if (page.special[token][dim]) nan_planted++;
      end
    end
  endtask

  // Merge the page into the model, as FP64 with the planted NaN tracked
  task automatic model_page(ref page_t page);
    real page_sum;
    real page_size;
    real term;
    bit page_nan;
    for (int row = 0; row < ROWS; row++) begin
      for (int dim = 0; dim < DIMS; dim++) begin
        page_sum = 0.0;
        page_size = 0.0;
        page_nan = 1'b0;
        for (int token = 0; token < TOKENS; token++) begin
          if (page.visible[token][row]) begin
            if (page.special[token][dim]) page_nan = 1'b1;
            else begin
              term = bf16_real(page.weight[token][row]) * page.value[token][dim];
              page_sum += term;
              page_size += (term < 0.0) ? -term : term;
            end
          end
        end
        if (page.first) begin
          acc[page.ctx][row][dim] = page_sum;
          acc_size[page.ctx][row][dim] = page_size;
          acc_nan[page.ctx][row][dim] = page_nan;
        end else begin
          acc[page.ctx][row][dim] = fp32_real(page.alpha[row]) * acc[page.ctx][row][dim] + page_sum;
          acc_size[page.ctx][row][dim] = fp32_real(page.alpha[row]) * acc_size[page.ctx][row][dim] +
              page_size;
          acc_nan[page.ctx][row][dim] = acc_nan[page.ctx][row][dim] | page_nan;
        end
      end
    end
  endtask

  task automatic send_page(ref page_t page);
    smax_pg_valid <= 1'b1;
    smax_pg_skip  <= 1'b0;
    smax_pg_slot  <= page.slot;
    smax_pg_ctx   <= page.ctx;
    smax_pg_first <= page.first;
    smax_pg_last  <= page.last;
    smax_pg_count <= page.count;
    for (int row = 0; row < ROWS; row++) begin
      smax_pg_alpha[32*row+:32] <= page.alpha[row];
      smax_pg_m[32*row+:32]     <= page.m[row];
    end
    @(posedge clk);
    while (!pv_pg_ready) @(posedge clk);
    smax_pg_valid <= 1'b0;
    for (int token = 0; token < TOKENS; token++) begin
      smax_p_valid <= 1'b0;
      repeat ($urandom_range(0, 1) * $urandom_range(0, 6)) @(posedge clk);
      smax_p_valid <= 1'b1;
      smax_p_token <= token;
      for (int row = 0; row < ROWS; row++) begin
        smax_p_data[16*row+:16]    <= page.weight[token][row];
        smax_p_visible[row]        <= page.visible[token][row];
        smax_p_l[32*row+:32]       <= (token == TOKENS - 1) ? page.l[row] : 32'h0;
      end
      @(posedge clk);
      while (!pv_p_ready) @(posedge clk);
    end
    smax_p_valid <= 1'b0;
  endtask

  // ==========================================================================
  // Final stream check
  // ==========================================================================
  int out_words = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR: %s", text);
  endtask

  task automatic check_word();
    int ctx;
    int row;
    int dim;
    logic [31:0] seen;
    real wanted;
    real diff;
    ctx = pv_out_ctx;
    row = pv_out_row;
    if (outstanding.size() == 0 || outstanding[0] != ctx) fail($sformatf("stream of context %0d", ctx));
    for (int lane = 0; lane < 32; lane++) begin
      dim = 32 * pv_out_chunk + lane;
      seen = pv_out_data[32*lane+:32];
      wanted = acc[ctx][row][dim];
      checks++;
      if (acc_nan[ctx][row][dim]) begin
        nan_expected++;
        if (!is_nan32(seen) && (seen[30:23] != 8'hFF))
          fail($sformatf("ctx %0d row %0d dim %0d: %h, NaN or infinity expected", ctx, row, dim, seen));
      end else begin
        diff = fp32_real(seen) - wanted;
        if (diff < 0.0) diff = -diff;
        if (is_nan32(seen) || (seen[30:23] == 8'hFF) ||
            (diff > 2.0 ** -18 * acc_size[ctx][row][dim] + 1.0e-30))
          fail($sformatf("ctx %0d row %0d dim %0d: %h, %g expected", ctx, row, dim, seen, wanted));
      end
    end
    for (int index = 0; index < ROWS; index++) begin
      if (pv_out_m[32*index+:32] !== last_page[ctx].m[index]) fail("stream m differs");
      if (pv_out_l[32*index+:32] !== last_page[ctx].l[index]) fail("stream l differs");
    end
    out_words++;
    if (pv_out_last) void'(outstanding.pop_front());
  endtask

  always @(posedge clk) begin
    out_pv_ready <= ($urandom_range(0, 3) != 0);
    if (rst_n && pv_out_valid && out_pv_ready) check_word();
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    page_t page;
    int pages;
    int slot;
    int ctx;
    slot = 0;
    if ($value$plusargs("jobs=%d", jobs_total)) $display("jobs %0d", jobs_total);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    for (int job = 0; job < jobs_total; job++) begin
      ctx = job % AW_CTX_NUM;
      pages = $urandom_range(1, 3);
      for (int index = 0; index < pages; index++) begin
        fill_page(page, ctx, slot, index == 0, index == pages - 1);
        model_page(page);
        if (page.last) begin
          last_page[ctx] = page;
          outstanding.push_back(ctx);
        end
        send_page(page);
        slot = (slot + 1) % AW_SLOTS;
      end
    end
    repeat (3000) @(posedge clk);
    if (outstanding.size() != 0) fail($sformatf("%0d final streams missing", outstanding.size()));
    if (partial_tokens == 0 || out_words == 0) fail("no token hidden from some rows was sent");
    $display("checks %0d, partly hidden tokens %0d, NaN planted %0d, NaN results %0d, words %0d",
             checks, partial_tokens, nan_planted, nan_expected, out_words);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #100ms;
    $display("TEST FAILED (timeout)");
    $finish;
  end

endmodule
