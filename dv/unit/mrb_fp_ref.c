#include <math.h>
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CANONICAL_NAN 0x7fc00000u

static float to_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t to_bits(float value) {
  uint32_t bits;
  if (isnan(value)) return CANONICAL_NAN;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint32_t mrb_ref_add(uint32_t a, uint32_t b) { return to_bits(to_float(a) + to_float(b)); }

uint32_t mrb_ref_mul(uint32_t a, uint32_t b) { return to_bits(to_float(a) * to_float(b)); }

uint32_t mrb_ref_max(uint32_t a, uint32_t b) {
  float x = to_float(a);
  float y = to_float(b);
  if (isnan(x) || isnan(y)) return CANONICAL_NAN;
  if (x == 0.0f && y == 0.0f) return (signbit(x) && signbit(y)) ? 0x80000000u : 0u;
  return to_bits(x > y ? x : y);
}

uint32_t mrb_ref_fp16_to_fp32(uint32_t h) {
  uint16_t half = (uint16_t)h;
  _Float16 value;
  memcpy(&value, &half, sizeof value);
  return to_bits((float)value);
}

uint32_t mrb_ref_fp32_to_fp16(uint32_t a) {
  float x = to_float(a);
  _Float16 value;
  uint16_t half;
  if (isnan(x)) return 0x7e00u;
  value = (_Float16)x;
  memcpy(&half, &value, sizeof half);
  return half;
}

/* nearest of the two bfloat16 neighbours, measured in double, ties to even */
uint32_t mrb_ref_fp32_to_bf16(uint32_t a) {
  float x = to_float(a);
  uint32_t low = a & 0xffff0000u;
  uint32_t high;
  double below;
  double above;
  double gap_below;
  double gap_above;
  if (isnan(x)) return 0x7fc0u;
  if ((a & 0xffffu) == 0) return a >> 16;
  high = low + 0x10000u;
  below = to_float(low);
  above = ((high & 0x7f800000u) == 0x7f800000u) ? ldexp(signbit(x) ? -1.0 : 1.0, 128)
                                                 : (double)to_float(high);
  gap_below = fabs((double)x - below);
  gap_above = fabs(above - (double)x);
  if (gap_below < gap_above) return low >> 16;
  if (gap_above < gap_below) return high >> 16;
  return ((low >> 16) & 1u) ? high >> 16 : low >> 16;
}

/* q * scale is exact in binary32, so only the bias addition rounds */
uint32_t mrb_ref_dequant(int32_t q, uint32_t scale, uint32_t bias) {
  uint16_t scale_half = (uint16_t)scale;
  uint16_t bias_half = (uint16_t)bias;
  _Float16 scale_value;
  _Float16 bias_value;
  memcpy(&scale_value, &scale_half, sizeof scale_value);
  memcpy(&bias_value, &bias_half, sizeof bias_value);
  return to_bits((float)q * (float)scale_value + (float)bias_value);
}

#ifdef __cplusplus
}
#endif
