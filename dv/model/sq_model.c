#include <string.h>

#include "sq_model.h"
#include "sq_fp.h"
#include "sq_model_dl.h"

#define MAX_ANT 64
#define MAX_LAYERS 16
#define MAX_UL_LAYERS 8

typedef struct {
  int dir, mode, antennas, layers, group_size, symbols, slot;
  int first, last;
  uint32_t ctrl, range, noise, tag;
  uint64_t h, in, out, rec;
  uint32_t ant_sym_stride, ant_plane_stride, lay_sym_stride;
} descriptor_t;

/* admission state, the only state kept between jobs */
static int slot_valid;
static uint32_t slot_number;
static uint64_t slot_array_sum, slot_inv_sum;
static uint32_t retry_max = SQ_MODEL_RETRY_MAX_RESET;

void sq_model_reset(void)
{
  slot_valid = 0;
  slot_number = 0;
  slot_array_sum = 0;
  slot_inv_sum = 0;
  retry_max = SQ_MODEL_RETRY_MAX_RESET;
}

void sq_model_set_retry_max(uint32_t value)
{
  retry_max = value & SQ_MODEL_RETRY_MAX_MASK;
}

static uint32_t read32(const sq_model_mem_t *mem, uint64_t addr)
{
  uint32_t value = 0;
  int i;
  for (i = 3; i >= 0; i--)
    value = (value << 8) | mem->read8(mem->ctx, addr + (uint64_t)i);
  return value;
}

static uint64_t read64(const sq_model_mem_t *mem, uint64_t addr)
{
  return (uint64_t)read32(mem, addr) | ((uint64_t)read32(mem, addr + 4) << 32);
}

static void write32(const sq_model_mem_t *mem, uint64_t addr, uint32_t value)
{
  int i;
  for (i = 0; i < 4; i++)
    mem->write8(mem->ctx, addr + (uint64_t)i, (uint8_t)(value >> (8 * i)));
}

static void put32(uint8_t *bytes, uint32_t value)
{
  bytes[0] = (uint8_t)value;
  bytes[1] = (uint8_t)(value >> 8);
  bytes[2] = (uint8_t)(value >> 16);
  bytes[3] = (uint8_t)(value >> 24);
}

static int16_t re16(uint32_t word)
{
  return (int16_t)(word & 0xffffu);
}

static int16_t im16(uint32_t word)
{
  return (int16_t)(word >> 16);
}

static uint32_t pack16(int16_t re, int16_t im)
{
  return (uint32_t)(uint16_t)re | ((uint32_t)(uint16_t)im << 16);
}

static uint64_t ceil_div(uint64_t a, uint64_t b)
{
  return (a + b - 1) / b;
}

/* admission cost */

static int array_dim = 16;

void sq_model_set_array_dim(int dim)
{
  array_dim = dim;
}

static uint64_t max_u64(uint64_t a, uint64_t b)
{
  return a > b ? a : b;
}

static uint64_t min_u64(uint64_t a, uint64_t b)
{
  return a < b ? a : b;
}

/* Gram, filter and gate cycles of one uplink group, as the array's pass lengths bound them, and
   the Gram term alone */
static uint64_t ul_fixed_cycles(uint64_t n, uint64_t l, uint64_t *gram)
{
  uint64_t q = (uint64_t)array_dim / 2, ants = min_u64(n, 16), planes = n / ants;
  uint64_t row_tiles = l > q ? ceil_div(l, q) : 1;
  uint64_t gram_folds = l > q ? row_tiles : 1;
  uint64_t flt_folds = n > 8 && 16 > 4 * q ? row_tiles * 16 / (4 * q) : row_tiles;
  uint64_t reduce = l > q ? ants : ants / 4;
  uint64_t words = n == 8 ? (l + 1) / 2 : l;
  uint64_t window = max_u64(max_u64(l, 4), reduce + (words > 4 ? words - 4 : 0));
  uint64_t layer_tiles = l <= q ? 1 : l <= 2 * q ? 2 : 4;
  uint64_t det_beats = (uint64_t)array_dim / layer_tiles;
  uint64_t drain_left = min_u64(l, q) - 1;
  uint64_t flt_window = (planes - 1) * min_u64(flt_folds * l, 16);
  uint64_t cycles;

  *gram = 0;
  if (l == 0)
    return 0;
  if (det_beats + ants > 17 && det_beats + ants - 17 > drain_left)
    drain_left = det_beats + ants - 17;
  cycles = gram_folds * planes * window;
  if (drain_left + 1 > planes * window)
    cycles += drain_left + 1 - planes * window;
  *gram = cycles;
  cycles += flt_folds * planes * l;
  if (drain_left + 1 > l)
    cycles += drain_left + 1 - l;
  if (flt_window < 27)
    cycles += 2 * (27 - flt_window);
  return cycles;
}

