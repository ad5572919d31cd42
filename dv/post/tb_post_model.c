#include <stdint.h>
#include <string.h>

#include "sq_fp.h"
#include "sq_model.h"

#define TBP_GROUPS 512
#define TBP_N 16

typedef struct {
  sq_model_group_t grp;
  uint32_t b[TBP_N][TBP_N][2];
  uint32_t scale[TBP_N];
  int filter_exp[TBP_N];
  int layers;
  int singular, retried, ref_floor;
} tbp_group_t;

static tbp_group_t groups[TBP_GROUPS];
static uint64_t rng_state = 0x2545f4914f6cdd1dull;

static uint32_t rnd(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

void tbp_seed(int seed)
{
  rng_state = 0x2545f4914f6cdd1dull ^ ((uint64_t)(uint32_t)seed << 20);
  if (rng_state == 0)
    rng_state = 1;
}

static int16_t sample(int attenuation)
{
  int32_t v = (int16_t)(rnd() & 0xffffu);
  return (int16_t)(v >> attenuation);
}

static int exponent_of(uint32_t x)
{
  return (int)((x >> 23) & 0xffu);
}

static int floor_half(int value)
{
  return value >= 0 ? value / 2 : -((-value + 1) / 2);
}

/* kind: 0 random channel, 1 all-zero channel, 2 two identical columns, 3 weak channel */
int tbp_make_group(int g, int kind, int mode, int antennas, int layers, uint32_t sigma2,
                   uint32_t pivot_thresh, uint32_t retry_load, uint32_t mmse_floor,
                   uint32_t ref_floor)
{
  sq_model_regs_t regs = {184320u, pivot_thresh, retry_load, mmse_floor, ref_floor};
  uint32_t h[64 * TBP_N], w[TBP_N * 64];
  uint32_t gram[TBP_N][TBP_N][2], loaded[2 * TBP_N * TBP_N], inverse[2 * TBP_N * TBP_N];
  uint32_t dmax, lambda0, lambda = 0, ref, thresh, s0 = sigma2;
  tbp_group_t *t = &groups[g % TBP_GROUPS];
  int n = layers, i, j, k, a, attempt, failed, attenuation;

  memset(t, 0, sizeof *t);
  memset(gram, 0, sizeof gram);
  memset(inverse, 0, sizeof inverse);
  t->layers = layers;
  attenuation = kind == 3 ? 10 : (int)(rnd() % 4);
  for (a = 0; a < antennas; a++)
    for (k = 0; k < n; k++) {
      int16_t re = kind == 1 ? 0 : sample(attenuation), im = kind == 1 ? 0 : sample(attenuation);
      if (kind == 2 && k == 1 && n > 1) {
        re = (int16_t)(h[a * n] & 0xffffu);
        im = (int16_t)(h[a * n] >> 16);
      }
      h[a * n + k] = (uint16_t)re | ((uint32_t)(uint16_t)im << 16);
    }
  if (sq_model_ul_filter(&regs, mode, antennas, layers, sigma2, h, w, &t->grp) != 0)
    return -1;

  /* the same loading and inversion, keeping the inverse that the unit reads */
  sigma2 = sq_flush(s0);
  for (i = 0; i < n; i++)
    for (j = i; j < n; j++) {
      int64_t acc_re = 0, acc_im = 0;
      for (a = 0; a < antennas; a++) {
        int64_t hir = (int16_t)(h[a * n + i] & 0xffffu), hii = (int16_t)(h[a * n + i] >> 16);
        int64_t hjr = (int16_t)(h[a * n + j] & 0xffffu), hji = (int16_t)(h[a * n + j] >> 16);
        acc_re += hir * hjr + hii * hji;
        acc_im += hir * hji - hii * hjr;
      }
      gram[i][j][0] = sq_fix2f(acc_re, 30);
      gram[i][j][1] = i == j ? 0 : sq_fix2f(acc_im, 30);
      gram[j][i][0] = gram[i][j][0];
      gram[j][i][1] = i == j ? 0 : gram[i][j][1] ^ 0x80000000u;
    }
  dmax = gram[0][0][0];
  for (i = 1; i < n; i++)
    if (sq_flt(dmax, gram[i][i][0]))
      dmax = gram[i][i][0];
  lambda0 = mode == 0 ? sigma2 : 0;
  failed = 1;
  for (attempt = 0; attempt < 2 && failed; attempt++) {
    lambda = attempt == 0 ? lambda0 : sq_fadd(lambda0, sq_fmul(retry_load, dmax));
    t->retried = attempt == 1;
    ref = 0;
    for (i = 0; i < n; i++)
      for (j = 0; j < n; j++) {
        loaded[2 * (i * n + j)] = gram[i][j][0];
        loaded[2 * (i * n + j) + 1] = gram[i][j][1];
        if (i == j) {
          loaded[2 * (i * n + j)] = sq_fadd(gram[i][i][0], lambda);
          ref = i == 0 ? loaded[0] : (sq_flt(ref, loaded[2 * (i * n + j)]) ? loaded[2 * (i * n + j)] : ref);
        }
      }
    thresh = sq_fmul(pivot_thresh, sq_fmul(ref, ref));
    if (sq_fle(ref, ref_floor)) {
      t->ref_floor = 1;
      t->singular = 1;
      break;
    }
    failed = sq_model_gj(n, loaded, thresh, inverse);
  }
  if (!t->singular && failed)
    t->singular = 1;
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      t->b[i][j][0] = t->singular ? 0 : inverse[2 * (i * n + j)];
      t->b[i][j][1] = t->singular ? 0 : inverse[2 * (i * n + j) + 1];
    }

  /* bias factor and filter exponent per layer */
  for (k = 0; k < n; k++) {
    uint32_t p[4] = {0, 0, 0, 0}, s, bkk, mu, t1, d = 0, v;
    int ge = 0;
    if (!t->singular) {
      for (j = 0; j < n; j++)
        p[j & 3] = sq_fadd(p[j & 3], sq_mag2((sq_cf_t){t->b[k][j][0], t->b[k][j][1]}));
      s = sq_fadd(sq_fadd(p[0], p[1]), sq_fadd(p[2], p[3]));
      bkk = t->b[k][k][0];
      mu = sq_fsub(0x3f800000u, sq_fmul(lambda, bkk));
      t1 = sq_fsub(bkk, sq_fmul(lambda, s));
      if (!(sq_is_nan(mu) || sq_fle(mu, mmse_floor)))
        d = sq_recip(mu);
      v = sq_fmul(sq_fmul(d, d), t1);
      if ((v >> 31) == 0 && exponent_of(v) != 0 && exponent_of(v) != 255)
        ge = -(floor_half(exponent_of(v) - 127) + 1);
    }
    t->scale[k] = d;
    t->filter_exp[k] = ge;
  }
  return 0;
}

