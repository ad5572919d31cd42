#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "sq_fp.h"
#include "sq_model.h"

#define TBD_GROUPS 64
#define TBD_N 16
#define TBD_ANT 64

typedef struct {
  int layers, antennas, planes, mode;
  uint32_t h[TBD_ANT * TBD_N];
  int64_t acc[TBD_N][TBD_N][2];
  uint32_t dmax;
  int attempts;
  uint32_t lambda[2], thresh[2];
  int retried, singular, ref_floor;
  uint32_t b[TBD_N][TBD_N][2];
  int e0[TBD_N];
  uint32_t bq0[TBD_N][TBD_N];
  int word_exp[4][TBD_N];
  uint64_t energy[4][TBD_N];
  uint32_t bq1[TBD_N][TBD_N];
  uint32_t w[TBD_ANT * TBD_N];
  sq_model_dl_group_t grp;
} tbd_group_t;

static tbd_group_t groups[TBD_GROUPS];
static uint64_t rng_state = 0x9e3779b97f4a7c15ull;
static int64_t zacc[TBD_ANT][2];
static uint32_t zout[TBD_ANT];

static uint32_t rnd(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

void tbd_seed(int seed)
{
  rng_state = 0x9e3779b97f4a7c15ull ^ ((uint64_t)(uint32_t)seed << 24);
  if (rng_state == 0)
    rng_state = 1;
}

static int16_t sample(int attenuation)
{
  int32_t v = (int16_t)(rnd() & 0xffffu);
  return (int16_t)(v >> attenuation);
}

static int16_t part(uint32_t word, int imag) { return (int16_t)(imag ? word >> 16 : word & 0xffffu); }

static int exponent_of(uint32_t x) { return (int)((x >> 23) & 0xffu); }

static int row_exp(uint32_t (*row)[2], int n)
{
  int emax = 0, j, k;
  for (j = 0; j < n; j++)
    for (k = 0; k < 2; k++)
      if (exponent_of(row[j][k]) > emax)
        emax = exponent_of(row[j][k]);
  return emax == 0 ? 0 : 126 - emax;
}

static uint32_t pack16(int16_t re, int16_t im) { return (uint16_t)re | ((uint32_t)(uint16_t)im << 16); }

/* smallest n >= 0 with -2^n <= v < 2^n */
static int bits_of(int64_t v)
{
  int n = 0;
  while (v < -(INT64_C(1) << n) || v >= (INT64_C(1) << n))
    n++;
  return n;
}

static uint32_t pow2f(int k)
{
  if (k < -126)
    return 0;
  if (k > 127)
    return 0x7f800000u;
  return (uint32_t)(k + 127) << 23;
}

static int mismatch(int g, const char *what, long got, long want)
{
  fprintf(stderr, "tb_dl_group: group %d %s: %ld, model %ld\n", g, what, got, want);
  return -1;
}

/* kind: 0 random, 1 all-zero, 2 two identical columns, 3 weak channel, 4 last layer 72 dB down,
   5 two nearly identical columns, 6 weak channel whose inverse gets +inf in B[0][0].re, a NaN in
   B[1][0].re and -inf in B[2][0].im (the model then runs from that inverse). mode is 1 for ZF, 2 for RZF. Returns 0, or -1 when the chain
   worked out here differs from the reference model. */
int tbd_make(int g, int kind, int mode, int antennas, int layers, uint32_t rho, uint32_t pivot_thresh,
             uint32_t retry_load, uint32_t ref_floor)
{
  sq_model_regs_t regs = {184320u, pivot_thresh, retry_load, 0x35800000u, ref_floor};
  tbd_group_t *t = &groups[g % TBD_GROUPS];
  uint32_t gram[TBD_N][TBD_N][2], loaded[2 * TBD_N * TBD_N], inverse[2 * TBD_N * TBD_N];
  uint32_t lambda0, ref, floor_value, flags = 0, mask = 0;
  int n = layers, i, j, l, a, p, attempt, failed = 1, attenuation, plane_ant;

  memset(t, 0, sizeof *t);
  memset(inverse, 0, sizeof inverse);
  memset(gram, 0, sizeof gram);
  t->layers = n;
  t->antennas = antennas;
  plane_ant = antennas < 16 ? antennas : 16;
  t->planes = antennas / plane_ant;
  t->mode = mode;
  attenuation = kind == 3 || kind == 6 ? 10 : (int)(rnd() % 4);
  for (a = 0; a < antennas; a++)
    for (l = 0; l < n; l++) {
      int16_t re = kind == 1 ? 0 : sample(attenuation), im = kind == 1 ? 0 : sample(attenuation);
      if (kind == 4 && l == n - 1 && n > 1) {
        re = (int16_t)(re >> 12);
        im = (int16_t)(im >> 12);
      }
      if ((kind == 2 || kind == 5) && l == 1) {
        re = part(t->h[a * n], 0);
        im = part(t->h[a * n], 1);
        if (kind == 5 && a == 0)
          re = (int16_t)(re ^ 1);
      }
      t->h[a * n + l] = pack16(re, im);
    }
  if (sq_model_dl_filter(&regs, mode, antennas, layers, rho, t->h, t->w, &t->grp) != 0)
    return mismatch(g, "model arguments", 0, 0);

  /* gram, loading and inversion with the retry */
  for (i = 0; i < n; i++)
    for (j = i; j < n; j++) {
      int64_t acc_re = 0, acc_im = 0;
      for (a = 0; a < antennas; a++) {
        int64_t hir = part(t->h[a * n + i], 0), hii = part(t->h[a * n + i], 1);
        int64_t hjr = part(t->h[a * n + j], 0), hji = part(t->h[a * n + j], 1);
        acc_re += hir * hjr + hii * hji;
        acc_im += hir * hji - hii * hjr;
      }
      t->acc[i][j][0] = acc_re;
      t->acc[i][j][1] = acc_im;
      gram[i][j][0] = sq_fix2f(acc_re, 30);
      gram[i][j][1] = i == j ? 0 : sq_fix2f(acc_im, 30);
      gram[j][i][0] = gram[i][j][0];
      gram[j][i][1] = i == j ? 0 : gram[i][j][1] ^ 0x80000000u;
    }
  t->dmax = gram[0][0][0];
  for (i = 1; i < n; i++)
    if (sq_flt(t->dmax, gram[i][i][0]))
      t->dmax = gram[i][i][0];
  lambda0 = mode == 1 ? 0 : sq_flush(rho);
  for (attempt = 0; attempt < 2 && failed; attempt++) {
    uint32_t lambda = attempt == 0 ? lambda0 : sq_fadd(lambda0, sq_fmul(retry_load, t->dmax));
    t->attempts = attempt + 1;
    t->retried = attempt == 1;
    t->lambda[attempt] = lambda;
    ref = 0;
    for (i = 0; i < n; i++)
      for (j = 0; j < n; j++) {
        loaded[2 * (i * n + j)] = gram[i][j][0];
        loaded[2 * (i * n + j) + 1] = gram[i][j][1];
        if (i == j) {
          loaded[2 * (i * n + j)] = sq_fadd(gram[i][i][0], lambda);
          if (i == 0 || sq_flt(ref, loaded[2 * (i * n + j)]))
            ref = loaded[2 * (i * n + j)];
        }
      }
    t->thresh[attempt] = sq_fmul(pivot_thresh, sq_fmul(ref, ref));
    if (sq_fle(ref, ref_floor)) {
      t->ref_floor = 1;
      t->singular = 1;
      break;
    }
    failed = sq_model_gj(n, loaded, t->thresh[attempt], inverse);
  }
  if (!t->singular && failed)
    t->singular = 1;
  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      t->b[i][j][0] = t->singular ? 0 : inverse[2 * (i * n + j)];
      t->b[i][j][1] = t->singular ? 0 : inverse[2 * (i * n + j) + 1];
    }
  if (kind == 6 && !t->singular) {
    t->b[0][0][0] = 0x7f800000u;
    if (n > 1)
      t->b[1][0][0] = 0x7fc00000u;
    if (n > 2)
      t->b[2][0][1] = 0xff800000u;
    for (i = 0; i < n; i++)
      for (j = 0; j < n; j++) {
        inverse[2 * (i * n + j)] = t->b[i][j][0];
        inverse[2 * (i * n + j) + 1] = t->b[i][j][1];
      }
    if (sq_model_dl_chain(antennas, n, t->h, inverse, 0, t->dmax, t->w, &t->grp) != 0)
      return mismatch(g, "model arguments", 0, 0);
  }

  /* norm coefficients, drain words and column energy */
  floor_value = sq_fmul(t->dmax, pow2f(42));
  for (j = 0; j < n; j++) {
    uint32_t en = 0, c = 0;
    int e0 = row_exp(t->b[j], n);
    /* the coefficients take the exponent as it is, the 8-bit field stops at -128 */
    t->e0[j] = e0 < -128 ? -128 : e0;
    for (l = 0; l < n; l++)
      t->bq0[j][l] = pack16(sq_f2fix(t->b[j][l][0], e0 + 15), sq_f2fix(t->b[j][l][1], e0 + 15));
    for (p = 0; p < t->planes; p++) {
      int64_t v[16][2];
      int m = 0, x;
      uint64_t energy = 0;
      for (a = 0; a < plane_ant; a++) {
        int64_t re = 0, im = 0;
        for (l = 0; l < n; l++) {
          int64_t hr = part(t->h[(p * plane_ant + a) * n + l], 0), hi = part(t->h[(p * plane_ant + a) * n + l], 1);
          int64_t br = part(t->bq0[j][l], 0), bi = part(t->bq0[j][l], 1);
          re += hr * br + hi * bi;
          im += hi * br - hr * bi;
        }
        v[a][0] = re;
        v[a][1] = im;
        if (bits_of(re) > m)
          m = bits_of(re);
        if (bits_of(im) > m)
          m = bits_of(im);
      }
      x = m > 15 ? m - 15 : 0;
      for (a = 0; a < plane_ant; a++) {
        int64_t ur = sq_round_sat16(v[a][0], x), ui = sq_round_sat16(v[a][1], x);
        energy += (uint64_t)(ur * ur + ui * ui);
      }
      t->word_exp[p][j] = x;
      t->energy[p][j] = energy;
      if (x != t->grp.word_exp[p][j])
        return mismatch(g, "word exponent", x, t->grp.word_exp[p][j]);
      en = sq_fadd(en, sq_fix2f((int64_t)energy, -2 * x));
    }
    if (t->e0[j] != t->grp.norm_exp[j])
      return mismatch(g, "norm exponent", t->e0[j], t->grp.norm_exp[j]);
    if (en != t->grp.energy[j])
      return mismatch(g, "column energy", (long)en, (long)t->grp.energy[j]);
    if (!t->singular) {
      int floored = sq_fle(en, floor_value);
      if (!floored) {
        c = sq_fmul(sq_rsqrt(en), pow2f(30 + t->e0[j]));
        floored = exponent_of(c) == 0 || (c & 0x7fffffffu) == 0x7f800000u;
      }
      if (floored) {
        c = 0;
        mask |= 1u << j;
        flags |= SQ_FLAG_LAYER_FLOOR;
      }
    }
    if (c != t->grp.scale[j])
      return mismatch(g, "column scale", (long)c, (long)t->grp.scale[j]);
  }
  flags |= (t->retried ? SQ_FLAG_RETRIED : 0) | (t->singular ? SQ_FLAG_SINGULAR : 0) |
           (t->ref_floor ? SQ_FLAG_REF_FLOOR : 0);
  if (flags != t->grp.flags)
    return mismatch(g, "flags", (long)flags, (long)t->grp.flags);
  if (mask != t->grp.floor_mask)
    return mismatch(g, "floor mask", (long)mask, (long)t->grp.floor_mask);
  if (t->lambda[t->attempts - 1] != t->grp.lambda)
    return mismatch(g, "lambda", (long)t->lambda[t->attempts - 1], (long)t->grp.lambda);

  /* write coefficients, and the precoder they give */
  for (j = 0; j < n; j++) {
    uint32_t scaled[TBD_N][2];
    int e1, sh;
    for (l = 0; l < n; l++) {
      scaled[l][0] = sq_fmul(t->b[j][l][0], t->grp.scale[j]);
      scaled[l][1] = sq_fmul(t->b[j][l][1], t->grp.scale[j]);
    }
    e1 = row_exp(scaled, n);
    for (l = 0; l < n; l++)
      t->bq1[j][l] = pack16(sq_f2fix(scaled[l][0], e1 + 15), sq_f2fix(scaled[l][1], e1 + 15));
    sh = 15 + e1;
    sh = sh < -16 ? -16 : sh > 63 ? 63 : sh;
    if (sh != t->grp.filter_shift[j])
      return mismatch(g, "filter shift", sh, t->grp.filter_shift[j]);
    for (a = 0; a < antennas; a++) {
      int64_t re = 0, im = 0;
      for (l = 0; l < n; l++) {
        int64_t hr = part(t->h[a * n + l], 0), hi = part(t->h[a * n + l], 1);
        int64_t br = part(t->bq1[j][l], 0), bi = part(t->bq1[j][l], 1);
        re += hr * br + hi * bi;
        im += hi * br - hr * bi;
      }
      if (pack16(sq_round_sat16(re, sh), sq_round_sat16(im, sh)) != t->w[a * n + j])
        return mismatch(g, "precoder word", (long)pack16(sq_round_sat16(re, sh), sq_round_sat16(im, sh)),
                        (long)t->w[a * n + j]);
    }
  }
  return 0;
}

