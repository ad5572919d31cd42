#include <string.h>

#include "sq_model.h"
#include "sq_model_dl.h"
#include "sq_fp.h"

#define MAX_ANT 64
#define MAX_LAYERS 16
#define PLANE_ANT 16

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

static int exponent_of(uint32_t x)
{
  return (int)((x >> 23) & 0xffu);
}

static uint32_t pow2(int k)
{
  if (k < -126)
    return 0;
  if (k > 127)
    return 0x7f800000u;
  return (uint32_t)(k + 127) << 23;
}

/* smallest n >= 0 with -2^n <= v < 2^n */
static int word_bits(int64_t v)
{
  int n = 0;
  while (v < -((int64_t)1 << n) || v >= ((int64_t)1 << n))
    n++;
  return n;
}

static int row_exponent(const sq_cf_t *row, int n)
{
  int j, emax = 0;
  for (j = 0; j < n; j++) {
    if (exponent_of(row[j].re) > emax)
      emax = exponent_of(row[j].re);
    if (exponent_of(row[j].im) > emax)
      emax = exponent_of(row[j].im);
  }
  return emax == 0 ? 0 : 126 - emax;
}

/* pacc[a][j] = sum over l of h[a][l] * conj(coef[j][l]) */
static void filter_pass(int antennas, int layers, const uint32_t *h, int16_t coef_re[][MAX_LAYERS],
                        int16_t coef_im[][MAX_LAYERS], int64_t acc_re[][MAX_LAYERS],
                        int64_t acc_im[][MAX_LAYERS])
{
  int a, j, l;
  for (a = 0; a < antennas; a++)
    for (j = 0; j < layers; j++) {
      int64_t sum_re = 0, sum_im = 0;
      for (l = 0; l < layers; l++) {
        int64_t hr = re16(h[a * layers + l]), hi = im16(h[a * layers + l]);
        int64_t br = coef_re[j][l], bi = coef_im[j][l];
        sum_re += hr * br + hi * bi;
        sum_im += hi * br - hr * bi;
      }
      acc_re[a][j] = sum_re;
      acc_im[a][j] = sum_im;
    }
}

/* norm pass, column scale and write pass of one inverse (2 * L * L words, row-major) */
static void dl_chain(int antennas, int layers, const uint32_t *h, const uint32_t *result, int singular,
                     uint32_t dmax, uint32_t *w, sq_model_dl_group_t *group)
{
  sq_cf_t inverse[MAX_LAYERS][MAX_LAYERS], scaled[MAX_LAYERS];
  int16_t coef_re[MAX_LAYERS][MAX_LAYERS], coef_im[MAX_LAYERS][MAX_LAYERS];
  int64_t acc_re[MAX_ANT][MAX_LAYERS], acc_im[MAX_ANT][MAX_LAYERS];
  int n = layers, plane_ant, planes, i, j, l, a, p;

  plane_ant = antennas < PLANE_ANT ? antennas : PLANE_ANT;
  planes = antennas / plane_ant;
  group->flags &= ~SQ_FLAG_LAYER_FLOOR;
  group->floor_mask = 0;

  for (i = 0; i < n; i++)
    for (j = 0; j < n; j++) {
      inverse[i][j].re = singular ? 0 : result[2 * (i * n + j)];
      inverse[i][j].im = singular ? 0 : result[2 * (i * n + j) + 1];
    }

  /* norm coefficients */
  for (j = 0; j < n; j++) {
    int e0 = row_exponent(inverse[j], n);

    /* a row with an infinite or NaN part gives -129, and the 8-bit field holds -128 */
    group->norm_exp[j] = (int8_t)(e0 < -128 ? -128 : e0);
    for (l = 0; l < n; l++) {
      coef_re[j][l] = sq_f2fix(inverse[j][l].re, e0 + 15);
      coef_im[j][l] = sq_f2fix(inverse[j][l].im, e0 + 15);
    }
  }

  /* norm pass, one word per plane and layer */
  filter_pass(antennas, n, h, coef_re, coef_im, acc_re, acc_im);
  for (j = 0; j < n; j++) {
    uint32_t energy = 0, scale = 0;

    for (p = 0; p < planes; p++) {
      int bits = 0, shift;
      int64_t word_energy = 0;

      for (a = p * plane_ant; a < (p + 1) * plane_ant; a++) {
        if (word_bits(acc_re[a][j]) > bits)
          bits = word_bits(acc_re[a][j]);
        if (word_bits(acc_im[a][j]) > bits)
          bits = word_bits(acc_im[a][j]);
      }
      shift = bits > 15 ? bits - 15 : 0;
      for (a = p * plane_ant; a < (p + 1) * plane_ant; a++) {
        int64_t ur = sq_round_sat16(acc_re[a][j], shift), ui = sq_round_sat16(acc_im[a][j], shift);
        word_energy += ur * ur + ui * ui;
      }
      group->word_exp[p][j] = (uint8_t)shift;
      energy = sq_fadd(energy, sq_fix2f(word_energy, -2 * shift));
    }
    group->energy[j] = energy;

    /* column scale */
    if (!singular) {
      if (!sq_fle(energy, sq_fmul(dmax, pow2(42))))
        scale = sq_fmul(sq_rsqrt(energy), pow2(30 + group->norm_exp[j]));
      if (scale == 0 || (scale & 0x7fffffffu) == 0x7f800000u) {
        scale = 0;
        group->flags |= SQ_FLAG_LAYER_FLOOR;
        group->floor_mask |= 1u << j;
      }
    }
    group->scale[j] = scale;
  }

  /* folded coefficients */
  for (j = 0; j < n; j++) {
    int e1, shift;

    for (l = 0; l < n; l++)
      scaled[l] = sq_cscale(inverse[j][l], group->scale[j]);
    e1 = row_exponent(scaled, n);
    for (l = 0; l < n; l++) {
      coef_re[j][l] = sq_f2fix(scaled[l].re, e1 + 15);
      coef_im[j][l] = sq_f2fix(scaled[l].im, e1 + 15);
    }
    shift = 15 + e1;
    if (shift < -16)
      shift = -16;
    if (shift > 63)
      shift = 63;
    group->filter_shift[j] = (int8_t)shift;
  }

  /* write pass */
  filter_pass(antennas, n, h, coef_re, coef_im, acc_re, acc_im);
  for (a = 0; a < antennas; a++)
    for (j = 0; j < n; j++)
      w[a * n + j] = pack16(sq_round_sat16(acc_re[a][j], group->filter_shift[j]),
                            sq_round_sat16(acc_im[a][j], group->filter_shift[j]));
}

