#include <math.h>
#include <string.h>

#include "sq_model.h"
#include "sq_fp.h"

/* the operators rely on double arithmetic without excess precision */
#if defined(__FLT_EVAL_METHOD__) && __FLT_EVAL_METHOD__ != 0
#error "binary32 operators need FLT_EVAL_METHOD 0 (SSE2 on x86)"
#endif

static double to_double(uint32_t bits)
{
  float value;
  memcpy(&value, &bits, sizeof value);
  return (double)value;
}

static uint32_t to_bits(float value)
{
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint32_t sq_flush(uint32_t x)
{
  if ((x & 0x7f800000u) == 0)
    return x & 0x80000000u;
  return x;
}

int sq_is_nan(uint32_t x)
{
  return (x & 0x7f800000u) == 0x7f800000u && (x & 0x007fffffu) != 0;
}

/* The double result is exact for products and for tiny sums, so the tininess test on it is the
   test on the exact value. Double rounding of larger sums cannot differ from single rounding. */
static uint32_t round_result(double exact)
{
  if (isnan(exact))
    return SQ_QNAN;
  if (exact != 0.0 && fabs(exact) < 0x1p-126)
    return signbit(exact) ? 0x80000000u : 0;
  return to_bits((float)exact);
}

uint32_t sq_fadd(uint32_t a, uint32_t b)
{
  a = sq_flush(a);
  b = sq_flush(b);
  if (sq_is_nan(a) || sq_is_nan(b))
    return SQ_QNAN;
  return round_result(to_double(a) + to_double(b));
}

uint32_t sq_fsub(uint32_t a, uint32_t b)
{
  return sq_fadd(a, b ^ 0x80000000u);
}

uint32_t sq_fmul(uint32_t a, uint32_t b)
{
  a = sq_flush(a);
  b = sq_flush(b);
  if (sq_is_nan(a) || sq_is_nan(b))
    return SQ_QNAN;
  return round_result(to_double(a) * to_double(b));
}

uint32_t sq_fix2f(int64_t value, int frac_bits)
{
  return round_result(ldexp((double)value, -frac_bits));
}

int16_t sq_round_sat16(int64_t value, int shift)
{
  int64_t result;

  if (shift >= 48) {
    result = 0;
  } else if (shift > 0) {
    result = (value + ((int64_t)1 << (shift - 1))) >> shift;
  } else if (shift == 0) {
    result = value;
  } else {
    /* clamp before the left shift to keep it inside 64 bits; the clamped value still saturates */
    if (value > ((int64_t)1 << 40))
      value = (int64_t)1 << 40;
    if (value < -((int64_t)1 << 40))
      value = -((int64_t)1 << 40);
    result = -shift >= 20 ? (value > 0 ? 32767 : value < 0 ? -32768 : 0) : value * ((int64_t)1 << -shift);
  }

  if (result > 32767)
    return 32767;
  if (result < -32768)
    return -32768;
  return (int16_t)result;
}

int16_t sq_f2fix(uint32_t x, int shift)
{
  int exponent, position;
  int64_t mantissa;

  x = sq_flush(x);
  if (sq_is_nan(x) || (x & 0x7fffffffu) == 0)
    return 0;
  if ((x & 0x7fffffffu) == 0x7f800000u)
    return (x >> 31) ? -32768 : 32767;

  exponent = (int)((x >> 23) & 0xff);
  mantissa = (int64_t)((x & 0x007fffffu) | 0x00800000u);
  if (x >> 31)
    mantissa = -mantissa;

  position = exponent - 150 + shift;
  if (position >= 0)
    return sq_round_sat16(mantissa, position > 24 ? -24 : -position);
  return sq_round_sat16(mantissa, -position > 60 ? 60 : -position);
}

int sq_fle(uint32_t a, uint32_t b)
{
  a = sq_flush(a);
  b = sq_flush(b);
  if (sq_is_nan(a) || sq_is_nan(b))
    return 0;
  return to_double(a) <= to_double(b);
}

int sq_flt(uint32_t a, uint32_t b)
{
  a = sq_flush(a);
  b = sq_flush(b);
  if (sq_is_nan(a) || sq_is_nan(b))
    return 0;
  return to_double(a) < to_double(b);
}

uint8_t sq_recip_seed(unsigned index)
{
  uint32_t divisor = 257u + 2u * (index & 127u);
  return (uint8_t)((2u * 131072u + divisor) / (2u * divisor) - 256u);
}

/* entry = round_half_up(512 / sqrt(r)) - 256 with r = (129 + 2j) * 2^u / 128, found as the
   largest n with (2n - 1)^2 * r <= 4 * 512^2, all in integers */
uint8_t sq_rsqrt_seed(unsigned index)
{
  uint64_t u = (index >> 6) & 1u, j = index & 63u;
  uint64_t n = 0;

  while ((2 * (n + 1) - 1) * (2 * (n + 1) - 1) * (129 + 2 * j) * (1u << u) <= 4ull * 262144ull * 128ull)
    n++;
  if (n < 256)
    return 0;
  if (n > 511)
    return 255;
  return (uint8_t)(n - 256);
}

uint32_t sq_recip(uint32_t x)
{
  uint32_t sign, magnitude, exponent, estimate, error;
  int step;

  x = sq_flush(x);
  if (sq_is_nan(x))
    return SQ_QNAN;
  sign = x & 0x80000000u;
  magnitude = x & 0x7fffffffu;
  if (magnitude == 0)
    return sign | 0x7f800000u;
  if (magnitude == 0x7f800000u)
    return sign;

  exponent = magnitude >> 23;
  if (exponent >= 253)
    return sign;

  estimate = ((253u - exponent) << 23) | ((uint32_t)sq_recip_seed((magnitude >> 16) & 127u) << 15);
  for (step = 0; step < 2; step++) {
    error = sq_fsub(0x40000000u, sq_fmul(magnitude, estimate));
    estimate = sq_fmul(estimate, error);
  }
  return estimate ^ sign;
}

uint32_t sq_rsqrt(uint32_t x)
{
  int q, u, exponent;
  uint32_t index, estimate, t;
  int step;

  x = sq_flush(x);
  if (sq_is_nan(x))
    return SQ_QNAN;
  if ((x & 0x7fffffffu) == 0)
    return 0x7f800000u;
  if (x >> 31)
    return SQ_QNAN;
  if (x == 0x7f800000u)
    return 0;

  q = (int)(x >> 23) - 127;
  u = q & 1;
  index = ((uint32_t)u << 6) | ((x >> 17) & 63u);
  exponent = -((q - u) / 2) - 1;
  estimate = ((uint32_t)(exponent + 127) << 23) | ((uint32_t)sq_rsqrt_seed(index) << 15);

  for (step = 0; step < 2; step++) {
    t = sq_fmul(x, estimate);
    t = sq_fmul(t, estimate);
    t = sq_fmul(0x3f000000u, t);
    t = sq_fsub(0x3fc00000u, t);
    estimate = sq_fmul(estimate, t);
  }
  return estimate;
}

sq_cf_t sq_cmul(sq_cf_t a, sq_cf_t b)
{
  sq_cf_t result;
  result.re = sq_fsub(sq_fmul(a.re, b.re), sq_fmul(a.im, b.im));
  result.im = sq_fadd(sq_fmul(a.re, b.im), sq_fmul(a.im, b.re));
  return result;
}

sq_cf_t sq_cmsub(sq_cf_t c, sq_cf_t a, sq_cf_t b)
{
  sq_cf_t result;
  result.re = sq_fsub(c.re, sq_fsub(sq_fmul(a.re, b.re), sq_fmul(a.im, b.im)));
  result.im = sq_fsub(c.im, sq_fadd(sq_fmul(a.re, b.im), sq_fmul(a.im, b.re)));
  return result;
}

uint32_t sq_mag2(sq_cf_t a)
{
  return sq_fadd(sq_fmul(a.re, a.re), sq_fmul(a.im, a.im));
}

sq_cf_t sq_cscale(sq_cf_t a, uint32_t s)
{
  sq_cf_t result;
  result.re = sq_fmul(a.re, s);
  result.im = sq_fmul(a.im, s);
  return result;
}
