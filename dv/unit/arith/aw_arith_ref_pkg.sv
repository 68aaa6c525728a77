// ============================================================================
// aw_arith_ref_pkg.sv : reference imports and checks for FP tests
// ============================================================================

package aw_arith_ref_pkg;

  // ---- Reference model ------------------------------------------------------
  import "DPI-C" function int aw_ref_add(
    input int a,
    input int b
  );
  import "DPI-C" function int aw_ref_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int aw_ref_bf16_mul(
    input int a,
    input int b
  );
  import "DPI-C" function int aw_ref_to_bf16(input int value);
  import "DPI-C" function int aw_ref_max(
    input int a,
    input int b
  );
  import "DPI-C" function real aw_ref_exp2(input int x);
  import "DPI-C" function real aw_ref_log2(input int x);
  import "DPI-C" function real aw_ref_recip(input int x);
  import "DPI-C" function int aw_ref_is_special(input real value);
  import "DPI-C" function int aw_ref_special_bits(input real value);
  import "DPI-C" function real aw_ref_rel_error(
    input int  got,
    input real expected
  );
  import "DPI-C" function real aw_ref_abs_error(
    input int  got,
    input real expected
  );
  import "DPI-C" function int aw_ref_from_real(input real value);
  import "DPI-C" function real aw_ref_to_real(input int bits);

  // ---- Random operands ------------------------------------------------------
  function automatic bit [31:0] fp32_pack(bit sign, int exponent, bit [22:0] fraction);
    return {sign, exponent[7:0], fraction};
  endfunction

  // Values that every operand test visits
  function automatic bit [31:0] fp32_corner(int index);
    case (index % 24)
      0:       return 32'h00000000;  // +0
      1:       return 32'h80000000;  // -0
      2:       return 32'h00000001;  // subnormals
      3:       return 32'h807FFFFF;
      4:       return 32'h7F800000;  // infinities
      5:       return 32'hFF800000;
      6:       return 32'h7FC00000;  // NaNs
      7:       return 32'hFF800001;
      8:       return 32'h7FA00000;
      9:       return 32'h00800000;  // smallest normals
      10:      return 32'h80800000;
      11:      return 32'h7F7FFFFF;  // largest normals
      12:      return 32'hFF7FFFFF;
      13:      return 32'h3F800000;  // one
      14:      return 32'hBF800000;
      15:      return 32'h3F800001;
      16:      return 32'h3FFFFFFF;
      17:      return 32'h40000000;
      18:      return 32'h1F800000;  // 2^-64
      19:      return 32'h5F800000;  // 2^64
      20:      return 32'h00FFFFFF;
      21:      return 32'h7F000000;
      22:      return 32'h3EFFFFFF;
      default: return 32'hC2FC0000;  // -126
    endcase
  endfunction

  // Mixed distribution over the whole format, biased toward normal values
  function automatic bit [31:0] fp32_random();
    int kind = $urandom_range(0, 15);
    bit sign = 1'($urandom_range(0, 1));
    bit [22:0] fraction = 23'($urandom);
    case (kind)
      0:       return $urandom;
      1:       return fp32_corner($urandom_range(0, 23));
      2:       return fp32_pack(sign, $urandom_range(1, 8), fraction);
      3:       return fp32_pack(sign, $urandom_range(247, 254), fraction);
      4:       return fp32_pack(sign, 0, fraction);
      5:       return fp32_pack(sign, $urandom_range(120, 134), fraction & 23'h7FF000);
      6, 7:    return fp32_pack(sign, $urandom_range(1, 254), fraction);
      default: return fp32_pack(sign, $urandom_range(100, 154), fraction);
    endcase
  endfunction

  function automatic bit is_nan32(bit [31:0] value);
    return (&value[30:23]) && (|value[22:0]);
  endfunction

endpackage