/* downlink Gram pass at D = 4; for L <= 8 it is the uplink Gram */
static uint64_t dl_folded_gram(uint64_t n, uint64_t l)
{
  uint64_t ants = min_u64(n, 16), planes = n / ants;
  uint64_t gram_folds = l > 2 ? ceil_div(l, 2) : 1;
  uint64_t reduce = l > 2 ? ants : ants / 4;
  uint64_t words = n == 8 ? ceil_div(l, 2) : l;
  uint64_t window = max_u64(max_u64(l, 4), reduce + (words > 4 ? words - 4 : 0));

  return l <= 8 ? gram_folds * planes * window : 32 * ceil_div(l, 2) * planes;
}

/* downlink group at D = 4, where every pass is folded */
static uint64_t dl_folded_cycles(uint64_t n, uint64_t l, uint64_t elements)
{
  uint64_t planes = n / min_u64(n, 16), tiles = ceil_div(l, 2);
  uint64_t halves = n >= 16 ? 2 : 1, window = n >= 16 ? 4 : 8;
  uint64_t filter = 2 * (halves * tiles * l * planes + 1);
  uint64_t precode = ceil_div(elements, window) * planes * max_u64(4 * l, 16);

  return dl_folded_gram(n, l) + filter + precode + 20;
}

int sq_model_dl_group_cost(int antennas, int layers, int elements, int last_group)
{
  (void)last_group;
  if (antennas < 8 || layers < 1 || elements < 1)
    return 0;
  if (array_dim != 16)
    return (int)dl_folded_cycles((uint64_t)antennas, (uint64_t)layers, (uint64_t)elements);
  return (int)sq_model_dl_group_cycles(antennas, layers, (uint64_t)elements);
}

static uint64_t inversion_cycles(uint64_t lay)
{
  return lay <= 8 ? 20 * lay : ceil_div(75 * lay * lay * ceil_div(lay, 4), 64);
}

/* Cycles that the engine's read-out port stays on one group: both read-outs at one element per
   cycle and the wait for the factors between them. A downlink group waits for its norm pass, with
   up to two commands ahead of it, and above 8 layers for the write pass of the group before it,
   which frees the single coefficient slot. */
static uint64_t readout_cycles(int dir, uint64_t n, uint64_t l)
{
  uint64_t planes = n > 16 ? n / 16 : 1, norm, gram, precode, longest;

  if (dir == 0)
    return 2 * l * l + 60 * ceil_div(l, 4) + 32;
  if (array_dim == 16) {
    norm = (planes - 1) * l + 16;
    gram = sq_model_dl_gram_cycles((int)n, (int)l);
    precode = 16;
  } else {
    norm = (n >= 16 ? 2 : 1) * ceil_div(l, 2) * l * planes + 1;
    gram = dl_folded_gram(n, l);
    precode = max_u64(4 * l, 16);
  }
  longest = max_u64(max_u64(gram, norm), precode);
  return 2 * l * l + 8 * l + 112 + (l > 8 ? 2 : 1) * norm + 2 * longest;
}

/* inversion cycles charged per group: the batch interval or the read-out, whichever is longer */
static uint64_t engine_cycles(int dir, uint64_t n, uint64_t l)
{
  return max_u64(inversion_cycles(l), readout_cycles(dir, n, l));
}

int sq_model_group_inversion_cycles(int dir, int antennas, int layers)
{
  if (antennas < 8 || layers < 1)
    return 0;
  return (int)engine_cycles(dir, (uint64_t)antennas, (uint64_t)layers);
}

