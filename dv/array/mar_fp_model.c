#include <fenv.h>
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <string.h>
#if defined(__x86_64__) || defined(__i386__)
#include <xmmintrin.h>
#endif

#define QUIET_NAN 0x7fc00000u

#ifdef __cplusplus
extern "C" {
#endif

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  if (isnan(value)) return QUIET_NAN;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

// 0 when float arithmetic here is IEEE binary32 with round to nearest even and with
// subnormals neither flushed nor treated as zero
int mar_fp_env_check(void) {
  volatile float tiny = to_float(0x00000001u);
  volatile float least_normal = to_float(0x00800000u);
  volatile float half = 0.5f;
  if (fegetround() != FE_TONEAREST) return 1;
#if !defined(FLT_EVAL_METHOD) || FLT_EVAL_METHOD != 0
  return 2;
#endif
#if defined(__x86_64__) || defined(__i386__)
  if (_mm_getcsr() & 0x8040u) return 3;
#endif
  if (to_bits(tiny * 2.0f) != 0x00000002u) return 4;
  if (to_bits(least_normal * half) != 0x00400000u) return 5;
  return 0;
}

int mar_fp32_add_ref(int x, int y) {
  volatile float a = to_float((uint32_t)x);
  volatile float b = to_float((uint32_t)y);
  volatile float sum = a + b;
  return (int)to_bits(sum);
}

// E4M3: bias 7, 3 fraction bits, 0x7f and 0xff NaN, no infinity.
// E5M2: bias 15, 2 fraction bits, exponent 31 infinity or NaN.
// Exponent zero encodes fraction x 2^(1 - bias - fraction bits).
int mar_fp8_value(int byte, int e5m2) {
  int exp_bits = e5m2 ? 5 : 4;
  int frac_bits = e5m2 ? 2 : 3;
  int bias = e5m2 ? 15 : 7;
  int sign = (byte >> 7) & 1;
  int exponent = (byte >> frac_bits) & ((1 << exp_bits) - 1);
  int fraction = byte & ((1 << frac_bits) - 1);
  int exp_max = (1 << exp_bits) - 1;
  float value;

  if (e5m2 && exponent == exp_max) {
    value = fraction == 0 ? INFINITY : NAN;
  } else if (!e5m2 && exponent == exp_max && fraction == (1 << frac_bits) - 1) {
    value = NAN;
  } else if (exponent == 0) {
    value = ldexpf((float)fraction, 1 - bias - frac_bits);
  } else {
    value = ldexpf((float)((1 << frac_bits) + fraction), exponent - bias - frac_bits);
  }
  if (sign) value = -value;
  return (int)to_bits(value);
}

// products of two FP8 values are exact in binary32
int mar_fp8_product(int a_byte, int a_e5m2, int b_byte, int b_e5m2) {
  volatile float a = to_float((uint32_t)mar_fp8_value(a_byte, a_e5m2));
  volatile float b = to_float((uint32_t)mar_fp8_value(b_byte, b_e5m2));
  volatile float product = a * b;
  return (int)to_bits(product);
}

#ifdef __cplusplus
}
#endif
