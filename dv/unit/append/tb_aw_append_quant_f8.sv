// ============================================================================
// tb_aw_append_quant_f8.sv : -F8 append quantizer against the model
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_append_quant_f8;

  import aw_model_pkg::*;

  `include "aw_params.vh"
  `include "aw_formats.vh"

  localparam int Elements = 2 * AW_HEAD_DIM;
  localparam int SourceBeats = AW_APSRC_BEATS;
  localparam int ElementsPerSource = AW_DATA_W / AW_BF_W;
  localparam int WriteBeats = 4;
  localparam int ScaleTimeout = 200;
  localparam int RowTimeout = 400;
  localparam int ReportLimit = 12;

  // ---- Clock and device -----------------------------------------------------
  bit clk;
  always #5 clk = ~clk;

  logic rst_n;
  logic csr_start_valid;
  logic [AW_CTX_W-1:0] csr_start_ctx;
  logic ptw_tail_valid;
  logic [AW_CTX_W-1:0] ptw_tail_ctx;
  logic [AW_FP_W-1:0] ptw_tail_kscale;
  logic [AW_FP_W-1:0] ptw_tail_vscale;
  logic run_start;
  logic [AW_CTX_W-1:0] run_ctx;
  logic run_abort;
  wire src_ready;
  logic src_valid;
  logic [AW_DATA_W-1:0] src_data;
  wire out_valid;
  logic out_ready;
  wire [AW_DATA_W-1:0] out_data;
  wire [AW_CTX_NUM-1:0] scale_ready;
  wire run_done;
  wire [AW_SAT_W-1:0] run_sat;

  aw_append_quant #(
      .VARIANT(AW_VARIANT_F8)
  ) u_quant (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_start_valid(csr_start_valid),
      .csr_start_ctx  (csr_start_ctx),
      .ptw_tail_valid (ptw_tail_valid),
      .ptw_tail_ctx   (ptw_tail_ctx),
      .ptw_tail_kscale(ptw_tail_kscale),
      .ptw_tail_vscale(ptw_tail_vscale),
      .scale_ready    (scale_ready),
      .run_start      (run_start),
      .run_ctx        (run_ctx),
      .run_abort      (run_abort),
      .src_ready      (src_ready),
      .src_valid      (src_valid),
      .src_data       (src_data),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_data       (out_data),
      .run_done       (run_done),
      .run_sat        (run_sat)
  );

  // ---- Elements -------------------------------------------------------------
  // Each row starts with special elements, then elements whose products with
  // the row's reciprocal land on or beside the ties of the E4M3 grid, then
  // random elements over the whole grid and past it.
  bit [15:0] element[Elements];
  int unsigned seed = 7;

  function automatic int unsigned next_random();
    seed = seed * 1103515245 + 12345;
    return seed;
  endfunction

  function automatic bit [15:0] special(int index);
    case (index)
      0:       return 16'h0000;
      1:       return 16'h8000;
      2:       return 16'h0001;  // subnormals
      3:       return 16'h807F;
      4:       return 16'h7F80;  // infinities
      5:       return 16'hFF80;
      6:       return 16'h7FC1;  // NaN of both signs
      7:       return 16'hFFC0;
      8:       return 16'h7F7F;  // largest finite
      9:       return 16'hFF7F;
      10:      return 16'h0080;  // smallest normal
      11:      return 16'h7F70;
      default: return 16'h3F80;
    endcase
  endfunction

  // Products the grid must round: 464 and 448 (ties and the top), 480 and
  // just above 464 (saturation), 7.5 x 2^-9 and 2^-10 (ties at the bottom),
  // the subnormal ties (k + 0.5) x 2^-9, normal ties 1.0625 and 1.1875, and
  // values just off each tie. Each product p becomes the element p / r.
  function automatic void tie_products(ref real products[$]);
    products = '{464.0, 448.0, 480.0, 466.0, 472.0, 7.5 * 2.0 ** -9, 2.0 ** -10, 1.0625, 1.1875,
                 2.0 ** -6, 15.5 * 2.0 ** -10, 2.0 ** -10 * 1.0078125, 2.0 ** -10 * 0.9921875,
                 1.0625 * 1.0078125, 1.0625 * 0.9921875, 240.0, 248.0, 232.0, 0.5 * 2.0 ** -9};
    for (int k = 1; k < 8; k++) products.push_back((k + 0.5) * 2.0 ** -9);
  endfunction

  function automatic void fill_row(int half, bit [31:0] scale);
    real products[$];
    real recip;
    bit  recip_usable;
    int  first = half * AW_HEAD_DIM;
    int  index;
    recip        = fp32_to_real(aw_model::scale_reciprocal(scale));
    recip_usable = recip != 0.0 && !fp_is_nan(recip) && !fp_is_inf(recip);
    for (index = 0; index < 12; index++) element[first+index] = special(index);
    tie_products(products);
    foreach (products[i]) begin
      real x;
      x = recip_usable ? products[i] / recip : products[i];
      element[first+index] = real_to_bf16(i % 2 == 0 ? x : -x);
      index++;
    end
    while (index < AW_HEAD_DIM) begin
      int unsigned draw;
      real         magnitude;
      draw      = next_random();
      magnitude = fp_pow2(int'(draw[27:23]) - 12) * (1.0 + real'(draw[22:16]) / 128.0);
      if (recip_usable) magnitude = magnitude / (recip < 0.0 ? -recip : recip);
      element[first+index] = real_to_bf16(draw[31] ? -magnitude : magnitude);
      index++;
    end
  endfunction

  // ---- Stimulus -------------------------------------------------------------
  int failed;
  int reported;
  int ties;
  int subnormals;
  int saturations_seen;
  bit [7:0] written[Elements];
  bit [AW_SAT_W-1:0] run_saturations;

  task automatic pulse_start(int ctx);
    @(negedge clk);
    csr_start_valid = 1'b1;
    csr_start_ctx   = ctx[AW_CTX_W-1:0];
    @(negedge clk);
    csr_start_valid = 1'b0;
  endtask

  task automatic load_scales(int ctx, bit [31:0] kscale, bit [31:0] vscale);
    int cycles = 0;
    @(negedge clk);
    ptw_tail_valid  = 1'b1;
    ptw_tail_ctx    = ctx[AW_CTX_W-1:0];
    ptw_tail_kscale = kscale;
    ptw_tail_vscale = vscale;
    @(negedge clk);
    ptw_tail_valid = 1'b0;
    while (!scale_ready[ctx] && cycles < ScaleTimeout) begin
      @(negedge clk);
      cycles++;
    end
    if (!scale_ready[ctx])
      $fatal(1, "scales of context %0d not ready after %0d cycles", ctx, cycles);
  endtask

  // A source beat is asked for in a cycle with src_ready high and arrives in
  // the next, and the write side stalls every third cycle. The run must
  // write exactly four beats and pulse run_done once, with the saturation
  // count of both rows on run_sat.
  task automatic run_row(int ctx);
    int fed = 0;
    int taken = 0;
    int cycles = 0;
    int done_pulses = 0;
    bit read_now;
    bit read_last = 1'b0;
    @(negedge clk);
    run_start = 1'b1;
    run_ctx   = ctx[AW_CTX_W-1:0];
    @(negedge clk);
    run_start = 1'b0;
    while (done_pulses == 0 && cycles < RowTimeout) begin
      src_valid = read_last;
      if (read_last) begin
        for (int e = 0; e < ElementsPerSource; e++)
        src_data[e*AW_BF_W+:AW_BF_W] = element[fed*ElementsPerSource+e];
        fed++;
      end
      out_ready = out_valid && (cycles % 3) != 2;
      #1;
      read_now = src_ready && fed < SourceBeats;
      if (out_valid && out_ready) begin
        if (taken < WriteBeats)
          for (int b = 0; b < AW_DATA_W / 8; b++) written[taken*(AW_DATA_W/8)+b] = out_data[b*8+:8];
        taken++;
      end
      if (run_done) begin
        done_pulses++;
        run_saturations = run_sat;
      end
      read_last = read_now;
      @(negedge clk);
      cycles++;
    end
    src_valid = 1'b0;
    out_ready = 1'b0;
    if (taken != WriteBeats || done_pulses != 1)
      $fatal(
          1,
          "context %0d wrote %0d of %0d beats with %0d done pulses",
          ctx,
          taken,
          WriteBeats,
          done_pulses
      );
    repeat (6) begin
      @(negedge clk);
      if (run_done) $fatal(1, "context %0d: second done pulse", ctx);
      if (out_valid) $fatal(1, "context %0d: write beat after run_done", ctx);
    end
  endtask

  // Both rows against the model, element by element, and the saturation count
  task automatic check_case(string name, int ctx, bit [31:0] kscale, bit [31:0] vscale);
    aw_quant_tally_t tally;
    int              mismatches = 0;
    fill_row(0, kscale);
    fill_row(1, vscale);
    pulse_start(ctx);
    load_scales(ctx, kscale, vscale);
    run_row(ctx);
    tally = '{default: 0};
    for (int i = 0; i < Elements; i++) begin
      bit [31:0] scale = i < AW_HEAD_DIM ? kscale : vscale;
      bit [ 7:0] expected;
      expected = aw_model::quantize_e4m3(element[i], aw_model::scale_reciprocal(scale), scale[31],
                                         tally);
      if (written[i] !== expected) begin
        mismatches++;
        if (reported++ < ReportLimit)
          $display("MISMATCH %s element %0d x=%04h scale %08h: got %02h, expected %02h", name, i,
                   element[i], scale, written[i], expected);
      end
    end
    if (run_saturations != tally.saturations[AW_SAT_W-1:0]) begin
      mismatches++;
      $display("MISMATCH %s saturations %0d, expected %0d", name, run_saturations,
               tally.saturations);
    end
    failed += mismatches;
    ties += tally.ties;
    subnormals += tally.subnormals;
    saturations_seen += tally.saturations;
    $display("%s, K scale %08h, V scale %08h: %0d saturations, %0d ties, %0d mismatches", name,
             kscale, vscale, tally.saturations, tally.ties, mismatches);
  endtask

  // ---- Sequence -------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    csr_start_valid = 1'b0;
    csr_start_ctx = '0;
    ptw_tail_valid = 1'b0;
    ptw_tail_ctx = '0;
    ptw_tail_kscale = '0;
    ptw_tail_vscale = '0;
    run_start = 1'b0;
    run_ctx = '0;
    run_abort = 1'b0;
    src_valid = 1'b0;
    src_data = '0;
    out_ready = 1'b0;
    failed = 0;
    reported = 0;
    ties = 0;
    subnormals = 0;
    saturations_seen = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_case("powers of two", 0, 32'h3E00_0000, 32'h4180_0000);
    check_case("negative powers of two", 1, 32'hBE80_0000, 32'hBF80_0000);
    check_case("inexact reciprocals", 2, 32'h3EAA_AAAB, 32'hBF33_3333);
    check_case("zero scales", 3, 32'h0000_0000, 32'h8000_0000);
    check_case("subnormal scales", 0, 32'h0000_0001, 32'h807F_FFFF);
    check_case("infinite and NaN scales", 1, 32'h7F80_0000, 32'h7FC0_0000);
    check_case("negative NaN and infinite scales", 2, 32'hFFC0_0000, 32'hFF80_0000);
    check_case("scales above 2^126", 3, 32'h7F40_0000, 32'h7F7F_FFFF);
    check_case("smallest normal scales", 0, 32'h0080_0000, 32'h8080_0001);
    check_case("scales at 2^64 and 2^-64", 1, 32'h5F80_0000, 32'h1F80_0000);

    // The sweep must have reached the ties, the subnormal results, the
    // saturations and, in the scales above 2^126, 0x7F70 giving 0x3A
    if (ties < 40 || subnormals < 40 || saturations_seen < 100) begin
      failed++;
      $display("MISMATCH only %0d ties, %0d subnormal results and %0d saturations", ties,
               subnormals, saturations_seen);
    end
    begin
      aw_quant_tally_t tally;
      tally = '{default: 0};
      if (aw_model::quantize_e4m3(16'h7F70, aw_model::scale_reciprocal(32'h7F40_0000), 1'b0,
                                  tally) != 8'h3A) begin
        failed++;
        $display("MISMATCH the model does not give 0x3A for 0x7F70 and scale 0x7F400000");
      end
    end

    if (failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", failed);
    end
  end

endmodule