void sq_model_retry_cost(int dir, int antennas, int layers, uint64_t *array_cycles,
                         uint64_t *inv_cycles)
{
  uint64_t gram;

  *array_cycles = 0;
  *inv_cycles = 0;
  if (antennas < 8 || layers < 1)
    return;
  if (dir == 0)
    ul_fixed_cycles((uint64_t)antennas, (uint64_t)layers, &gram);
  else if (array_dim != 16)
    gram = dl_folded_gram((uint64_t)antennas, (uint64_t)layers);
  else
    gram = sq_model_dl_gram_cycles(antennas, layers);

  /* the pass after a retry can wait for the retry's drain */
  *array_cycles = gram + 16;
  *inv_cycles = inversion_cycles((uint64_t)layers);
}

int sq_model_retry_array_cycles(int dir, int antennas, int layers)
{
  uint64_t array, inv;

  sq_model_retry_cost(dir, antennas, layers, &array, &inv);
  return (int)array;
}

void sq_model_cost(int dir, int antennas, int layers, int first, int last, int group_size,
                   int symbols, uint64_t *array_cycles, uint64_t *inv_cycles)
{
  uint64_t planes, groups, g, blocks, elements, array = 0, inv = 0, fixed = 0, pass, gram;
  uint64_t retries, retry_array, retry_inv;
  uint64_t ant = (uint64_t)antennas, lay = (uint64_t)layers, dim = (uint64_t)array_dim;

  *array_cycles = 0;
  *inv_cycles = 0;
  if (antennas < 8 || layers < 1 || group_size < 1 || last < first)
    return;
  planes = (antennas > 16 ? ant : 16) / 16;
  groups = ceil_div((uint64_t)(last - first + 1), (uint64_t)group_size);
  if (dir == 0)
    fixed = ul_fixed_cycles(ant, lay, &gram);
  pass = (lay <= dim / 2 ? 1 : lay <= dim ? 2 : 4) * 16 * planes;

  for (g = 0; g < groups; g++) {
    blocks = (uint64_t)(last - first + 1) - g * (uint64_t)group_size;
    if (blocks > (uint64_t)group_size)
      blocks = (uint64_t)group_size;
    elements = 12 * blocks * (uint64_t)symbols;

    /* uplink: one detection pass per 2D elements of the group; downlink: per 8 elements */
    if (dir == 0) {
      array += fixed + ceil_div(elements, 2 * dim) * pass;
    } else {
      array += (uint64_t)sq_model_dl_group_cost(antennas, layers, (int)elements, g + 1 == groups);
    }
    inv += engine_cycles(dir, ant, lay);
  }

  /* every retry the job may take */
  retries = min_u64(retry_max, groups);
  sq_model_retry_cost(dir, antennas, layers, &retry_array, &retry_inv);
  array += retries * retry_array;
  inv += retries * retry_inv;

  *array_cycles = array;
  *inv_cycles = inv;
}

/* descriptor and field checks */

static void parse(const sq_model_mem_t *mem, uint64_t addr, descriptor_t *d)
{
  d->ctrl = read32(mem, addr);
  d->range = read32(mem, addr + 0x04);
  d->noise = read32(mem, addr + 0x08);
  d->tag = read32(mem, addr + 0x0c);
  d->h = read64(mem, addr + 0x10);
  d->in = read64(mem, addr + 0x18);
  d->out = read64(mem, addr + 0x20);
  d->rec = read64(mem, addr + 0x28);
  d->ant_sym_stride = read32(mem, addr + 0x30);
  d->ant_plane_stride = read32(mem, addr + 0x34);
  d->lay_sym_stride = read32(mem, addr + 0x38);

  d->dir = (int)(d->ctrl & 1u);
  d->mode = (int)((d->ctrl >> 1) & 3u);
  d->antennas = (int)((d->ctrl >> 4) & 0x7fu);
  d->layers = (int)((d->ctrl >> 11) & 0x1fu);
  d->group_size = (int)((d->ctrl >> 16) & 7u);
  d->symbols = (int)((d->ctrl >> 20) & 0xfu);
  d->slot = (int)(d->ctrl >> 24);
  d->first = (int)(d->range & 0x1ffu);
  d->last = (int)((d->range >> 16) & 0x1ffu);
}

