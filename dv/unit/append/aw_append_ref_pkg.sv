// ============================================================================
// aw_append_ref_pkg.sv : Reference for the -I8 append quantization
// ============================================================================

package aw_append_ref_pkg;

  // Element results follow the append rules of the specification. Normal test
  // scales are powers of two, so their reciprocals are exact in a real.
  function automatic real positive_inf();
    return $bitstoreal(64'h7FF0_0000_0000_0000);
  endfunction

  function automatic real bf16_value(bit [15:0] x);
    int  exponent = x[14:7];
    real magnitude = 2.0 ** (exponent - 127) * (1.0 + real'(x[6:0]) / 128.0);
    return x[15] ? -magnitude : magnitude;
  endfunction

  // Zero and subnormal scales give an infinite reciprocal of the scale's sign.
  function automatic real reciprocal(bit [31:0] scale);
    int exponent = scale[30:23];
    if (exponent == 0) return scale[31] ? -positive_inf() : positive_inf();
    if (scale[22:0] != 0 || exponent == 255)
      $fatal(1, "scale %08h is not a finite power of two", scale);
    return scale[31] ? -(2.0 ** (127 - exponent)) : 2.0 ** (127 - exponent);
  endfunction

  function automatic int round_even(real value);
    real low = $floor(value);
    real rest = value - low;
    if (rest > 0.5 || (rest == 0.5 && $rtoi(low) % 2 != 0)) low = low + 1.0;
    return $rtoi(low);
  endfunction

  function automatic bit [7:0] quantize(bit [15:0] x, real r, ref int saturations);
    real product;
    if (x[14:7] == 8'hFF && x[6:0] != 0) begin
      saturations++;
      return 8'd0;
    end
    if (x[14:7] == 8'd0) return 8'd0;
    if (x[14:7] == 8'hFF) begin
      saturations++;
      return (x[15] ^ (r < 0.0)) ? -8'sd127 : 8'sd127;
    end
    product = bf16_value(x) * r;
    if (product >= 127.5 || product <= -127.5) begin
      saturations++;
      return product > 0.0 ? 8'sd127 : -8'sd127;
    end
    return 8'(round_even(product));
  endfunction

endpackage
