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

uint32_t mrb_ref_div(uint32_t a, uint32_t b) { return to_bits(to_float(a) / to_float(b)); }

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

uint32_t mrb_ref_sqrt(uint32_t a) { return to_bits(sqrtf(to_float(a))); }

/* random number of element i of a row for BF16 stochastic rounding */
uint32_t mrb_ref_optim_random(uint32_t seed, uint32_t row, uint32_t i) {
  uint32_t h = seed ^ (row * 0x9e3779b9u) ^ (i * 0x85ebca6bu);
  if (h == 0) h = 1;
  for (int step = 0; step < 16; step++) h = (h >> 1) ^ ((h & 1u) ? 0x80200003u : 0u);
  return h & 0xffffu;
}

uint32_t mrb_ref_round_bf16_stochastic(uint32_t x, uint32_t r) {
  if (isnan(to_float(x))) return 0x7fc0u;
  return ((x >> 31) << 15) | ((((x & 0x7fffffffu) + r) >> 16) & 0x7fffu);
}

/* one optimizer row update: the row's data bytes and the state word in, new ones out */
void mrb_ref_optim_row(int adagrad, int fmt, int dim, uint32_t lr, uint32_t eps, uint32_t seed,
                       uint32_t row, uint32_t state, const uint32_t *grad,
                       const uint8_t *row_in, uint8_t *row_out, uint32_t *state_out) {
  uint32_t f = lr;
  *state_out = state;
  if (adagrad) {
    uint32_t sum = 0;
    int blocks = (dim + 15) / 16;
    for (int k = 0; k < blocks; k++) {
      uint32_t level[16];
      for (int j = 0; j < 16; j++) {
        int i = 16 * k + j;
        level[j] = i < dim ? mrb_ref_mul(grad[i], grad[i]) : 0u;
      }
      for (int width = 8; width >= 1; width /= 2) {
        for (int j = 0; j < width; j++) level[j] = mrb_ref_add(level[2 * j], level[2 * j + 1]);
      }
      sum = k == 0 ? level[0] : mrb_ref_add(sum, level[0]);
    }
    uint32_t recip = to_bits(1.0f / (float)dim);
    uint32_t mean = mrb_ref_mul(sum, recip);
    uint32_t next = mrb_ref_add(state, mean);
    uint32_t root = mrb_ref_sqrt(next);
    uint32_t denom = mrb_ref_add(root, eps);
    f = mrb_ref_div(lr, denom);
    *state_out = next;
  }
  for (int i = 0; i < dim; i++) {
    uint32_t w;
    uint32_t u = mrb_ref_mul(f, grad[i]);
    uint32_t result;
    if (fmt == 0) {
      memcpy(&w, row_in + 4 * i, 4);
    } else {
      uint16_t half;
      memcpy(&half, row_in + 2 * i, 2);
      w = fmt == 1 ? (uint32_t)half << 16 : mrb_ref_fp16_to_fp32(half);
    }
    result = to_bits(to_float(w) - to_float(u));
    if (fmt == 0) {
      memcpy(row_out + 4 * i, &result, 4);
    } else {
      uint16_t half = fmt == 1 ? (uint16_t)mrb_ref_round_bf16_stochastic(
                                     result, mrb_ref_optim_random(seed, row, (uint32_t)i))
                               : (uint16_t)mrb_ref_fp32_to_fp16(result);
      memcpy(row_out + 2 * i, &half, 2);
    }
  }
}

#ifdef __cplusplus
}
#endif