static uint32_t check(const descriptor_t *d)
{
  uint32_t cause = 0;
  int n = d->antennas, l = d->layers;
  uint32_t noise = sq_flush(d->noise);

  if (n != 8 && n != 16 && n != 32 && n != 64)
    cause |= 1u << 0;
  if (l < 1 || l > n || l > (d->dir ? MAX_LAYERS : MAX_UL_LAYERS))
    cause |= 1u << 1;
  if (d->first > d->last || d->last > 272)
    cause |= 1u << 2;
  if (d->group_size != 1 && d->group_size != 2 && d->group_size != 4)
    cause |= 1u << 3;
  if (d->symbols < 1 || d->symbols > 14)
    cause |= 1u << 4;
  if (((d->h | d->in | d->out | d->rec) & 63u) != 0 ||
      ((d->ant_sym_stride | d->ant_plane_stride | d->lay_sym_stride) & 63u) != 0 ||
      (d->ctrl & 0x00080008u) != 0 || (d->range & 0xfe00fe00u) != 0)
    cause |= 1u << 5;
  if ((noise & 0x7f800000u) == 0x7f800000u || (noise != 0x80000000u && (noise >> 31)))
    cause |= 1u << 6;
  if (d->dir == 0 ? d->mode > 1 : (d->mode != 1 && d->mode != 2))
    cause |= 1u << 7;
  return cause;
}

/* one uplink group */

static uint32_t fmax_of(uint32_t a, uint32_t b)
{
  return sq_flt(a, b) ? b : a;
}

static int exponent_of(uint32_t x)
{
  return (int)((x >> 23) & 0xffu);
}

static int floor_half(int value)
{
  return value >= 0 ? value / 2 : -((-value + 1) / 2);
}

/* Gram, loading, inversion and the one retry of one group, shared by both directions. Returns 1
   for a singular group. The inverse is left as the engine wrote it. */
int sq_model_group_inverse(const sq_model_regs_t *regs, const uint32_t *h, int antennas, int n,
                           uint32_t lambda0, int retry_allowed, uint32_t *dmax_out,
                           uint32_t *lambda_out, uint32_t *flags, uint32_t *inverse)
{
  int64_t acc_re, acc_im;
  sq_cf_t gram[MAX_LAYERS][MAX_LAYERS];
  uint32_t loaded[2 * MAX_LAYERS * MAX_LAYERS];
  uint32_t lambda = 0, dmax, ref, thresh;
  int i, j, a, attempt, singular = 0, failed;

  memset(gram, 0, sizeof gram);

  /* gram, exact then converted */
  for (i = 0; i < n; i++)
    for (j = i; j < n; j++) {
      acc_re = 0;
      acc_im = 0;
      for (a = 0; a < antennas; a++) {
        int64_t hir = re16(h[a * n + i]), hii = im16(h[a * n + i]);
        int64_t hjr = re16(h[a * n + j]), hji = im16(h[a * n + j]);
        acc_re += hir * hjr + hii * hji;
        acc_im += hir * hji - hii * hjr;
      }
      gram[i][j].re = sq_fix2f(acc_re, 30);
      gram[i][j].im = i == j ? 0 : sq_fix2f(acc_im, 30);
      if (i != j) {
        gram[j][i].re = gram[i][j].re;
        gram[j][i].im = gram[i][j].im ^ 0x80000000u;
      }
    }

  dmax = gram[0][0].re;
  for (i = 1; i < n; i++)
    dmax = fmax_of(dmax, gram[i][i].re);

  /* loading, inversion and the one retry */
  failed = 1;
  for (attempt = 0; attempt < 2 && failed; attempt++) {
    if (attempt == 1 && !retry_allowed) {
      *flags |= SQ_FLAG_RETRY_DENIED;
      break;
    }
    if (attempt == 0) {
      lambda = lambda0;
    } else {
      lambda = sq_fadd(lambda0, sq_fmul(regs->retry_load, dmax));
      *flags |= SQ_FLAG_RETRIED;
    }

    ref = 0;
    for (i = 0; i < n; i++)
      for (j = 0; j < n; j++) {
        loaded[2 * (i * n + j)] = gram[i][j].re;
        loaded[2 * (i * n + j) + 1] = gram[i][j].im;
        if (i == j) {
          loaded[2 * (i * n + j)] = sq_fadd(gram[i][i].re, lambda);
          ref = i == 0 ? loaded[0] : fmax_of(ref, loaded[2 * (i * n + j)]);
        }
      }
    thresh = sq_fmul(regs->pivot_thresh, sq_fmul(ref, ref));

    if (sq_fle(ref, regs->ref_floor)) {
      *flags |= SQ_FLAG_REF_FLOOR | SQ_FLAG_SINGULAR;
      singular = 1;
      break;
    }
    failed = sq_model_gj(n, loaded, thresh, inverse);
  }
  if (!singular && failed) {
    *flags |= SQ_FLAG_SINGULAR;
    singular = 1;
  }
  if (dmax_out)
    *dmax_out = dmax;
  *lambda_out = lambda;
  return singular;
}

