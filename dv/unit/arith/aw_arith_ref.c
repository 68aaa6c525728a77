// ============================================================================
// aw_arith_ref.c : double-precision reference for the FP library
// ============================================================================

#include <math.h>
#include <stdint.h>
#include <string.h>

// Built as C by the simulator and as C++ by Verilator
#ifdef __cplusplus
extern "C" {
#endif

#define QNAN32 0x7FC00000u
#define QNAN16 0x7FC0u
#define SIGN32 0x80000000u
#define INF32  0x7F800000u

// ---- Bit conversions --------------------------------------------------------
static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int exponent_of(uint32_t bits) { return (int)((bits >> 23) & 0xFFu); }

static int is_nan(uint32_t bits) { return exponent_of(bits) == 0xFF && (bits & 0x7FFFFFu) != 0; }

// Subnormal inputs read as zero of the same sign
static uint32_t flush_input(uint32_t bits) {
  return exponent_of(bits) == 0 ? (bits & SIGN32) : bits;
}

// Rounds an exactly held value to a significand of the given width, nearest
// even, with an unbounded exponent, then applies overflow and flush to zero.
static uint32_t round_to_fp32(double exact, int precision) {
  uint32_t sign = signbit(exact) ? SIGN32 : 0u;
  if (exact == 0.0) return sign;
  int exponent;
  double fraction = frexp(fabs(exact), &exponent);
  double rounded = ldexp(nearbyint(ldexp(fraction, precision)), exponent - precision);
  if (rounded >= 0x1p128) return sign | INF32;
  if (rounded < 0x1p-126) return sign;
  return sign | to_bits((float)rounded);
}

// ---- Exact operations -------------------------------------------------------
int aw_ref_add(int a_bits, int b_bits) {
  uint32_t a = flush_input((uint32_t)a_bits);
  uint32_t b = flush_input((uint32_t)b_bits);
  if (is_nan(a) || is_nan(b)) return (int)QNAN32;
  volatile float sum = to_float(a) + to_float(b);
  uint32_t bits = to_bits(sum);
  if (is_nan(bits)) return (int)QNAN32;
  // Sums under 2^-126 of normal operands are exact, so flushing after the
  // IEEE sum equals flushing after rounding.
  return (int)flush_input(bits);
}

static uint32_t multiply(uint32_t a, uint32_t b) {
  a = flush_input(a);
  b = flush_input(b);
  if (is_nan(a) || is_nan(b)) return QNAN32;
  double fa = to_float(a);
  double fb = to_float(b);
  uint32_t sign = (a ^ b) & SIGN32;
  if ((isinf(fa) && fb == 0.0) || (isinf(fb) && fa == 0.0)) return QNAN32;
  if (isinf(fa) || isinf(fb)) return sign | INF32;
  if (fa == 0.0 || fb == 0.0) return sign;
  // The 48-bit product is exact in double
  return round_to_fp32(fa * fb, 24);
}

int aw_ref_mul(int a_bits, int b_bits) { return (int)multiply((uint32_t)a_bits, (uint32_t)b_bits); }

int aw_ref_bf16_mul(int a_bits, int b_bits) {
  return (int)multiply(((uint32_t)a_bits & 0xFFFFu) << 16, ((uint32_t)b_bits & 0xFFFFu) << 16);
}

int aw_ref_to_bf16(int value_bits) {
  uint32_t value = flush_input((uint32_t)value_bits);
  if (is_nan(value)) return (int)QNAN16;
  float f = to_float(value);
  if (isinf(f)) return (int)(value >> 16);
  return (int)(round_to_fp32(f, 8) >> 16);
}

int aw_ref_max(int a_bits, int b_bits) {
  uint32_t a = flush_input((uint32_t)a_bits);
  uint32_t b = flush_input((uint32_t)b_bits);
  float fa = to_float(a);
  float fb = to_float(b);
  if (fa > fb) return (int)a;
  if (fb > fa) return (int)b;
  // Equal values: +0 wins over -0
  return (int)((a & SIGN32) ? b : a);
}

// ---- Approximated functions: exact values in double -------------------------
double aw_ref_exp2(int x_bits) {
  uint32_t x = flush_input((uint32_t)x_bits);
  if (is_nan(x)) return NAN;
  double value = to_float(x);
  if (value < -126.0) return 0.0;
  if (value >= 128.0) return INFINITY;
  return exp2(value);
}

double aw_ref_log2(int x_bits) {
  uint32_t x = flush_input((uint32_t)x_bits);
  if (is_nan(x)) return NAN;
  double value = to_float(x);
  if (value == 0.0) return -INFINITY;
  if (value < 0.0) return NAN;
  return log2(value);
}

double aw_ref_recip(int x_bits) {
  uint32_t x = flush_input((uint32_t)x_bits);
  if (is_nan(x)) return NAN;
  double value = to_float(x);
  double recip = 1.0 / value;
  if (fabs(recip) < 0x1p-126) return copysign(0.0, recip);
  return recip;
}

// ---- Checking helpers -------------------------------------------------------
int aw_ref_is_special(double value) { return isnan(value) || isinf(value) || value == 0.0; }

int aw_ref_special_bits(double value) {
  if (isnan(value)) return (int)QNAN32;
  return (int)to_bits((float)value);
}

static int is_normal_bits(uint32_t bits) {
  int exponent = exponent_of(bits);
  return exponent != 0 && exponent != 0xFF;
}

// A result that is not a normal number gets a huge error
double aw_ref_rel_error(int got_bits, double expect) {
  if (!is_normal_bits((uint32_t)got_bits)) return 1e300;
  return fabs((double)to_float((uint32_t)got_bits) - expect) / fabs(expect);
}

double aw_ref_abs_error(int got_bits, double expect) {
  uint32_t got = (uint32_t)got_bits;
  if (got == 0u || got == SIGN32) return fabs(expect);
  if (!is_normal_bits(got)) return 1e300;
  return fabs((double)to_float(got) - expect);
}

int aw_ref_from_real(double value) { return (int)to_bits((float)value); }

double aw_ref_to_real(int bits) { return to_float((uint32_t)bits); }

#ifdef __cplusplus
}
#endif
