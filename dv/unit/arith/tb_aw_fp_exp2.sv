// ============================================================================
// tb_aw_fp_exp2.sv : exp2 sweep of [-126, 0] against double exp2
// ============================================================================

module tb_aw_fp_exp2;

  import aw_arith_ref_pkg::*;

  `include "aw_arith.vh"

  localparam int SweepCount = 1 << 20;
  localparam int SpecialCount = 32;
  localparam int RandomCount = 20000;
  localparam int VectorCount = SweepCount + SpecialCount + RandomCount;
  localparam int DrainCycles = AW_LAT_EXP2 + 2;
  localparam int HistoryDepth = 16;
  localparam int ReportLimit = 8;
  localparam real Tolerance = 2.0 ** -14;
  // Softmax weights are rounded to BF16 later, so the sweep's worst error must
  // also stay within the design target.
  localparam real DesignTarget = 2.0 ** -16;

  // ---- Clock and device -----------------------------------------------------
  bit clk;
  always #5 clk = ~clk;

  logic [AW_FP32_W-1:0] x;
  wire  [AW_FP32_W-1:0] result;

  aw_fp_exp2 u_exp2 (
      .clk   (clk),
      .x     (x),
      .result(result)
  );

  // ---- Vectors --------------------------------------------------------------
  function automatic bit [31:0] special_value(int index);
    case (index)
      0:       return 32'h00000000;  // +0 and -0
      1:       return 32'h80000000;
      2:       return 32'h00000001;  // subnormals
      3:       return 32'h807FFFFF;
      4:       return 32'h7F800000;  // +inf, -inf
      5:       return 32'hFF800000;
      6:       return 32'h7FC00000;  // NaNs
      7:       return 32'hFFC00001;
      8:       return 32'h7F800001;
      9:       return 32'hC2FC0000;  // -126
      10:      return 32'hC2FC0001;  // just below -126
      11:      return 32'hC2FBFFFF;  // just above -126
      12:      return 32'hC2FE0000;  // -127
      13:      return 32'hC3000000;  // -128
      14:      return 32'hC3000001;
      15:      return 32'hFF7FFFFF;  // most negative finite
      16:      return 32'h43000000;  // 128
      17:      return 32'h42FFFFFF;  // largest below 128
      18:      return 32'h7F7FFFFF;
      19:      return 32'h42FE0000;  // 127
      20:      return 32'h3F800000;  // 1
      21:      return 32'hBF800000;  // -1
      22:      return 32'h3F000000;  // 0.5
      23:      return 32'hBF000000;
      24:      return 32'h33800000;  // 2^-24
      25:      return 32'hB3800000;
      26:      return 32'h00800000;  // smallest normals
      27:      return 32'h80800000;
      28:      return 32'hBF7FFFFF;  // just above -1
      29:      return 32'h3F7FFFFF;
      30:      return 32'hBC800000;  // -1/64, a segment edge
      default: return 32'hBC7FFFFF;
    endcase
  endfunction

  // Evenly spaced sweep first, then special values, then random values over
  // [-130, 130] that also cover the positive range.
  function automatic bit [31:0] vector(int index);
    if (index < SweepCount) return aw_ref_from_real(-126.0 * real'(index) / real'(SweepCount - 1));
    if (index < SweepCount + SpecialCount) return special_value(index - SweepCount);
    return aw_ref_from_real(260.0 * (real'($urandom) / 4294967296.0) - 130.0);
  endfunction

  // ---- Checks ---------------------------------------------------------------
  bit [31:0] history[HistoryDepth];
  int checked, failed, sweep_checked;
  real sweep_worst, other_worst;
  bit [31:0] sweep_worst_x, other_worst_x;

  task automatic check(int index, bit [31:0] argument, bit [31:0] got);
    real expected = aw_ref_exp2(argument);
    real error;
    bit  ok;
    checked++;
    if (aw_ref_is_special(expected) != 0) begin
      ok = got == aw_ref_special_bits(expected);
      error = 0.0;
    end else begin
      error = aw_ref_rel_error(got, expected);
      ok = error <= Tolerance;
    end
    if (index < SweepCount) begin
      sweep_checked++;
      if (error > sweep_worst) begin
        sweep_worst   = error;
        sweep_worst_x = argument;
      end
    end else if (error > other_worst) begin
      other_worst   = error;
      other_worst_x = argument;
    end
    if (!ok) begin
      failed++;
      if (failed <= ReportLimit)
        $display(
            "MISMATCH x=%08h (%g) got=%08h expected=%g error=%g",
            argument,
            aw_ref_to_real(
                argument
            ),
            got,
            expected,
            error
        );
    end
  endtask

  // ---- Sequence -------------------------------------------------------------
  initial begin
    for (int cycle = 0; cycle < VectorCount + DrainCycles; cycle++) begin
      automatic int k = cycle + 1 - AW_LAT_EXP2;
      if (cycle < VectorCount) begin
        x = vector(cycle);
        history[cycle%HistoryDepth] = x;
      end
      @(posedge clk);
      #1;
      if (k >= 0 && k < VectorCount) check(k, history[k%HistoryDepth], result);
    end

    $display("exp2 sweep of [-126, 0]: %0d points, worst relative error %g (2^%.2f) at x=%08h (%g)",
             sweep_checked, sweep_worst, $ln(sweep_worst) / $ln(2.0), sweep_worst_x,
             aw_ref_to_real(sweep_worst_x));
    $display("exp2 special and random: worst relative error %g (2^%.2f) at x=%08h (%g)",
             other_worst, $ln(other_worst) / $ln(2.0), other_worst_x, aw_ref_to_real(other_worst_x
             ));
    $display("exp2 checked %0d vectors, %0d failed", checked, failed);

    if (sweep_worst > DesignTarget) $display("exp2 sweep misses the design target of 2^-16");

    if (failed == 0 && checked == VectorCount && sweep_checked == SweepCount &&
        sweep_worst <= DesignTarget) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d failures", failed);
    end
  end

endmodule