static int ul_filter(const sq_model_regs_t *regs, int mode, int antennas, int layers,
                     uint32_t sigma2, int retry_allowed, const uint32_t *h, uint32_t *w,
                     sq_model_group_t *group)
{
  int64_t acc_re, acc_im;
  sq_cf_t filter[MAX_LAYERS][MAX_LAYERS];
  uint32_t inverse[2 * MAX_LAYERS * MAX_LAYERS];
  int16_t coef_re[MAX_LAYERS][MAX_LAYERS], coef_im[MAX_LAYERS][MAX_LAYERS];
  int filter_shift[MAX_LAYERS], out_shift[MAX_LAYERS];
  uint32_t lambda = 0;
  int n = layers, j, k, a, singular;

  if (antennas < 1 || antennas > MAX_ANT || layers < 1 || layers > MAX_LAYERS || mode < 0 || mode > 1)
    return -1;
  memset(group, 0, sizeof *group);
  sigma2 = sq_flush(sigma2);

  singular = sq_model_group_inverse(regs, h, antennas, n, mode == 0 ? sigma2 : 0, retry_allowed,
                                    NULL, &lambda, &group->flags, inverse);
  group->lambda = lambda;

  /* per-layer factors */
  for (k = 0; k < n; k++) {
    uint32_t partial[4] = {0, 0, 0, 0}, row_sum, bkk, mu, t1, den, d = 0, sinr = 0, v;
    int g = 0, emax = 0, e;

    if (!singular) {
      for (j = 0; j < n; j++)
        partial[j & 3] = sq_fadd(partial[j & 3],
                                 sq_mag2((sq_cf_t){inverse[2 * (k * n + j)], inverse[2 * (k * n + j) + 1]}));
      row_sum = sq_fadd(sq_fadd(partial[0], partial[1]), sq_fadd(partial[2], partial[3]));
      bkk = inverse[2 * (k * n + k)];

      mu = sq_fsub(0x3f800000u, sq_fmul(lambda, bkk));
      t1 = sq_fsub(bkk, sq_fmul(lambda, row_sum));
      den = sq_fadd(sq_fmul(sigma2, t1),
                    sq_fmul(sq_fmul(lambda, lambda), sq_fsub(row_sum, sq_fmul(bkk, bkk))));

      if (sq_is_nan(mu) || sq_fle(mu, regs->mmse_floor)) {
        group->flags |= SQ_FLAG_LAYER_FLOOR;
        group->floor_mask |= 1u << k;
      } else {
        d = sq_recip(mu);
        if (sq_is_nan(den) || sq_fle(den, 0)) {
          sinr = SQ_SINR_MAX;
          group->flags |= SQ_FLAG_SINR_SAT;
        } else {
          sinr = sq_fmul(sq_fmul(mu, mu), sq_recip(den));
          if (sq_is_nan(sinr) || sq_flt(SQ_SINR_MAX, sinr)) {
            sinr = SQ_SINR_MAX;
            group->flags |= SQ_FLAG_SINR_SAT;
          }
        }
      }

      v = sq_fmul(sq_fmul(d, d), t1);
      if ((v >> 31) == 0 && exponent_of(v) != 0 && exponent_of(v) != 255)
        g = -(floor_half(exponent_of(v) - 127) + 1);
    }

    /* filter row and its exponent */
    for (j = 0; j < n; j++) {
      if (singular) {
        filter[k][j].re = 0;
        filter[k][j].im = 0;
      } else {
        filter[k][j] = sq_cscale((sq_cf_t){inverse[2 * (k * n + j)], inverse[2 * (k * n + j) + 1]}, d);
      }
      if (exponent_of(filter[k][j].re) > emax)
        emax = exponent_of(filter[k][j].re);
      if (exponent_of(filter[k][j].im) > emax)
        emax = exponent_of(filter[k][j].im);
    }
    e = emax == 0 ? 0 : 126 - emax;
    for (j = 0; j < n; j++) {
      coef_re[k][j] = sq_f2fix(filter[k][j].re, e + 15);
      coef_im[k][j] = sq_f2fix(filter[k][j].im, e + 15);
    }

    filter_shift[k] = 15 + e - g;
    if (filter_shift[k] < -16)
      filter_shift[k] = -16;
    if (filter_shift[k] > 63)
      filter_shift[k] = 63;
    out_shift[k] = 18 + g;

    group->sinr[k] = sinr;
    group->out_shift[k] = (int8_t)out_shift[k];
    group->filter_shift[k] = (int8_t)filter_shift[k];
  }

  /* filter formation against conj(h) */
  for (k = 0; k < n; k++)
    for (a = 0; a < antennas; a++) {
      acc_re = 0;
      acc_im = 0;
      for (j = 0; j < n; j++) {
        int64_t br = coef_re[k][j], bi = coef_im[k][j];
        int64_t hr = re16(h[a * n + j]), hi = im16(h[a * n + j]);
        acc_re += br * hr + bi * hi;
        acc_im += bi * hr - br * hi;
      }
      w[k * antennas + a] = pack16(sq_round_sat16(acc_re, filter_shift[k]),
                                   sq_round_sat16(acc_im, filter_shift[k]));
    }
  return 0;
}