static int dl_filter(const sq_model_regs_t *regs, int mode, int antennas, int layers, uint32_t rho,
                     int retry_allowed, const uint32_t *h, uint32_t *w, sq_model_dl_group_t *group)
{
  uint32_t result[2 * MAX_LAYERS * MAX_LAYERS];
  uint32_t lambda = 0, dmax;
  int singular;

  if (antennas != 8 && antennas != 16 && antennas != 32 && antennas != 64)
    return -1;
  if (layers < 1 || layers > MAX_LAYERS || layers > antennas || (mode != 1 && mode != 2))
    return -1;
  memset(group, 0, sizeof *group);
  singular = sq_model_group_inverse(regs, h, antennas, layers, mode == 2 ? sq_flush(rho) : 0,
                                    retry_allowed, &dmax, &lambda, &group->flags, result);
  group->lambda = lambda;
  dl_chain(antennas, layers, h, result, singular, dmax, w, group);
  return 0;
}

int sq_model_dl_chain(int antennas, int layers, const uint32_t *h, const uint32_t *inverse, int singular,
                      uint32_t dmax, uint32_t *w, sq_model_dl_group_t *group)
{
  if (antennas != 8 && antennas != 16 && antennas != 32 && antennas != 64)
    return -1;
  if (layers < 1 || layers > MAX_LAYERS || layers > antennas)
    return -1;
  dl_chain(antennas, layers, h, inverse, singular, dmax, w, group);
  return 0;
}

int sq_model_dl_filter(const sq_model_regs_t *regs, int mode, int antennas, int layers, uint32_t rho,
                       const uint32_t *h, uint32_t *w, sq_model_dl_group_t *group)
{
  return dl_filter(regs, mode, antennas, layers, rho, 1, h, w, group);
}

void sq_model_dl_precode(int antennas, int layers, const uint32_t *w, const uint32_t *s, uint32_t *z)
{
  int a, j;

  for (a = 0; a < antennas; a++) {
    int64_t sum_re = 0, sum_im = 0;
    for (j = 0; j < layers; j++) {
      int64_t wr = re16(w[a * layers + j]), wi = im16(w[a * layers + j]);
      int64_t sr = re16(s[j]), si = im16(s[j]);
      sum_re += wr * sr - wi * si;
      sum_im += wr * si + wi * sr;
    }
    z[a] = pack16(sq_round_sat16(sum_re, 15), sq_round_sat16(sum_im, 15));
  }
}

static void put32(uint8_t *bytes, uint32_t value)
{
  bytes[0] = (uint8_t)value;
  bytes[1] = (uint8_t)(value >> 8);
  bytes[2] = (uint8_t)(value >> 16);
  bytes[3] = (uint8_t)(value >> 24);
}

void sq_model_dl_record(const sq_model_dl_group_t *group, int layers, uint32_t group_index,
                        uint32_t tag, uint8_t *record)
{
  int k;

  memset(record, 0, 128);
  put32(record, (group_index & 0xffffu) | (SQ_STATUS_DONE << 16) | ((group->flags & 0xffu) << 24));
  put32(record + 0x04, group->lambda);
  put32(record + 0x08, tag);
  put32(record + 0x0c, group->floor_mask & 0xffffu);
  for (k = 0; k < layers && k < MAX_LAYERS; k++) {
    record[0x10 + k] = (uint8_t)group->filter_shift[k];
    put32(record + 0x40 + 4 * k, group->scale[k]);
  }
}