static tbd_group_t *grp_of(int g) { return &groups[g % TBD_GROUPS]; }

long long tbd_acc(int g, int i, int j, int imag) { return grp_of(g)->acc[i][j][imag]; }
int tbd_attempts(int g) { return grp_of(g)->attempts; }
uint32_t tbd_lambda(int g, int attempt) { return grp_of(g)->lambda[attempt]; }
uint32_t tbd_thresh(int g, int attempt) { return grp_of(g)->thresh[attempt]; }
uint32_t tbd_dmax(int g) { return grp_of(g)->dmax; }
int tbd_retried(int g) { return grp_of(g)->retried; }
int tbd_singular(int g) { return grp_of(g)->singular; }
int tbd_ref_floor(int g) { return grp_of(g)->ref_floor; }
uint32_t tbd_b(int g, int j, int l, int imag) { return grp_of(g)->b[j][l][imag]; }
int tbd_e0(int g, int j) { return grp_of(g)->e0[j]; }
uint32_t tbd_bq0(int g, int j, int l) { return grp_of(g)->bq0[j][l]; }
int tbd_word_exp(int g, int p, int j) { return grp_of(g)->word_exp[p][j]; }
long long tbd_energy(int g, int p, int j) { return (long long)grp_of(g)->energy[p][j]; }
uint32_t tbd_scale(int g, int j) { return grp_of(g)->grp.scale[j]; }
int tbd_shift(int g, int j) { return grp_of(g)->grp.filter_shift[j]; }
uint32_t tbd_bq1(int g, int j, int l) { return grp_of(g)->bq1[j][l]; }
uint32_t tbd_flags(int g) { return grp_of(g)->grp.flags; }
uint32_t tbd_floor_mask(int g) { return grp_of(g)->grp.floor_mask; }

