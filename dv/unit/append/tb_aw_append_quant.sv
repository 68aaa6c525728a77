// ============================================================================
// tb_aw_append_quant.sv : -I8 append quantizer against its page scales
// ============================================================================

module tb_aw_append_quant;

  import aw_append_ref_pkg::*;

  `include "aw_params.vh"
  `include "aw_formats.vh"

  localparam int Elements = 2 * AW_HEAD_DIM;
  localparam int SourceBeats = AW_APSRC_BEATS;
  localparam int ElementsPerSource = AW_DATA_W / AW_BF_W;
  localparam int WriteBeats = 4;
  localparam int ScaleTimeout = 200;
  localparam int RowTimeout = 400;
  localparam int ReportLimit = 8;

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
      .VARIANT(AW_VARIANT_I8)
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
  // Each row starts with fixed edge values, then magnitudes from 2^-9 to
  // 2^7, which the normal scales round, clamp or flush.
  bit [15:0] element[Elements];
  int unsigned seed = 1;

  function automatic bit [15:0] edge_value(int index);
    case (index)
      0:       return 16'h0000;  // +0 and -0
      1:       return 16'h8000;
      2:       return 16'h0001;  // subnormals
      3:       return 16'h807F;
      4:       return 16'h7F80;  // +inf and -inf
      5:       return 16'hFF80;
      6:       return 16'h7FC1;  // NaN
      7:       return 16'h3F80;  // 1
      8:       return 16'hBF80;  // -1
      9:       return 16'h3F00;  // 0.5
      10:      return 16'h3FC0;  // 1.5
      11:      return 16'h4020;  // 2.5
      12:      return 16'h4348;  // 200
      13:      return 16'hC2FE;  // -127
      14:      return 16'h0080;  // smallest normal
      default: return 16'h7F7F;  // largest finite
    endcase
  endfunction

  task automatic fill_elements();
    for (int i = 0; i < Elements; i++) begin
      if (i % AW_HEAD_DIM < 16) begin
        element[i] = edge_value(i % AW_HEAD_DIM);
      end else begin
        seed = seed * 1103515245 + 12345;
        element[i] = {seed[31], 8'd118 + 8'(seed[27:24]), seed[22:16]};
      end
    end
  endtask

  // ---- Stimulus -------------------------------------------------------------
  int failed;
  int reported;
  bit [7:0] written[Elements];
  int saturations_seen;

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

  // The source is read like the append RAM: a beat is asked for in a cycle
  // with src_ready high and arrives in the next. Reads are skipped in one
  // cycle of five and the write side stalls every third cycle. With
  // abort_after above 0 the run is dropped once that many beats have been
  // written and then started again, which must give the same rows.
  task automatic run_row(int ctx, int abort_after = 0);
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
      read_now = src_ready && fed < SourceBeats && (cycles % 5) != 4;
      if (out_valid && out_ready) begin
        for (int b = 0; b < AW_DATA_W / 8; b++) written[taken*(AW_DATA_W/8)+b] = out_data[b*8+:8];
        taken++;
      end
      if (run_done) begin
        done_pulses++;
        saturations_seen = run_sat;
      end
      if (abort_after > 0 && taken == abort_after) begin
        run_abort = 1'b1;
        @(negedge clk);
        run_abort = 1'b0;
        src_valid = 1'b0;
        out_ready = 1'b0;
        $display("run of context %0d dropped after %0d beats, started again", ctx, taken);
        run_row(ctx);
        return;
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
    repeat (4) begin
      @(negedge clk);
      if (run_done) $fatal(1, "context %0d: second done pulse", ctx);
    end
  endtask

  task automatic check_case(string name, int ctx, bit [31:0] kscale, bit [31:0] vscale,
                            int abort_after = 0);
    int saturations = 0;
    int mismatches = 0;
    bit [7:0] expected;
    real r;
    pulse_start(ctx);
    load_scales(ctx, kscale, vscale);
    run_row(ctx, abort_after);
    for (int i = 0; i < Elements; i++) begin
      r = reciprocal(i < AW_HEAD_DIM ? kscale : vscale);
      expected = quantize(element[i], r, saturations);
      if (written[i] !== expected) begin
        mismatches++;
        if (reported++ < ReportLimit)
          $display(
              "MISMATCH %s element %0d x=%04h got %0d expected %0d",
              name,
              i,
              element[i],
              $signed(
                  written[i]
              ),
              $signed(
                  expected
              )
          );
      end
    end
    if (saturations_seen != saturations) begin
      mismatches++;
      $display("MISMATCH %s saturations %0d expected %0d", name, saturations_seen, saturations);
    end
    failed += mismatches;
    $display("%s, K scale %08h, V scale %08h: %0d saturations, %0d mismatches", name, kscale,
             vscale, saturations, mismatches);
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
    fill_elements();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    check_case("normal scales", 0, 32'h3E80_0000, 32'h3F80_0000);
    check_case("zero scales", 1, 32'h0000_0000, 32'h8000_0000);
    check_case("subnormal scales", 2, 32'h0000_0001, 32'h807F_FFFF);
    check_case("subnormal K, smallest normal V", 3, 32'h0040_0000, 32'h0080_0000);
    check_case("largest power of two K, subnormal V", 0, 32'h7F00_0000, 32'h8000_0001);
    check_case("normal scales, run dropped and repeated", 1, 32'h3C00_0000, 32'hBE00_0000, 2);

    if (failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", failed);
    end
  end

endmodule
