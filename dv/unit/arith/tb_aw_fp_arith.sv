// ============================================================================
// tb_aw_fp_arith.sv : random and corner tests of the FP library
// ============================================================================

module tb_aw_fp_arith;

  import aw_arith_ref_pkg::*;

  `include "aw_arith.vh"

  localparam int CornerCount = 24 * 24;
  localparam int RandomCount = 24000;
  localparam int VectorCount = CornerCount + RandomCount;
  localparam int DrainCycles = 12;
  localparam int ReportLimit = 8;
  localparam real Log2Tolerance = 2.0 ** -16;
  localparam real RecipTolerance = 2.0 ** -22;

  // ---- Clock and devices ----------------------------------------------------
  bit clk;
  always #5 clk = ~clk;

  logic [AW_BF16_W-1:0] bmul_a, bmul_b;
  logic [AW_FP32_W-1:0] add_a, add_b, mul_a, mul_b, round_value, max_a, max_b, log_x, recip_x;
  wire [AW_FP32_W-1:0] bmul_product, add_sum, mul_product, max_result, log_result, recip_result;
  wire [AW_FP32_W-1:0] bmul_split_product, add_split_sum, mul_split_product, recip_split_result;
  wire [AW_BF16_W-1:0] round_result;

  aw_fp_bf16_mul u_bmul (
      .clk    (clk),
      .a      (bmul_a),
      .b      (bmul_b),
      .product(bmul_product)
  );

  aw_fp_bf16_mul #(
      .SPLIT(1)
  ) u_bmul_split (
      .clk    (clk),
      .a      (bmul_a),
      .b      (bmul_b),
      .product(bmul_split_product)
  );

  aw_fp_add u_add (
      .clk(clk),
      .a  (add_a),
      .b  (add_b),
      .sum(add_sum)
  );

  aw_fp_add #(
      .SPLIT(1)
  ) u_add_split (
      .clk(clk),
      .a  (add_a),
      .b  (add_b),
      .sum(add_split_sum)
  );

  aw_fp_mul u_mul (
      .clk    (clk),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul_product)
  );

  aw_fp_mul #(
      .SPLIT(1)
  ) u_mul_split (
      .clk    (clk),
      .a      (mul_a),
      .b      (mul_b),
      .product(mul_split_product)
  );

  aw_fp_to_bf16 u_round (
      .value (round_value),
      .result(round_result)
  );

  aw_fp_max u_max (
      .a     (max_a),
      .b     (max_b),
      .result(max_result)
  );

  aw_fp_log2 u_log2 (
      .clk   (clk),
      .x     (log_x),
      .result(log_result)
  );

  aw_fp_recip u_recip (
      .clk   (clk),
      .x     (recip_x),
      .result(recip_result)
  );

  aw_fp_recip #(
      .SPLIT(1)
  ) u_recip_split (
      .clk   (clk),
      .x     (recip_x),
      .result(recip_split_result)
  );

  // ---- Vectors --------------------------------------------------------------
  bit [AW_BF16_W-1:0] bmul_a_vec[VectorCount], bmul_b_vec[VectorCount];
  bit [AW_FP32_W-1:0] add_a_vec[VectorCount], add_b_vec[VectorCount];
  bit [AW_FP32_W-1:0] mul_a_vec[VectorCount], mul_b_vec[VectorCount];
  bit [AW_FP32_W-1:0] round_vec[VectorCount];
  bit [AW_FP32_W-1:0] max_a_vec[VectorCount], max_b_vec[VectorCount];
  bit [AW_FP32_W-1:0] log_vec[VectorCount], recip_vec[VectorCount];
  bit [AW_FP32_W-1:0] recip_got[VectorCount];

  function automatic bit [31:0] random_normal(int low, int high);
    return fp32_pack(1'($urandom_range(0, 1)), $urandom_range(low, high), 23'($urandom));
  endfunction

  function automatic bit [31:0] clamp_exponent(bit [31:0] value, int exponent);
    if (exponent < 1) exponent = 1;
    if (exponent > 254) exponent = 254;
    return {value[31], exponent[7:0], value[22:0]};
  endfunction

  // Adder pairs: cancellation, near cancellation, ties and exponent gaps
  task automatic make_add(int index, output bit [31:0] a, output bit [31:0] b);
    int exponent;
    a = fp32_random();
    b = fp32_random();
    case ($urandom_range(
        0, 9
    ))
      0: b = {~a[31], a[30:0]};
      1: b = {~a[31], a[30:0] + 31'($urandom_range(0, 6)) - 31'd3};
      2, 3: begin
        a = random_normal(30, 254);
        exponent = int'(a[30:23]) - 24 - $urandom_range(0, 1);
        b = fp32_pack(
            1'($urandom_range(
                0, 1
            )),
            exponent,
            ($urandom_range(
                0, 1) != 0) ? 23'h000000 : 23'h400000
        );
      end
      4, 5: begin
        a = random_normal(1, 254);
        b = clamp_exponent(random_normal(1, 254), int'(a[30:23]) - $urandom_range(0, 30));
      end
      6: begin
        a = random_normal(252, 254);
        b = random_normal(252, 254);
        b[31] = a[31];
      end
      7: begin
        a = random_normal(1, 3);
        b = random_normal(1, 3);
        b[31] = ~a[31];
      end
      default: ;
    endcase
    if (index < CornerCount) begin
      a = fp32_corner(index / 24);
      b = fp32_corner(index % 24);
    end
  endtask

  // Picks b so that the low 24 product bits of odd mantissa a equal target
  // modulo 2^23, with the hidden bit of b set.
  function automatic bit [31:0] solve_low_bits(bit [31:0] a, bit [23:0] target);
    bit [23:0] mantissa_a = {1'b1, a[22:1], 1'b1};
    bit [23:0] inverse = mantissa_a;
    bit [23:0] mantissa_b;
    repeat (5) inverse = inverse * (24'd2 - mantissa_a * inverse);
    mantissa_b = target * inverse;
    if (!mantissa_b[23]) mantissa_b = (target ^ 24'h800000) * inverse;
    return fp32_pack(1'($urandom_range(0, 1)), $urandom_range(100, 154), mantissa_b[22:0]);
  endfunction

  // Multiplier pairs: ties, a sticky bit only in the product LSB and the
  // edges of the exponent range
  task automatic make_mul(int index, output bit [31:0] a, output bit [31:0] b);
    a = fp32_random();
    b = fp32_random();
    case ($urandom_range(
        0, 8
    ))
      0, 1: begin
        a = random_normal(100, 154) & 32'hFFFFF000;
        b = random_normal(100, 154) & 32'hFFFFF800;
      end
      2: begin
        a = random_normal(1, 126);
        b = clamp_exponent(random_normal(1, 254), 128 - int'(a[30:23]) + $urandom_range(0, 4) - 3);
      end
      3: begin
        a = random_normal(128, 254);
        b = clamp_exponent(random_normal(1, 254), 381 - int'(a[30:23]) + $urandom_range(0, 4) - 2);
      end
      4: begin
        a = random_normal(100, 154);
        a[0] = 1'b1;
        b = solve_low_bits(a, ($urandom_range(0, 1) != 0) ? 24'h800001 : 24'h400001);
      end
      default: ;
    endcase
    if (index < CornerCount) begin
      a = fp32_corner(index / 24);
      b = fp32_corner(index % 24);
    end
  endtask

  function automatic bit [31:0] make_round(int index);
    bit [31:0] value = fp32_random();
    case ($urandom_range(
        0, 5
    ))
      0: value[15:0] = 16'h8000;
      1: value[15:0] = 16'h7FFF + 16'($urandom_range(0, 2));
      2: value = {value[31], 15'h7F7F, 16'($urandom)};
      default: ;
    endcase
    return index < 24 ? fp32_corner(index) : value;
  endfunction

  function automatic bit [31:0] make_max_operand();
    bit [31:0] value;
    do value = fp32_random(); while (is_nan32(value));
    return value;
  endfunction

  task automatic make_max(int index, output bit [31:0] a, output bit [31:0] b);
    a = make_max_operand();
    b = make_max_operand();
    case ($urandom_range(
        0, 5
    ))
      0: b = a;
      1: b = {~a[31], a[30:0]};
      2: b = {a[31], a[30:23], 23'($urandom)};
      default: ;
    endcase
    if (is_nan32(b)) b = a;
    if (index < CornerCount) begin
      a = fp32_corner(index / 24);
      b = fp32_corner(index % 24);
      if (is_nan32(a)) a = 32'hFF800000;
      if (is_nan32(b)) b = 32'h00000000;
    end
  endtask

  function automatic bit [31:0] make_log(int index);
    bit [31:0] value = fp32_random();
    case ($urandom_range(
        0, 5
    ))
      0, 1: value = random_normal(1, 254) & 32'h7FFFFFFF;
      2: value = {9'($urandom_range(126, 127)), 23'($urandom)};
      3:
      value = {
        9'($urandom_range(126, 127)),
        ($urandom_range(
            0, 1
        ) != 0) ? 23'($urandom_range(
            0, 255
        )) : 23'h7FFF00 | 23'($urandom_range(
            0, 255
        ))
      };
      default: ;
    endcase
    return index < 24 ? fp32_corner(index) : value;
  endfunction

  function automatic bit [31:0] make_recip(int index);
    bit [31:0] value = fp32_random();
    case ($urandom_range(
        0, 5
    ))
      0: value = random_normal(250, 254);
      1:
      value = {
        value[31:23],
        ($urandom_range(
            0, 1
        ) != 0) ? 23'($urandom_range(
            0, 255
        )) : 23'h7FFF00 | 23'($urandom_range(
            0, 255
        ))
      };
      default: ;
    endcase
    return index < 24 ? fp32_corner(index) : value;
  endfunction

  // ---- Checks ---------------------------------------------------------------
  int checked[string];
  int failed[string];
  real worst_error[string];
  bit [31:0] worst_input[string];

  function automatic void record(string unit, bit ok, string detail);
    checked[unit] = checked.exists(unit) ? checked[unit] + 1 : 1;
    if (!failed.exists(unit)) failed[unit] = 0;
    if (!ok) begin
      failed[unit]++;
      if (failed[unit] <= ReportLimit) $display("MISMATCH %s %s", unit, detail);
    end
  endfunction

  function automatic void note_error(string unit, real error, bit [31:0] x);
    if (!worst_error.exists(unit) || error > worst_error[unit]) begin
      worst_error[unit] = error;
      worst_input[unit] = x;
    end
  endfunction

  function automatic void check_exact(string unit, bit [31:0] got, bit [31:0] expected,
                                      bit [31:0] a, bit [31:0] b);
    record(unit, got == expected, $sformatf(
           "a=%08h b=%08h got=%08h expected=%08h", a, b, got, expected));
  endfunction

  function automatic void check_log2(bit [31:0] x, bit [31:0] got);
    real expected = aw_ref_log2(x);
    real value = aw_ref_to_real(x);
    real error;
    if (aw_ref_is_special(expected) != 0) begin
      check_exact("log2", got, aw_ref_special_bits(expected), x, 0);
      return;
    end
    // Absolute error inside [2^-20, 2^20], relative error outside
    if (value >= 2.0 ** -20 && value <= 2.0 ** 20) error = aw_ref_abs_error(got, expected);
    else error = aw_ref_rel_error(got, expected);
    note_error("log2", error, x);
    record("log2", error <= Log2Tolerance, $sformatf(
           "x=%08h got=%08h expected=%g error=%g", x, got, expected, error));
  endfunction

  function automatic void check_recip(bit [31:0] x, bit [31:0] got);
    real expected = aw_ref_recip(x);
    real error;
    if (aw_ref_is_special(expected) != 0) begin
      check_exact("recip", got, aw_ref_special_bits(expected), x, 0);
      return;
    end
    error = aw_ref_rel_error(got, expected);
    note_error("recip", error, x);
    record("recip", error <= RecipTolerance, $sformatf(
           "x=%08h got=%08h expected=%g error=%g", x, got, expected, error));
  endfunction

  // ---- Sequence -------------------------------------------------------------
  int total_failed;

  initial begin
    for (int i = 0; i < VectorCount; i++) begin
      automatic bit [31:0] a, b;
      make_add(i, a, b);
      add_a_vec[i] = a;
      add_b_vec[i] = b;
      make_mul(i, a, b);
      mul_a_vec[i] = a;
      mul_b_vec[i] = b;
      make_mul(i, a, b);
      bmul_a_vec[i] = a[31:16];
      bmul_b_vec[i] = b[31:16];
      make_max(i, a, b);
      max_a_vec[i] = a;
      max_b_vec[i] = b;
      round_vec[i] = make_round(i);
      log_vec[i]   = make_log(i);
      recip_vec[i] = make_recip(i);
    end

    // Vector j is driven after rising edge j and leaves a unit of latency L
    // after rising edge j + L.
    for (int cycle = 0; cycle < VectorCount + DrainCycles; cycle++) begin
      automatic int j = cycle < VectorCount ? cycle : VectorCount - 1;
      bmul_a = bmul_a_vec[j];
      bmul_b = bmul_b_vec[j];
      add_a = add_a_vec[j];
      add_b = add_b_vec[j];
      mul_a = mul_a_vec[j];
      mul_b = mul_b_vec[j];
      round_value = round_vec[j];
      max_a = max_a_vec[j];
      max_b = max_b_vec[j];
      log_x = log_vec[j];
      recip_x = recip_vec[j];

      #1;
      if (cycle < VectorCount) begin
        check_exact("to_bf16", {16'd0, round_result}, aw_ref_to_bf16(round_vec[cycle]),
                    round_vec[cycle], 0);
        check_exact("max", max_result, aw_ref_max(max_a_vec[cycle], max_b_vec[cycle]),
                    max_a_vec[cycle], max_b_vec[cycle]);
      end

      @(posedge clk);
      #1;
      begin
        automatic int edge_count = cycle + 1;
        automatic int k;
        k = edge_count - AW_LAT_BMUL;
        if (k >= 0 && k < VectorCount)
          check_exact("bf16_mul", bmul_product, aw_ref_bf16_mul(
                      {16'd0, bmul_a_vec[k]}, {16'd0, bmul_b_vec[k]}), {16'd0, bmul_a_vec[k]}, {
                      16'd0, bmul_b_vec[k]});
        k = edge_count - AW_LAT_BMUL_SPLIT;
        if (k >= 0 && k < VectorCount)
          check_exact("bf16_mul_split", bmul_split_product, aw_ref_bf16_mul(
                      {16'd0, bmul_a_vec[k]}, {16'd0, bmul_b_vec[k]}), {16'd0, bmul_a_vec[k]}, {
                      16'd0, bmul_b_vec[k]});
        k = edge_count - AW_LAT_FADD;
        if (k >= 0 && k < VectorCount)
          check_exact("add", add_sum, aw_ref_add(add_a_vec[k], add_b_vec[k]), add_a_vec[k],
                      add_b_vec[k]);
        k = edge_count - AW_LAT_FADD_SPLIT;
        if (k >= 0 && k < VectorCount)
          check_exact("add_split", add_split_sum, aw_ref_add(add_a_vec[k], add_b_vec[k]),
                      add_a_vec[k], add_b_vec[k]);
        k = edge_count - AW_LAT_FMUL;
        if (k >= 0 && k < VectorCount)
          check_exact("mul", mul_product, aw_ref_mul(mul_a_vec[k], mul_b_vec[k]), mul_a_vec[k],
                      mul_b_vec[k]);
        k = edge_count - AW_LAT_LOG2;
        if (k >= 0 && k < VectorCount) check_log2(log_vec[k], log_result);
        k = edge_count - AW_LAT_FMUL_SPLIT;
        if (k >= 0 && k < VectorCount)
          check_exact("mul_split", mul_split_product, aw_ref_mul(mul_a_vec[k], mul_b_vec[k]),
                      mul_a_vec[k], mul_b_vec[k]);
        k = edge_count - AW_LAT_RECIP;
        if (k >= 0 && k < VectorCount) begin
          check_recip(recip_vec[k], recip_result);
          recip_got[k] = recip_result;
        end
        // The split reciprocal must give the same bits as the whole one
        k = edge_count - AW_LAT_RECIP_SPLIT;
        if (k >= 0 && k < VectorCount)
          check_exact("recip_split", recip_split_result, recip_got[k], recip_vec[k], 0);
      end
    end

    // ---- Maximum with the canonical NaN --------------------------------------
    // A NaN score must become the row maximum, so the canonical NaN wins
    // against infinities, zeros, subnormals and numbers in either operand.
    begin
      bit [31:0] others[10] = '{
          32'h7F80_0000, 32'hFF80_0000, 32'h0000_0000, 32'h8000_0000, 32'h0000_0001,
          32'h3F80_0000, 32'hBF80_0000, 32'h7F7F_FFFF, 32'hFF7F_FFFF, 32'h7FC0_0000
      };
      foreach (others[i]) begin
        max_a = AW_FP32_QNAN;
        max_b = others[i];
        #1;
        check_exact("max", max_result, AW_FP32_QNAN, max_a, max_b);
        max_a = others[i];
        max_b = AW_FP32_QNAN;
        #1;
        check_exact("max", max_result, AW_FP32_QNAN, max_a, max_b);
      end
    end

    // ---- Summary ------------------------------------------------------------
    total_failed = 0;
    foreach (checked[unit]) begin
      $display("%s: %0d vectors, %0d failed", unit, checked[unit], failed[unit]);
      total_failed += failed[unit];
      if (checked[unit] < VectorCount) begin
        $display("%s checked only %0d vectors", unit, checked[unit]);
        total_failed++;
      end
    end
    foreach (worst_error[unit])
    $display(
        "%s: worst error %g (2^%.2f) at x=%08h",
        unit,
        worst_error[unit],
        $ln(
            worst_error[unit]
        ) / $ln(
            2.0
        ),
        worst_input[unit]
    );
    if (checked.num() != 11) begin
      $display("only %0d of 11 units checked", checked.num());
      total_failed++;
    end

    if (total_failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d failures", total_failed);
    end
  end

endmodule