uint32_t tbd_record_word(int g, uint32_t tag, int word)
{
  uint8_t record[128];
  tbd_group_t *t = grp_of(g);
  sq_model_dl_record(&t->grp, t->layers, (uint32_t)g, tag, record);
  return (uint32_t)record[4 * word] | ((uint32_t)record[4 * word + 1] << 8) |
         ((uint32_t)record[4 * word + 2] << 16) | ((uint32_t)record[4 * word + 3] << 24);
}

/* precoding of element e of group g with symbols drawn from (g, e); returns -1 when the exact sums
   rounded here differ from the model */
int tbd_precode(int g, int e)
{
  tbd_group_t *t = grp_of(g);
  uint32_t s[TBD_N];
  uint64_t mix = 0x2545f4914f6cdd1dull ^ ((uint64_t)(uint32_t)g << 32) ^ (uint32_t)e;
  int a, j, n = t->layers;
  for (j = 0; j < n; j++) {
    mix ^= mix << 13;
    mix ^= mix >> 7;
    mix ^= mix << 17;
    s[j] = (uint32_t)(mix >> 11);
    /* symbols a few bits below full scale, with an occasional full-scale one to saturate z */
    if ((mix >> 60) != 0)
      s[j] = pack16((int16_t)(part(s[j], 0) >> 3), (int16_t)(part(s[j], 1) >> 3));
  }
  sq_model_dl_precode(t->antennas, n, t->w, s, zout);
  for (a = 0; a < t->antennas; a++) {
    int64_t re = 0, im = 0;
    for (j = 0; j < n; j++) {
      int64_t wr = part(t->w[a * n + j], 0), wi = part(t->w[a * n + j], 1);
      int64_t sr = part(s[j], 0), si = part(s[j], 1);
      re += wr * sr - wi * si;
      im += wr * si + wi * sr;
    }
    zacc[a][0] = re;
    zacc[a][1] = im;
    if (pack16(sq_round_sat16(re, 15), sq_round_sat16(im, 15)) != zout[a])
      return mismatch(g, "precoded sample", (long)pack16(sq_round_sat16(re, 15), sq_round_sat16(im, 15)),
                      (long)zout[a]);
  }
  return 0;
}