int sq_model_ul_filter(const sq_model_regs_t *regs, int mode, int antennas, int layers,
                       uint32_t sigma2, const uint32_t *h, uint32_t *w, sq_model_group_t *group)
{
  return ul_filter(regs, mode, antennas, layers, sigma2, 1, h, w, group);
}

void sq_model_ul_detect(int antennas, int layers, const uint32_t *w, const sq_model_group_t *group,
                        const uint32_t *y, uint32_t *x)
{
  int k, a;
  int64_t acc_re, acc_im;

  for (k = 0; k < layers; k++) {
    acc_re = 0;
    acc_im = 0;
    for (a = 0; a < antennas; a++) {
      int64_t wr = re16(w[k * antennas + a]), wi = im16(w[k * antennas + a]);
      int64_t yr = re16(y[a]), yi = im16(y[a]);
      acc_re += wr * yr - wi * yi;
      acc_im += wr * yi + wi * yr;
    }
    x[k] = pack16(sq_round_sat16(acc_re, group->out_shift[k]), sq_round_sat16(acc_im, group->out_shift[k]));
  }
}

void sq_model_ul_record(const sq_model_group_t *group, int layers, uint32_t group_index,
                        uint32_t tag, uint8_t *record)
{
  int k;

  memset(record, 0, 128);
  put32(record, (group_index & 0xffffu) | (SQ_STATUS_DONE << 16) | ((group->flags & 0xffu) << 24));
  put32(record + 0x04, group->lambda);
  put32(record + 0x08, tag);
  put32(record + 0x0c, group->floor_mask & 0xffffu);
  for (k = 0; k < layers && k < 16; k++) {
    record[0x10 + k] = (uint8_t)group->out_shift[k];
    put32(record + 0x40 + 4 * k, group->sinr[k]);
  }
}

void sq_model_stub_record(uint32_t group_index, uint32_t status, uint32_t tag, uint8_t *record)
{
  memset(record, 0, 128);
  put32(record, (group_index & 0xffffu) | ((status & 0xffu) << 16));
  put32(record + 0x08, tag);
}

/* job */

static void finish(const sq_model_mem_t *mem, uint64_t desc_addr, sq_model_result_t *res,
                   uint32_t code, uint32_t cause, uint32_t groups)
{
  res->status_word = code | ((cause & 0xffu) << 8) | ((groups & 0x1ffu) << 16);
  res->groups = groups;
  write32(mem, desc_addr + 0x3c, res->status_word);
}

