// ============================================================================
// tb_aw_fp_kv8_to_bf16.sv : Every INT8 and E4M3 code to BF16
// ============================================================================

`timescale 1ns / 1ps

module tb_aw_fp_kv8_to_bf16;

  `include "aw_arith.vh"

  localparam int Codes = 256;
  localparam int ReportLimit = 8;

  logic [AW_KV8_W-1:0] code;
  wire [AW_BF16_W-1:0] int8_result;
  wire [AW_BF16_W-1:0] e4m3_result;

  aw_fp_kv8_to_bf16 #(
      .FORMAT(AW_ELEM_INT8)
  ) u_int8 (
      .code  (code),
      .result(int8_result)
  );

  aw_fp_kv8_to_bf16 #(
      .FORMAT(AW_ELEM_E4M3)
  ) u_e4m3 (
      .code  (code),
      .result(e4m3_result)
  );

  // ---- Expected values ------------------------------------------------------
  // Values follow the element formats of the interface specification and are
  // encoded as BF16 here, which must be exact for every code.
  int failed;
  int reported;

  function automatic bit [15:0] exact_bf16(bit sign, real magnitude, string what);
    int  exponent;
    real fraction;
    if (magnitude == 0.0) return {sign, 15'd0};
    exponent = 0;
    while (magnitude >= 2.0 ** (exponent + 1)) exponent++;
    while (magnitude < 2.0 ** exponent) exponent--;
    fraction = (magnitude / 2.0 ** exponent - 1.0) * 128.0;
    if (fraction != $floor(fraction) || exponent < -126) begin
      failed++;
      $display("MISMATCH %s has no exact BF16 form", what);
    end
    return {sign, 8'(exponent + 127), 7'($rtoi(fraction))};
  endfunction

  function automatic bit [15:0] int8_expected(bit [7:0] value);
    int n = $signed(value);
    return exact_bf16(n < 0, real'(n < 0 ? -n : n), $sformatf("INT8 %0d", n));
  endfunction

  // Exponent e above 0: (1 + f/8) x 2^(e - 7); exponent 0: f x 2^-9
  function automatic bit [15:0] e4m3_expected(bit [7:0] value);
    int  e = value[6:3];
    int  f = value[2:0];
    real magnitude;
    if (value[6:0] == 7'h7F) return 16'h7FC0;
    if (e == 0) magnitude = f * 2.0 ** -9;
    else magnitude = (1.0 + f / 8.0) * 2.0 ** (e - 7);
    return exact_bf16(value[7], magnitude, $sformatf("E4M3 %02h", value));
  endfunction

  function automatic void compare(string format, bit [7:0] value, bit [15:0] got,
                                  bit [15:0] expected);
    if (got !== expected) begin
      failed++;
      if (reported++ < ReportLimit)
        $display("MISMATCH %s code %02h gives %04h, expected %04h", format, value, got, expected);
    end
  endfunction

  // ---- Sequence -------------------------------------------------------------
  int checked;

  initial begin
    checked  = 0;
    failed   = 0;
    reported = 0;
    for (int c = 0; c < Codes; c++) begin
      code = 8'(c);
      #1;
      compare("INT8", code, int8_result, int8_expected(code));
      compare("E4M3", code, e4m3_result, e4m3_expected(code));
      checked += 2;
    end

    // A few values known by heart guard the formula itself
    if (e4m3_expected(8'h7E) != 16'h43E0 || e4m3_expected(8'h01) != 16'h3B00 ||
        e4m3_expected(8'h80) != 16'h8000 || int8_expected(8'h80) != 16'hC300 ||
        int8_expected(8'h7F) != 16'h42FE) begin
      failed++;
      $display("MISMATCH expected values of 0x7E, 0x01, 0x80 or INT8 -128, 127");
    end

    $display("%0d conversions checked, %0d mismatches", checked, failed);
    if (failed == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d mismatches", failed);
    end
  end

endmodule