long long tbd_zacc(int a, int imag) { return zacc[a][imag]; }
uint32_t tbd_z(int a) { return zout[a]; }

/* Replaces the norm words of layer j so that en_j sits on the 2^42 * dmax floor (variant 0), one
   unit in the last place above it (1) or at three quarters of it (2), and works out the column
   scale, flags, mask and filter shift again by the numerics rules. Returns -1 for a singular group
   or a floor outside the reach of one drain word. */
int tbd_force_energy(int g, int j, int variant)
{
  tbd_group_t *t = grp_of(g);
  uint32_t floor_value = sq_fmul(t->dmax, pow2f(42)), en, c = 0, scaled[TBD_N][2];
  uint64_t mant = (floor_value & 0x7fffffu) | 0x800000u;
  int q = exponent_of(floor_value) - 150, x, k, p, l, e1, sh, n = t->layers, floored;

  if (t->singular || exponent_of(floor_value) == 0)
    return -1;
  x = (q - 9) / 2;
  if (x < 0)
    x = 0;
  k = q - 2 * x;
  if (k < 2 || k > 11)
    return -1;
  if (variant == 1)
    mant++;
  if (variant == 2)
    mant *= 3;
  if ((variant == 2 ? mant << (k - 2) : mant << k) >> 36 != 0)
    return -1;
  t->energy[0][j] = variant == 2 ? mant << (k - 2) : mant << k;
  t->word_exp[0][j] = x;
  for (p = 1; p < t->planes; p++) {
    t->energy[p][j] = 0;
    t->word_exp[p][j] = 0;
  }
  en = 0;
  for (p = 0; p < t->planes; p++)
    en = sq_fadd(en, sq_fix2f((int64_t)t->energy[p][j], -2 * t->word_exp[p][j]));
  t->grp.energy[j] = en;
  floored = sq_fle(en, floor_value);
  if (!floored) {
    c = sq_fmul(sq_rsqrt(en), pow2f(30 + t->e0[j]));
    floored = exponent_of(c) == 0 || (c & 0x7fffffffu) == 0x7f800000u;
  }
  if (floored)
    c = 0;
  t->grp.scale[j] = c;
  t->grp.floor_mask = (t->grp.floor_mask & ~(1u << j)) | ((uint32_t)floored << j);
  t->grp.flags = (t->grp.flags & ~SQ_FLAG_LAYER_FLOOR) | (t->grp.floor_mask ? SQ_FLAG_LAYER_FLOOR : 0);
  for (l = 0; l < n; l++) {
    scaled[l][0] = sq_fmul(t->b[j][l][0], c);
    scaled[l][1] = sq_fmul(t->b[j][l][1], c);
  }
  e1 = row_exp(scaled, n);
  for (l = 0; l < n; l++)
    t->bq1[j][l] = pack16(sq_f2fix(scaled[l][0], e1 + 15), sq_f2fix(scaled[l][1], e1 + 15));
  sh = 15 + e1;
  t->grp.filter_shift[j] = (int8_t)(sh < -16 ? -16 : sh > 63 ? 63 : sh);
  return floored;
}