int sq_model_run_job(const sq_model_regs_t *regs, const sq_model_mem_t *mem, uint64_t desc_addr,
                     sq_model_result_t *res)
{
  descriptor_t d;
  uint32_t cause, groups, g, allowance, first_failures = 0;
  uint64_t array_cycles, inv_cycles, array_sum, inv_sum, limit;
  uint32_t h[MAX_ANT * MAX_UL_LAYERS], w[MAX_UL_LAYERS * MAX_ANT], y[MAX_ANT], x[MAX_UL_LAYERS];
  uint8_t record[128];
  sq_model_group_t group;
  int planes, plane_ant, padded, blocks, s, c, a, l, p;
  uint64_t block_bytes, addr;

  if (!regs || !mem || !mem->read8 || !mem->write8 || !res)
    return -1;
  memset(res, 0, sizeof *res);
  parse(mem, desc_addr, &d);

  cause = check(&d);
  if (cause) {
    finish(mem, desc_addr, res, SQ_STATUS_INVALID, cause, 0);
    return 0;
  }

  /* admission */
  sq_model_cost(d.dir, d.antennas, d.layers, d.first, d.last, d.group_size, d.symbols,
                &array_cycles, &inv_cycles);
  res->array_cycles = array_cycles;
  res->inv_cycles = inv_cycles;
  array_sum = array_cycles;
  inv_sum = inv_cycles;
  if (slot_valid && slot_number == (uint32_t)d.slot) {
    array_sum += slot_array_sum;
    inv_sum += slot_inv_sum;
  }
  limit = 9ull * regs->slot_len;
  if (10 * array_sum > limit || 10 * inv_sum > limit) {
    finish(mem, desc_addr, res, SQ_STATUS_REFUSED, 0, 0);
    return 0;
  }
  slot_valid = 1;
  slot_number = (uint32_t)d.slot;
  slot_array_sum = array_sum;
  slot_inv_sum = inv_sum;

  groups = (uint32_t)ceil_div((uint64_t)(d.last - d.first + 1), (uint64_t)d.group_size);
  allowance = retry_max < groups ? retry_max : groups;

  if (d.dir != 0) {
    sq_dl_job_t dl = {d.mode, d.antennas, d.layers, d.first, d.last, d.group_size, d.symbols,
                      d.noise, d.tag, d.h, d.in, d.out, d.rec,
                      d.ant_sym_stride, d.ant_plane_stride, d.lay_sym_stride, allowance};
    res->record_flags_or = sq_model_dl_job(regs, mem, &dl);
    finish(mem, desc_addr, res, SQ_STATUS_DONE, res->record_flags_or, groups);
    return 0;
  }

  /* uplink groups */
  plane_ant = d.antennas < 16 ? d.antennas : 16;
  planes = d.antennas / plane_ant;
  padded = 1;
  while (padded < d.layers)
    padded <<= 1;
  block_bytes = ceil_div(4ull * (uint64_t)d.antennas * (uint64_t)d.layers, 64) * 64;

  for (g = 0; g < groups; g++) {
    int first_block = d.first + (int)g * d.group_size;

    blocks = d.last - first_block + 1;
    if (blocks > d.group_size)
      blocks = d.group_size;

    for (p = 0; p < planes; p++)
      for (l = 0; l < d.layers; l++)
        for (a = 0; a < plane_ant; a++)
          h[(p * plane_ant + a) * d.layers + l] =
              read32(mem, d.h + g * block_bytes + 4ull * (uint64_t)(plane_ant * (d.layers * p + l) + a));

    /* retries are granted in group order, a group at the reference floor does not count */
    ul_filter(regs, d.mode, d.antennas, d.layers, d.noise, first_failures < allowance, h, w, &group);
    if (group.flags & (SQ_FLAG_RETRIED | SQ_FLAG_RETRY_DENIED))
      first_failures++;

    for (s = 0; s < d.symbols; s++)
      for (c = 0; c < 12 * blocks; c++) {
        uint64_t k = 12ull * (uint64_t)first_block + (uint64_t)c;

        for (p = 0; p < planes; p++)
          for (a = 0; a < plane_ant; a++)
            y[p * plane_ant + a] = read32(mem, d.in + (uint64_t)s * d.ant_sym_stride +
                                                   (uint64_t)p * d.ant_plane_stride +
                                                   4ull * (plane_ant * k + (uint64_t)a));
        sq_model_ul_detect(d.antennas, d.layers, w, &group, y, x);

        addr = d.out + (uint64_t)s * d.lay_sym_stride + 4ull * (uint64_t)padded * k;
        for (l = 0; l < padded; l++)
          write32(mem, addr + 4ull * (uint64_t)l, l < d.layers ? x[l] : 0);
      }

    sq_model_ul_record(&group, d.layers, g, d.tag, record);
    for (a = 0; a < 128; a++)
      mem->write8(mem->ctx, d.rec + 128ull * g + (uint64_t)a, record[a]);
    res->record_flags_or |= group.flags;
  }

  finish(mem, desc_addr, res, SQ_STATUS_DONE, res->record_flags_or, groups);
  return 0;
}