uint32_t tbp_b(int g, int k, int j, int part) { return groups[g % TBP_GROUPS].b[k][j][part]; }
int tbp_singular(int g) { return groups[g % TBP_GROUPS].singular; }
int tbp_retried(int g) { return groups[g % TBP_GROUPS].retried; }
int tbp_ref_floor(int g) { return groups[g % TBP_GROUPS].ref_floor; }
uint32_t tbp_lambda(int g) { return groups[g % TBP_GROUPS].grp.lambda; }
uint32_t tbp_flags(int g) { return groups[g % TBP_GROUPS].grp.flags; }
uint32_t tbp_scale(int g, int k) { return groups[g % TBP_GROUPS].scale[k]; }
int tbp_filter_exp(int g, int k) { return groups[g % TBP_GROUPS].filter_exp[k]; }
int tbp_out_shift(int g, int k) { return groups[g % TBP_GROUPS].grp.out_shift[k]; }

uint32_t tbp_record_word(int g, uint32_t tag, int word)
{
  uint8_t record[128];
  tbp_group_t *t = &groups[g % TBP_GROUPS];
  sq_model_ul_record(&t->grp, t->layers, (uint32_t)g, tag, record);
  return (uint32_t)record[4 * word] | ((uint32_t)record[4 * word + 1] << 8) |
         ((uint32_t)record[4 * word + 2] << 16) | ((uint32_t)record[4 * word + 3] << 24);
}

int tbp_round(int64_t value, int shift) { return sq_round_sat16(value, shift); }