uint64_t sq_model_dl_gram_cycles(int antennas, int layers)
{
  uint64_t planes = antennas > 16 ? (uint64_t)antennas / 16 : 1;
  uint64_t gram = layers > 8 ? (uint64_t)antennas : planes * (uint64_t)layers;

  return gram < 16 ? 16 : gram;
}

uint64_t sq_model_dl_group_cycles(int antennas, int layers, uint64_t elements)
{
  uint64_t planes = antennas > 16 ? (uint64_t)antennas / 16 : 1, lay = (uint64_t)layers;
  uint64_t gram, filter, precode, windows;

  gram = sq_model_dl_gram_cycles(antennas, layers);
  filter = 2 * ((planes - 1) * lay + 16);
  /* whole windows of 16 elements (32 at N = 8), each plane command 16 cycles */
  windows = antennas >= 16 ? (elements + 15) / 16 : (elements + 31) / 32;
  precode = windows * planes * 16;
  /* filter-store gate after the write passes of the group and of the next group */
  return gram + filter + precode + 20;
}

/* job */

static uint32_t read32(const sq_model_mem_t *mem, uint64_t addr)
{
  uint32_t value = 0;
  int i;
  for (i = 3; i >= 0; i--)
    value = (value << 8) | mem->read8(mem->ctx, addr + (uint64_t)i);
  return value;
}

static void write32(const sq_model_mem_t *mem, uint64_t addr, uint32_t value)
{
  int i;
  for (i = 0; i < 4; i++)
    mem->write8(mem->ctx, addr + (uint64_t)i, (uint8_t)(value >> (8 * i)));
}

uint32_t sq_model_dl_job(const sq_model_regs_t *regs, const sq_model_mem_t *mem, const sq_dl_job_t *job)
{
  uint32_t h[MAX_ANT * MAX_LAYERS], w[MAX_ANT * MAX_LAYERS], s[MAX_LAYERS], z[MAX_ANT];
  uint32_t groups, g, flags = 0, first_failures = 0;
  uint8_t record[128];
  sq_model_dl_group_t group;
  int plane_ant, planes, slots, blocks, symbol, c, a, l, p;
  uint64_t block_bytes, k;

  groups = (uint32_t)((job->last - job->first + job->group_size) / job->group_size);
  plane_ant = job->antennas < PLANE_ANT ? job->antennas : PLANE_ANT;
  planes = job->antennas / plane_ant;
  slots = 4;
  while (slots < job->layers)
    slots <<= 1;
  block_bytes = (4ull * (uint64_t)job->antennas * (uint64_t)job->layers + 63) / 64 * 64;

  for (g = 0; g < groups; g++) {
    int first_block = job->first + (int)g * job->group_size;

    blocks = job->last - first_block + 1;
    if (blocks > job->group_size)
      blocks = job->group_size;

    for (p = 0; p < planes; p++)
      for (l = 0; l < job->layers; l++)
        for (a = 0; a < plane_ant; a++)
          h[(p * plane_ant + a) * job->layers + l] =
              read32(mem, job->h + g * block_bytes +
                              4ull * (uint64_t)(plane_ant * (job->layers * p + l) + a));

    dl_filter(regs, job->mode, job->antennas, job->layers, job->rho,
              first_failures < job->retry_allowance, h, w, &group);
    if (group.flags & (SQ_FLAG_RETRIED | SQ_FLAG_RETRY_DENIED))
      first_failures++;

    for (symbol = 0; symbol < job->symbols; symbol++)
      for (c = 0; c < 12 * blocks; c++) {
        k = 12ull * (uint64_t)first_block + (uint64_t)c;
        for (l = 0; l < job->layers; l++)
          s[l] = read32(mem, job->in + (uint64_t)symbol * job->lay_sym_stride +
                                 4ull * ((uint64_t)slots * k + (uint64_t)l));
        sq_model_dl_precode(job->antennas, job->layers, w, s, z);
        for (p = 0; p < planes; p++)
          for (a = 0; a < plane_ant; a++)
            write32(mem, job->out + (uint64_t)symbol * job->ant_sym_stride +
                             (uint64_t)p * job->ant_plane_stride + 4ull * (plane_ant * k + (uint64_t)a),
                    z[p * plane_ant + a]);
      }

    sq_model_dl_record(&group, job->layers, g, job->tag, record);
    for (a = 0; a < 128; a++)
      mem->write8(mem->ctx, job->rec + 128ull * g + (uint64_t)a, record[a]);
    flags |= group.flags;
  }
  return flags;
}
