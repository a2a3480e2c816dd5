#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

static float as_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t as_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

/* Host IEEE single add, round to nearest even, subnormals kept. */
uint32_t tb_fadd(uint32_t a, uint32_t b) {
  volatile float sum = as_float(a) + as_float(b);
  return as_bits(sum);
}

/* FP16 bits to the equal single value. */
uint32_t tb_half_to_single(uint32_t h) {
  uint32_t exponent = (h >> 10) & 0x1f;
  uint32_t fraction = h & 0x3ff;
  float value;
  if (exponent == 0x1f) {
    value = fraction ? NAN : INFINITY;
  } else if (exponent == 0) {
    value = ldexpf((float)fraction, -24);
  } else {
    value = ldexpf((float)(fraction | 0x400), (int)exponent - 25);
  }
  return as_bits((h & 0x8000) ? -value : value);
}

/* Exact-mode conversion: nearest integer to x * 2^scale, ties to even,
   saturated to 26-bit signed. A NaN converts to zero and saturates. */
int32_t tb_exact(uint32_t x, int32_t scale, int32_t *sat) {
  const double limit_hi = 33554431.0;
  const double limit_lo = -33554432.0;
  double value = ldexp((double)as_float(x), scale);
  double rounded = nearbyint(value);
  *sat = 0;
  if (isnan(value)) {
    *sat = 1;
    return 0;
  }
  if (rounded > limit_hi) {
    *sat = 1;
    return (int32_t)limit_hi;
  }
  if (rounded < limit_lo) {
    *sat = 1;
    return (int32_t)limit_lo;
  }
  return (int32_t)rounded;
}

#ifdef __cplusplus
}
#endif
