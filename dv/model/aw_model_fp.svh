// ============================================================================
// aw_model_fp.svh : Floating-point conversions for the reference model
// ============================================================================

// ---- Special values ----
function automatic real fp_inf(bit negative);
  return $bitstoreal({negative, 11'h7FF, 52'd0});
endfunction

// NaN from its bits, because Verilator folds x != x to false
function automatic bit fp_is_nan(real x);
  bit [63:0] bits;
  bits = $realtobits(x);
  return bits[62:52] == 11'h7FF && bits[51:0] != 0;
endfunction

function automatic bit fp_is_inf(real x);
  bit [63:0] bits;
  bits = $realtobits(x);
  return bits[62:52] == 11'h7FF && bits[51:0] == 0;
endfunction

// ---- Powers of two ----
function automatic real fp_pow2(int exponent);
  if (exponent > 1023) return fp_inf(1'b0);
  if (exponent >= -1022) return $bitstoreal({1'b0, 11'(exponent + 1023), 52'd0});
  if (exponent >= -1074) return $bitstoreal({12'd0, 52'd1 << (exponent + 1074)});
  return 0.0;
endfunction

// ---- Decoding ----
// Generic IEEE decode with an optional flush of subnormal inputs.
function automatic real fp_decode(bit [31:0] bits, int mant_bits, int exp_bits, bit flush);
  bit              sign;
  int unsigned     exponent;
  longint unsigned mantissa;
  int              bias;
  real             value;
  sign     = bits[mant_bits+exp_bits];
  exponent = (bits >> mant_bits) & ((32'd1 << exp_bits) - 1);
  mantissa = 64'(bits & ((32'd1 << mant_bits) - 1));
  bias     = (1 << (exp_bits - 1)) - 1;
  if (exponent == (1 << exp_bits) - 1) begin
    if (mantissa != 0) return $bitstoreal(64'h7FF8_0000_0000_0000);
    return fp_inf(sign);
  end
  if (exponent == 0) begin
    // Signed zero from its bits, because a simulator may fold -0.0 into 0.0
    if (flush || mantissa == 0) return $bitstoreal({sign, 63'd0});
    value = real'(mantissa) * fp_pow2(1 - bias - mant_bits);
  end else begin
    value = real'(mantissa + (64'd1 << mant_bits)) * fp_pow2(int'(exponent) - bias - mant_bits);
  end
  return sign ? -value : value;
endfunction

function automatic real bf16_to_real(bit [15:0] bits);
  return fp_decode({16'd0, bits}, 7, 8, 1'b1);
endfunction

function automatic real bf16_to_real_exact(bit [15:0] bits);
  return fp_decode({16'd0, bits}, 7, 8, 1'b0);
endfunction

function automatic real fp32_to_real(bit [31:0] bits);
  return fp_decode(bits, 23, 8, 1'b0);
endfunction

// ---- E4M3 elements ----
// Value of an FP8 E4M3 code, exact in a double. Codes 0x7F and 0xFF are NaN,
// and there is no infinity.
function automatic bit e4m3_is_nan(bit [7:0] code);
  return code[6:0] == 7'h7F;
endfunction

function automatic real e4m3_to_real(bit [7:0] code);
  real magnitude;
  if (e4m3_is_nan(code)) return $bitstoreal(64'h7FF8_0000_0000_0000);
  if (code[6:3] == 0) begin
    if (code[2:0] == 0) return $bitstoreal({code[7], 63'd0});
    magnitude = real'(code[2:0]) * fp_pow2(-9);
  end else begin
    magnitude = real'(8 + code[2:0]) * fp_pow2(int'(code[6:3]) - 10);
  end
  return code[7] ? -magnitude : magnitude;
endfunction

function automatic bit bf16_is_nan(bit [15:0] bits);
  return bits[14:7] == 8'hFF && bits[6:0] != 0;
endfunction

// ---- Encoding ----
// Rounds a double to the nearest format value, ties to even, with gradual
// underflow and overflow to infinity. One rounding from the double is
// correct for a quotient of two FP32 values, because 53 >= 2 x 24 + 2.
function automatic bit [31:0] fp_encode(real x, int mant_bits, int exp_bits);
  bit              [63:0] bits;
  bit                     sign;
  int                     exponent;
  int                     bias;
  int                     shift;
  longint unsigned        significand;
  longint unsigned        quotient;
  longint unsigned        remainder;
  longint unsigned        half;
  bit              [31:0] result;
  bits = $realtobits(x);
  sign = bits[63];
  bias = (1 << (exp_bits - 1)) - 1;
  if (bits[62:52] == 11'h7FF) begin
    result = ((32'd1 << exp_bits) - 1) << mant_bits;
    if (bits[51:0] != 0) result |= 32'd1 << (mant_bits - 1);
    return result | (32'(sign) << (mant_bits + exp_bits));
  end
  if (bits[62:52] == 0) return 32'(sign) << (mant_bits + exp_bits);
  exponent    = int'(bits[62:52]) - 1023;
  significand = {12'd1, bits[51:0]};

  // Shift so that one unit is the format's last place
  if (exponent >= 1 - bias) shift = 52 - mant_bits;
  else shift = 52 - mant_bits + (1 - bias - exponent);
  if (shift > 60) begin
    quotient  = 0;
    remainder = 1;
    half      = 2;
  end else begin
    quotient  = significand >> shift;
    remainder = significand & ((64'd1 << shift) - 1);
    half      = 64'd1 << (shift - 1);
  end
  if (remainder > half || (remainder == half && quotient[0])) quotient++;

  // Normal numbers keep the hidden bit inside the exponent field
  if (exponent >= 1 - bias) begin
    if (quotient >> (mant_bits + 1) != 0) begin
      quotient >>= 1;
      exponent++;
    end
    if (exponent > bias) begin
      return (((32'd1 << exp_bits) - 1) << mant_bits) | (32'(sign) << (mant_bits + exp_bits));
    end
    result = (32'(exponent + bias) << mant_bits) | (32'(quotient) & ((32'd1 << mant_bits) - 1));
  end else begin
    result = 32'(quotient);
  end
  return result | (32'(sign) << (mant_bits + exp_bits));
endfunction

function automatic bit [31:0] real_to_fp32(real x);
  return fp_encode(x, 23, 8);
endfunction

function automatic bit [15:0] real_to_bf16(real x);
  return 16'(fp_encode(x, 7, 8));
endfunction

// ---- Rounding to an integer, ties to even ----
function automatic real fp_rne_int(real x);
  real low;
  real fraction;
  low      = $floor(x);
  fraction = x - low;
  if (fraction > 0.5) return low + 1.0;
  if (fraction < 0.5) return low;
  if ($floor(low / 2.0) * 2.0 == low) return low;
  return low + 1.0;
endfunction

// ---- Hex text of a double, exact ----
function automatic string real_hex(real x);
  return $sformatf("%016h", $realtobits(x));
endfunction
