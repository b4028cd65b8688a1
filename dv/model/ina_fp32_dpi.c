/* Host fp32 reference for the testbenches, called through DPI-C */

#include <fenv.h>
#include <float.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Build must keep strict IEEE single precision */
#if defined(__FAST_MATH__) || (defined(__FINITE_MATH_ONLY__) && __FINITE_MATH_ONLY__)
#error "the fp32 reference must be built without fast-math"
#endif
#if !defined(FLT_EVAL_METHOD) || FLT_EVAL_METHOD != 0
#error "the fp32 reference needs FLT_EVAL_METHOD 0 (SSE arithmetic, no excess precision)"
#endif

#ifdef __cplusplus
extern "C" {
#endif

uint32_t ina_dpi_fp32_add(uint32_t a, uint32_t b);
void ina_dpi_fp32_twosum(uint32_t a, uint32_t b, uint32_t *s, uint32_t *e);

#define INA_FP32_QNAN UINT32_C(0x7FC00000)
#define INA_FP32_NEG_ZERO UINT32_C(0x80000000)

static int ina_fp32_env_checked;

static float bits_to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t float_to_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* Every intermediate goes through a volatile so that the compiler can
   neither reassociate nor keep it in wider precision. */
static float add_rn(float a, float b) {
  volatile float sum = a + b;
  return sum;
}

static void env_fail(const char *what) {
  fprintf(stderr, "ina_fp32_dpi: fp32 reference failed: %s\n", what);
  fflush(stderr);
  abort();
}

static void twosum_raw(float a, float b, float *s, float *e) {
  volatile float sum = a + b;
  volatile float b_virtual = sum - a;
  volatile float a_virtual = sum - b_virtual;
  volatile float b_round = b - b_virtual;
  volatile float a_round = a - a_virtual;
  volatile float err = a_round + b_round;
  *s = sum;
  *e = err;
}

/* Known answers that break under flush-to-zero, denormals-are-zero,
   a directed rounding mode or a reassociated TwoSum */
static void env_check(void) {
  float s;
  float e;

  if (fegetround() != FE_TONEAREST) env_fail("rounding mode is not round-to-nearest-even");

  if (float_to_bits(add_rn(bits_to_float(0x00800001u), bits_to_float(0x80800000u))) != 0x00000001u)
    env_fail("subnormal result flushed to zero (FTZ set)");
  if (float_to_bits(add_rn(bits_to_float(0x00000001u), bits_to_float(0x00000001u))) != 0x00000002u)
    env_fail("subnormal operand read as zero (DAZ set)");
  if (float_to_bits(add_rn(bits_to_float(0x3F800000u), bits_to_float(0x33800000u))) != 0x3F800000u)
    env_fail("tie 1 + 2^-24 did not round to even");
  if (float_to_bits(add_rn(bits_to_float(0x3F800001u), bits_to_float(0x33800000u))) != 0x3F800002u)
    env_fail("tie (1 + 2^-23) + 2^-24 did not round to even");

  twosum_raw(bits_to_float(0x3F800000u), bits_to_float(0x30800000u), &s, &e);
  if (float_to_bits(s) != 0x3F800000u || float_to_bits(e) != 0x30800000u)
    env_fail("TwoSum error term lost (reassociation)");

  ina_fp32_env_checked = 1;
}

uint32_t ina_dpi_fp32_add(uint32_t a, uint32_t b) {
  float sum;

  if (!ina_fp32_env_checked) env_check();

  sum = add_rn(bits_to_float(a), bits_to_float(b));
  if (isnan(sum)) return INA_FP32_QNAN;
  return float_to_bits(sum);
}

void ina_dpi_fp32_twosum(uint32_t a, uint32_t b, uint32_t *s, uint32_t *e) {
  float sum;
  float err;

  if (!ina_fp32_env_checked) env_check();

  twosum_raw(bits_to_float(a), bits_to_float(b), &sum, &err);

  /* Near the top of the range s - a can round up to infinity (a tie at
     0x7F7FFFFF + 2^103), which spoils the error term. We redo the sum on
     halved operands, where halving is exact because both are large. */
  if (isfinite(sum) && !isfinite(err)) {
    volatile float half_a = bits_to_float(a) * 0.5f;
    volatile float half_b = bits_to_float(b) * 0.5f;
    float half_sum;
    float half_err;

    if (half_a * 2.0f != bits_to_float(a) || half_b * 2.0f != bits_to_float(b))
      env_fail("TwoSum overflow on operands that cannot be halved exactly");
    twosum_raw(half_a, half_b, &half_sum, &half_err);
    if (half_sum * 2.0f != sum || !isfinite(half_err))
      env_fail("TwoSum on halved operands disagrees");
    err = half_err * 2.0f;
  }

  /* The error is exact only while the sum is finite */
  if (isnan(sum)) {
    *s = INA_FP32_QNAN;
    *e = INA_FP32_NEG_ZERO;
  } else if (isinf(sum)) {
    *s = float_to_bits(sum);
    *e = INA_FP32_NEG_ZERO;
  } else {
    *s = float_to_bits(sum);
    *e = (err == 0.0f) ? INA_FP32_NEG_ZERO : float_to_bits(err);
  }
}

#ifdef __cplusplus
}
#endif
