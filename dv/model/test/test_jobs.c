#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sq_model.h"

#define MEM_BYTES (1u << 22)
#define DESC_ADDR 0x1000u
#define H_ADDR 0x10000u
#define IN_ADDR 0x100000u
#define OUT_ADDR 0x200000u
#define REC_ADDR 0x300000u
#define FILL 0xa5u

typedef struct {
  uint8_t bytes[MEM_BYTES];
  uint8_t written[MEM_BYTES];
  int stray;
} memory_t;

static memory_t memory;
static int passed, failed;

static uint8_t read8(void *ctx, uint64_t addr)
{
  memory_t *m = ctx;
  if (addr >= MEM_BYTES) {
    m->stray++;
    return 0;
  }
  return m->bytes[addr];
}

static void write8(void *ctx, uint64_t addr, uint8_t value)
{
  memory_t *m = ctx;
  if (addr >= MEM_BYTES) {
    m->stray++;
    return;
  }
  m->bytes[addr] = value;
  m->written[addr]++;
}

static const sq_model_mem_t mem = {read8, write8, &memory};

static void expect(int condition, const char *name)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static void put32(uint64_t addr, uint32_t value)
{
  int i;
  for (i = 0; i < 4; i++)
    memory.bytes[addr + (uint64_t)i] = (uint8_t)(value >> (8 * i));
}

static uint32_t get32(uint64_t addr)
{
  return (uint32_t)memory.bytes[addr] | ((uint32_t)memory.bytes[addr + 1] << 8) |
         ((uint32_t)memory.bytes[addr + 2] << 16) | ((uint32_t)memory.bytes[addr + 3] << 24);
}

static void put64(uint64_t addr, uint64_t value)
{
  put32(addr, (uint32_t)value);
  put32(addr + 4, (uint32_t)(value >> 32));
}

typedef struct {
  int dir, mode, antennas, layers, group_size, symbols, slot, first, last;
  uint32_t noise, tag;
  uint64_t h, in, out, rec;
  uint32_t ant_sym_stride, ant_plane_stride, lay_sym_stride;
  uint32_t extra_ctrl, extra_range;
} job_t;

static job_t default_job(void)
{
  job_t job = {0};
  job.mode = 0;
  job.antennas = 16;
  job.layers = 4;
  job.group_size = 1;
  job.symbols = 2;
  job.first = 0;
  job.last = 3;
  job.noise = 0x3a800000u;
  job.tag = 0x1234abcdu;
  job.h = H_ADDR;
  job.in = IN_ADDR;
  job.out = OUT_ADDR;
  job.rec = REC_ADDR;
  job.ant_plane_stride = 0x4000u;
  job.ant_sym_stride = 0x10000u;
  job.lay_sym_stride = 0x8000u;
  return job;
}

static void post(const job_t *job)
{
  uint32_t ctrl = (uint32_t)job->dir | ((uint32_t)job->mode << 1) | ((uint32_t)job->antennas << 4) |
                  ((uint32_t)job->layers << 11) | ((uint32_t)job->group_size << 16) |
                  ((uint32_t)job->symbols << 20) | ((uint32_t)job->slot << 24) | job->extra_ctrl;
  put32(DESC_ADDR, ctrl);
  put32(DESC_ADDR + 0x04, (uint32_t)job->first | ((uint32_t)job->last << 16) | job->extra_range);
  put32(DESC_ADDR + 0x08, job->noise);
  put32(DESC_ADDR + 0x0c, job->tag);
  put64(DESC_ADDR + 0x10, job->h);
  put64(DESC_ADDR + 0x18, job->in);
  put64(DESC_ADDR + 0x20, job->out);
  put64(DESC_ADDR + 0x28, job->rec);
  put32(DESC_ADDR + 0x30, job->ant_sym_stride);
  put32(DESC_ADDR + 0x34, job->ant_plane_stride);
  put32(DESC_ADDR + 0x38, job->lay_sym_stride);
  put32(DESC_ADDR + 0x3c, 0);
}

static const sq_model_regs_t reset_regs = {SQ_SLOT_LEN_RESET, SQ_PIVOT_THRESH_RESET, SQ_RETRY_LOAD_RESET,
                                           SQ_MMSE_FLOOR_RESET, SQ_REF_FLOOR_RESET};

static int run(const sq_model_regs_t *regs, const job_t *job, sq_model_result_t *res)
{
  post(job);
  memset(memory.written, 0, sizeof memory.written);
  memory.stray = 0;
  return sq_model_run_job(regs, &mem, DESC_ADDR, res);
}

static int written_outside_status(void)
{
  uint32_t addr, count = 0;
  for (addr = 0; addr < MEM_BYTES; addr++)
    if (memory.written[addr] && (addr < DESC_ADDR + 0x3c || addr >= DESC_ADDR + 0x40))
      count++;
  return (int)count;
}

/* field checks */

static void test_field_checks(void)
{
  job_t job;
  sq_model_result_t res;
  char name[96];
  int rc;

#define CASE(label, bit, body)                                                                             \
  do {                                                                                                     \
    job = default_job();                                                                                   \
    body;                                                                                                  \
    rc = run(&reset_regs, &job, &res);                                                                     \
    snprintf(name, sizeof name, "field check %s", label);                                                  \
    expect(rc == 0 && res.status_word == (SQ_STATUS_INVALID | ((uint32_t)(bit) << 8)) &&                   \
               get32(DESC_ADDR + 0x3c) == res.status_word && written_outside_status() == 0 &&              \
               res.groups == 0,                                                                            \
           name);                                                                                          \
  } while (0)

  sq_model_reset();
  CASE("antennas 12", 0x01, job.antennas = 12);
  CASE("antennas 0 with layers 4", 0x03, job.antennas = 0);
  CASE("antennas 128 field 0", 0x03, job.antennas = 0; job.extra_ctrl = 0);
  CASE("layers 0", 0x02, job.layers = 0);
  CASE("layers 9 uplink", 0x02, job.layers = 9);
  CASE("layers above antennas", 0x02, job.antennas = 8; job.layers = 8; job.dir = 1; job.mode = 1;
       job.layers = 9);
  CASE("downlink layers 17", 0x02, job.dir = 1; job.mode = 1; job.antennas = 32; job.layers = 17);
  CASE("first above last", 0x04, job.first = 5; job.last = 4);
  CASE("last 273", 0x04, job.last = 273);
  CASE("group size 3", 0x08, job.group_size = 3);
  CASE("group size 0", 0x08, job.group_size = 0);
  CASE("symbols 0", 0x10, job.symbols = 0);
  CASE("symbols 15", 0x10, job.symbols = 15);
  CASE("h misaligned", 0x20, job.h += 32);
  CASE("in misaligned", 0x20, job.in += 4);
  CASE("out misaligned", 0x20, job.out += 1);
  CASE("rec misaligned", 0x20, job.rec += 0x40000000000ull + 8);
  CASE("ant_sym_stride misaligned", 0x20, job.ant_sym_stride += 16);
  CASE("ant_plane_stride misaligned", 0x20, job.ant_plane_stride += 48);
  CASE("lay_sym_stride misaligned", 0x20, job.lay_sym_stride += 2);
  CASE("ctrl bit 3", 0x20, job.extra_ctrl = 1u << 3);
  CASE("ctrl bit 19", 0x20, job.extra_ctrl = 1u << 19);
  CASE("range bit 9", 0x20, job.extra_range = 1u << 9);
  CASE("range bit 31", 0x20, job.extra_range = 1u << 31);
  CASE("noise negative", 0x40, job.noise = 0xbf800000u);
  CASE("noise negative subnormal taken as -0", 0x01, job.noise = 0x80000001u; job.antennas = 12);
  CASE("noise inf", 0x40, job.noise = 0x7f800000u);
  CASE("noise nan", 0x40, job.noise = 0x7fc00000u);
  CASE("noise negative nan", 0x40, job.noise = 0xffc00001u);
  CASE("uplink rzf", 0x80, job.mode = 2);
  CASE("uplink mode 3", 0x80, job.mode = 3);
  CASE("downlink mmse", 0x80, job.dir = 1; job.mode = 0);
  CASE("downlink mode 3", 0x80, job.dir = 1; job.mode = 3);
  CASE("all at once", 0xff, job.antennas = 0; job.layers = 0; job.first = 9; job.last = 2; job.group_size = 5;
       job.symbols = 0; job.h = 1; job.noise = 0xff800000u; job.mode = 3);
#undef CASE

  /* noise -0 and a positive subnormal pass and run */
  job = default_job();
  job.noise = 0x80000000u;
  rc = run(&reset_regs, &job, &res);
  expect(rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE, "field check noise -0 accepted");
  job = default_job();
  job.noise = 0x00000001u;
  rc = run(&reset_regs, &job, &res);
  expect(rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE && get32(REC_ADDR + 4) == 0,
         "field check noise subnormal accepted, lambda 0 in record");
}

/* admission */

static void test_cost(void)
{
  uint64_t array, inv;

  /* RETRY_MAX at reset charges every group a retry of Gram + 16 array and one inversion */
  sq_model_reset();
  sq_model_retry_cost(0, 64, 8, &array, &inv);
  expect(array == 32 + 16 && inv == 160, "retry cost uplink 64x8");
  sq_model_retry_cost(1, 64, 16, &array, &inv);
  expect(array == 64 + 16 && inv == 1200, "retry cost downlink 64x16");
  sq_model_retry_cost(1, 8, 2, &array, &inv);
  expect(array == 16 + 16 && inv == 40, "retry cost downlink 8x2");
  /* an uplink 8-layer group holds the read-out for 2 * 64 + 2 * 60 + 32 = 280 cycles */
  sq_model_cost(0, 64, 8, 0, 272, 1, 12, &array, &inv);
  expect(array == 273 * (32 + 40 + 5 * 64 + 2 * 3) + 273 * 48 && inv == 273 * 280 + 273 * 160,
         "cost uplink 64x8 273 PRB G1 S12");
  expect(10 * array < 9 * SQ_SLOT_LEN_RESET, "cost uplink reference job under 90% of the slot");
  sq_model_cost(1, 64, 16, 0, 272, 1, 9, &array, &inv);
  expect(inv == 2 * 327600, "cost downlink 64x16 G1 inversion");
  sq_model_cost(1, 64, 16, 0, 272, 2, 11, &array, &inv);
  /* whole windows of 16 elements per group and the 20-cycle gate allowance */
  expect(array == 136 * (64 + 128 + 17 * 64 + 20) + (64 + 128 + 9 * 64 + 20) + 137 * 80 &&
             inv == 2 * 164400,
         "cost downlink 64x16 G2 S11");
  sq_model_cost(1, 64, 16, 0, 272, 4, 11, &array, &inv);
  expect(array == 68 * (64 + 128 + 33 * 64 + 20) + (64 + 128 + 9 * 64 + 20) + 69 * 80 && inv == 2 * 82800,
         "cost downlink 64x16 G4 S11");
  sq_model_cost(1, 64, 16, 0, 272, 4, 12, &array, &inv);
  expect(array == 68 * (64 + 128 + 36 * 64 + 20) + (64 + 128 + 9 * 64 + 20) + 69 * 80, "cost downlink 64x16 G4 S12");
  sq_model_cost(0, 8, 8, 0, 0, 1, 1, &array, &inv);
  expect(array == 8 + 8 + 2 * 27 + 16 + (8 + 16) && inv == 280 + 160, "cost uplink 8x8 one element row");
  sq_model_cost(0, 32, 3, 10, 14, 2, 3, &array, &inv);
  expect(array == 2 * (16 + 19 + 2 * 24 + 3 * 32) + (16 + 19 + 2 * 24 + 2 * 32) + 3 * (16 + 16) &&
             inv == 3 * (18 + 60 + 32) + 3 * 60,
         "cost uplink partial group");
  sq_model_cost(1, 16, 9, 0, 0, 1, 1, &array, &inv);
  /* read-out 2 * 81 + 8 * 9 + 112, twice the 16-cycle norm pass and two 16-cycle commands ahead */
  expect(array == 16 + 32 + 16 + 20 + (16 + 16) && inv == 410 + 285, "cost downlink 16x9");

  /* RETRY_MAX 0 leaves the groups alone, and only bits 8:0 count */
  sq_model_set_retry_max(0);
  sq_model_cost(0, 64, 8, 0, 272, 1, 12, &array, &inv);
  expect(array == 273 * (32 + 40 + 5 * 64 + 2 * 3) && inv == 273 * 280, "cost uplink 64x8 without retries");
  sq_model_set_retry_max(0x200 | 3);
  sq_model_cost(0, 64, 8, 0, 272, 1, 12, &array, &inv);
  expect(array == 273 * (32 + 40 + 5 * 64 + 2 * 3) + 3 * 48 && inv == 273 * 280 + 3 * 160,
         "cost RETRY_MAX takes bits 8:0");
  sq_model_set_retry_max(0x1ff);
  sq_model_cost(0, 32, 3, 10, 14, 2, 3, &array, &inv);
  expect(inv == 3 * 110 + 3 * 60, "cost retries capped at the group count");
  sq_model_reset();
  sq_model_cost(0, 64, 8, 0, 272, 1, 12, &array, &inv);
  expect(inv == 273 * 280 + 273 * 160, "cost RETRY_MAX back to 511 after reset");

  /* layout size: four row tiles of the Gram, eight filter folds, four detection folds */
  sq_model_set_array_dim(4);
  sq_model_cost(0, 64, 8, 0, 0, 1, 12, &array, &inv);
  expect(array == 320 + 256 + 18 * 256 + (320 + 16) && inv == 280 + 160, "cost uplink 64x8 at D = 4");
  sq_model_cost(0, 8, 2, 0, 0, 1, 1, &array, &inv);
  expect(array == 4 + 2 + 2 * 27 + 2 * 16 + (4 + 16) && inv == 100 + 40, "cost uplink 8x2 at D = 4");
  sq_model_cost(1, 64, 16, 0, 0, 1, 1, &array, &inv);
  expect(array == 1024 + 2050 + 3 * 4 * 64 + 20 + (1024 + 16), "cost downlink retry at D = 4");
  sq_model_set_array_dim(16);
}

static uint32_t status_code(const job_t *job, sq_model_result_t *res, int *rc)
{
  *rc = run(&reset_regs, job, res);
  return res->status_word & 0xff;
}

static void test_admission(void)
{
  job_t job;
  sq_model_result_t res;
  sq_model_regs_t regs = reset_regs;
  int rc;
  uint32_t code;

  /* downlink G1 refused on inversion cycles alone */
  sq_model_reset();
  job = default_job();
  job.dir = 1;
  job.mode = 1;
  job.antennas = 64;
  job.layers = 16;
  job.first = 0;
  job.last = 272;
  job.symbols = 9;
  code = status_code(&job, &res, &rc);
  expect(rc == 0 && code == SQ_STATUS_REFUSED && res.status_word == SQ_STATUS_REFUSED &&
             written_outside_status() == 0,
         "admission downlink 64x16 G1 S9 refused");

  job.group_size = 4;
  job.symbols = 12;
  code = status_code(&job, &res, &rc);
  expect(code == SQ_STATUS_REFUSED, "admission downlink 64x16 G4 S12 refused");
  job.group_size = 2;
  job.symbols = 12;
  code = status_code(&job, &res, &rc);
  expect(code == SQ_STATUS_REFUSED, "admission downlink 64x16 G2 S12 refused");
  job.symbols = 11;
  code = status_code(&job, &res, &rc);
  expect(code == SQ_STATUS_REFUSED, "admission downlink 64x16 G2 S11 refused (171136 cycles)");
  job.symbols = 10;
  code = status_code(&job, &res, &rc);
  expect(rc == 0 && code == SQ_STATUS_REFUSED && res.inv_cycles == 2 * 164400,
         "admission downlink 64x16 G2 S10 refused on the inversions of its retries");
  sq_model_set_retry_max(0);
  code = status_code(&job, &res, &rc);
  expect(rc == 0 && code == SQ_STATUS_DONE && res.groups == 137, "admission downlink 64x16 G2 S10 accepted without retries");

  /* exact boundary: a job at exactly 90% of the slot */
  sq_model_reset();
  job = default_job();
  job.antennas = 16;
  job.layers = 2;
  job.first = 0;
  job.symbols = 3;
  for (job.last = 0; job.last < 40; job.last++) {
    sq_model_cost(0, 16, 2, 0, job.last, 1, 3, &res.array_cycles, &res.inv_cycles);
    if (res.array_cycles % 9 == 0)
      break;
  }
  regs.slot_len = (uint32_t)(res.array_cycles * 10 / 9);
  expect(9ull * regs.slot_len == 10 * res.array_cycles && res.array_cycles > res.inv_cycles,
         "admission boundary slot length exact");
  rc = run(&regs, &job, &res);
  expect(rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE, "admission at exactly 90% accepted");
  rc = run(&regs, &job, &res);
  expect(rc == 0 && res.status_word == SQ_STATUS_REFUSED, "admission second job same slot refused");
  job.slot = 1;
  rc = run(&regs, &job, &res);
  expect(rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE, "admission new slot number starts a sum");
  regs.slot_len--;
  sq_model_reset();
  job.slot = 0;
  rc = run(&regs, &job, &res);
  expect(rc == 0 && res.status_word == SQ_STATUS_REFUSED, "admission one cycle over refused");

  /* sums: refused and invalid jobs add nothing */
  sq_model_reset();
  regs = reset_regs;
  regs.slot_len = 1000;
  job = default_job();
  job.antennas = 16;
  job.layers = 2;
  job.first = 0;
  job.last = 0;
  job.symbols = 1;
  job.slot = 7;
  sq_model_cost(0, 16, 2, 0, 0, 1, 1, &res.array_cycles, &res.inv_cycles);
  {
    uint64_t per_job = res.array_cycles, accepted = 0, total = 0;
    int i, ok = 1;
    for (i = 0; i < 60; i++) {
      job_t bad = job;
      bad.group_size = 3;
      rc = run(&regs, &bad, &res);
      ok &= (res.status_word & 0xff) == SQ_STATUS_INVALID;
      rc = run(&regs, &job, &res);
      total += per_job;
      if (10 * total <= 9000) {
        ok &= (res.status_word & 0xff) == SQ_STATUS_DONE;
        accepted++;
      } else {
        ok &= res.status_word == SQ_STATUS_REFUSED;
        total -= per_job;
      }
    }
    expect(ok && accepted == 900 / per_job, "admission slot sum with invalid and refused jobs between");
  }
}

/* memory footprint of an uplink job */

static void test_footprint(void)
{
  job_t job = default_job();
  sq_model_result_t res;
  uint32_t addr, s, k, l, g, groups, expected_bytes = 0, stray = 0, zero_padding = 1;
  int rc;
  uint8_t *expected = calloc(MEM_BYTES, 1);

  srand(11);
  for (addr = H_ADDR; addr < OUT_ADDR; addr++)
    memory.bytes[addr] = (uint8_t)rand();
  for (addr = OUT_ADDR; addr < MEM_BYTES; addr++)
    memory.bytes[addr] = FILL;

  job.antennas = 32;
  job.layers = 3;
  job.group_size = 2;
  job.first = 5;
  job.last = 9;
  job.symbols = 3;
  job.ant_plane_stride = 0x1000;
  job.ant_sym_stride = 0x4000;
  job.lay_sym_stride = 0x2000;
  sq_model_reset();
  rc = run(&reset_regs, &job, &res);
  groups = 3;
  expect(rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE && res.groups == groups &&
             (res.status_word >> 16) == groups && ((res.status_word >> 8) & 0xff) == res.record_flags_or,
         "footprint status word");

  for (s = 0; s < 3; s++)
    for (k = 12 * 5; k < 12 * 10; k++)
      for (l = 0; l < 4; l++)
        for (addr = 0; addr < 4; addr++)
          expected[OUT_ADDR + s * 0x2000 + 4 * (4 * k + l) + addr] = 1;
  for (g = 0; g < groups; g++)
    for (addr = 0; addr < 128; addr++)
      expected[REC_ADDR + 128 * g + addr] = 1;
  for (addr = 0; addr < 4; addr++)
    expected[DESC_ADDR + 0x3c + addr] = 1;

  for (addr = 0; addr < MEM_BYTES; addr++) {
    expected_bytes += expected[addr];
    if (memory.written[addr] != expected[addr])
      stray++;
  }
  expect(stray == 0 && memory.stray == 0, "footprint every byte written once, nothing else");

  for (s = 0; s < 3; s++)
    for (k = 12 * 5; k < 12 * 10; k++)
      if (get32(OUT_ADDR + s * 0x2000 + 4 * (4 * k + 3)) != 0)
        zero_padding = 0;
  expect(zero_padding, "footprint padding layer written as 0");

  for (g = 0; g < groups; g++) {
    uint32_t base = REC_ADDR + 128 * g, word0 = get32(base);
    int zeros = 1;
    for (addr = 0x13; addr < 0x40; addr++)
      zeros &= memory.bytes[base + addr] == 0;
    for (addr = 0x4c; addr < 0x80; addr++)
      zeros &= memory.bytes[base + addr] == 0;
    expect((word0 & 0xffff) == g && ((word0 >> 16) & 0xff) == SQ_STATUS_DONE && (word0 >> 29) == 0 &&
               get32(base + 4) == job.noise && get32(base + 8) == job.tag &&
               (get32(base + 0xc) >> 16) == 0 && zeros,
           "footprint record layout");
  }
  /* outputs and records against the group functions, addressed from the layout tables */
  for (g = 0; g < groups; g++) {
    uint32_t h[32 * 3], w[3 * 32], y[32], x[3], a, p, blocks = g < 2 ? 2 : 1, c;
    uint8_t record[128];
    sq_model_group_t group;
    int same = 1;

    for (p = 0; p < 2; p++)
      for (l = 0; l < 3; l++)
        for (a = 0; a < 16; a++)
          h[(16 * p + a) * 3 + l] = get32(H_ADDR + g * 384 + 4 * (16 * (3 * p + l) + a));
    sq_model_ul_filter(&reset_regs, 0, 32, 3, job.noise, h, w, &group);
    for (s = 0; s < 3; s++)
      for (c = 0; c < 12 * blocks; c++) {
        k = 12 * (5 + 2 * g) + c;
        for (p = 0; p < 2; p++)
          for (a = 0; a < 16; a++)
            y[16 * p + a] = get32(IN_ADDR + s * 0x4000 + p * 0x1000 + 4 * (16 * k + a));
        sq_model_ul_detect(32, 3, w, &group, y, x);
        for (l = 0; l < 3; l++)
          same &= get32(OUT_ADDR + s * 0x2000 + 4 * (4 * k + l)) == x[l];
      }
    sq_model_ul_record(&group, 3, g, job.tag, record);
    same &= memcmp(record, memory.bytes + REC_ADDR + 128 * g, 128) == 0;
    expect(same, "job outputs and record match the group functions");
  }

  (void)expected_bytes;
  free(expected);
}

/* full uplink slot on a memory whose input bytes are a hash of the address */

typedef struct {
  uint8_t desc[64];
  uint64_t writes, outside;
} hashed_t;

static uint8_t hashed_read8(void *ctx, uint64_t addr)
{
  hashed_t *h = ctx;
  uint64_t x;
  if (addr >= DESC_ADDR && addr < DESC_ADDR + 64)
    return h->desc[addr - DESC_ADDR];
  x = addr * 0x9e3779b97f4a7c15ull;
  x ^= x >> 29;
  /* small channel values keep the Gram matrices well conditioned */
  if (addr < IN_ADDR)
    return (uint8_t)((addr & 1) ? ((x >> 40) & 1 ? 0xff : 0x00) : (x >> 32));
  return (uint8_t)(x >> 32);
}

static void hashed_write8(void *ctx, uint64_t addr, uint8_t value)
{
  hashed_t *h = ctx;
  (void)value;
  h->writes++;
  if (addr < OUT_ADDR && (addr < DESC_ADDR + 0x3c || addr >= DESC_ADDR + 0x40))
    h->outside++;
}

static void test_full_slot(void)
{
  static hashed_t hashed;
  sq_model_mem_t full = {hashed_read8, hashed_write8, &hashed};
  job_t job = default_job();
  sq_model_result_t res;
  uint8_t record[128];
  int rc, i;

  job.antennas = 64;
  job.layers = 8;
  job.first = 0;
  job.last = 272;
  job.symbols = 12;
  job.noise = 0x38000000u;
  job.out = 0x10000000u;
  job.rec = 0x20000000u;
  job.ant_plane_stride = 0x40000u;
  job.ant_sym_stride = 0x100000u;
  job.lay_sym_stride = 0x40000u;
  post(&job);
  memcpy(hashed.desc, memory.bytes + DESC_ADDR, 64);
  sq_model_reset();
  rc = sq_model_run_job(&reset_regs, &full, DESC_ADDR, &res);
  expect(rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE && res.groups == 273 &&
             res.array_cycles == 108654 + 273 * 48 && res.inv_cycles == 273 * 280 + 43680,
         "full uplink slot 64x8 273 groups 12 symbols");
  expect(hashed.writes == 12ull * 273 * 12 * 8 * 4 + 273 * 128 + 4 && hashed.outside == 0,
         "full uplink slot write count");

  sq_model_stub_record(0x1ff, SQ_STATUS_ABORTED, 0xcafef00du, record);
  rc = record[0] == 0xff && record[1] == 0x01 && record[2] == SQ_STATUS_ABORTED && record[3] == 0 &&
       record[8] == 0x0d && record[11] == 0xca;
  for (i = 4; i < 128; i++)
    if (i < 8 || i > 11)
      rc &= record[i] == 0;
  expect(rc, "stub record layout");
}

/* retry allowance: a job takes at most RETRY_MAX retries, granted in group order */

#define RETRY_GROUPS 10

static const int failing[] = {1, 3, 4, 6, 8};

static void retry_inputs(void)
{
  uint32_t addr, g, a;

  srand(23);
  for (addr = H_ADDR; addr < H_ADDR + 256 * RETRY_GROUPS; addr++)
    memory.bytes[addr] = (uint8_t)rand();
  for (addr = IN_ADDR; addr < IN_ADDR + 0x10000; addr++)
    memory.bytes[addr] = (uint8_t)rand();

  /* layer 1 copies layer 0 in the failing groups, group 5 is all zero */
  for (g = 0; g < sizeof failing / sizeof failing[0]; g++)
    for (a = 0; a < 16; a++)
      put32(H_ADDR + 256 * (uint32_t)failing[g] + 4 * (16 + a), get32(H_ADDR + 256 * (uint32_t)failing[g] + 4 * a));
  memset(memory.bytes + H_ADDR + 256 * 5, 0, 256);
}

/* flags of every record; returns the number of retried and of denied groups */
static void retry_flags(uint32_t *flags, int *retried, int *denied)
{
  int g;

  *retried = 0;
  *denied = 0;
  for (g = 0; g < RETRY_GROUPS; g++) {
    flags[g] = get32(REC_ADDR + 128 * (uint32_t)g) >> 24;
    *retried += (flags[g] & SQ_FLAG_RETRIED) != 0;
    *denied += (flags[g] & SQ_FLAG_RETRY_DENIED) != 0;
  }
}

static void test_retry_allowance(void)
{
  job_t job = default_job();
  sq_model_result_t res;
  uint64_t base_array, base_inv, retry_array, retry_inv;
  uint32_t flags[RETRY_GROUPS], retry_max, g;
  int rc, retried, denied, ok;
  char name[96];

  job.mode = 1;
  job.last = RETRY_GROUPS - 1;
  job.symbols = 1;
  retry_inputs();
  sq_model_retry_cost(0, 16, 4, &retry_array, &retry_inv);
  sq_model_set_retry_max(0);
  sq_model_cost(0, 16, 4, 0, RETRY_GROUPS - 1, 1, 1, &base_array, &base_inv);

  for (retry_max = 0; retry_max <= 6; retry_max++) {
    uint32_t grants = retry_max < 5 ? retry_max : 5, allowance = retry_max < 10 ? retry_max : 10;
    uint32_t want_or = SQ_FLAG_SINGULAR | SQ_FLAG_REF_FLOOR;

    sq_model_reset();
    sq_model_set_retry_max(retry_max);
    rc = run(&reset_regs, &job, &res);
    retry_flags(flags, &retried, &denied);

    /* the first failures up to the allowance are retried, the later ones denied */
    ok = rc == 0 && (res.status_word & 0xff) == SQ_STATUS_DONE;
    for (g = 0; g < 5; g++) {
      uint32_t at = (uint32_t)failing[g];
      ok &= flags[at] == (g < grants ? SQ_FLAG_RETRIED : SQ_FLAG_SINGULAR | SQ_FLAG_RETRY_DENIED);
    }
    ok &= flags[5] == (SQ_FLAG_SINGULAR | SQ_FLAG_REF_FLOOR);
    ok &= flags[0] == 0 && flags[2] == 0 && flags[7] == 0 && flags[9] == 0;
    want_or |= grants ? SQ_FLAG_RETRIED : 0;
    want_or |= grants < 5 ? SQ_FLAG_RETRY_DENIED | SQ_FLAG_SINGULAR : 0;
    ok &= ((res.status_word >> 8) & 0xff) == want_or;
    snprintf(name, sizeof name, "retry allowance %u: %d retried, %d denied", retry_max, retried, denied);
    expect(ok && retried == (int)grants && denied == 5 - (int)grants, name);

    snprintf(name, sizeof name, "retry allowance %u: cost charges %u retries", retry_max, allowance);
    expect(res.array_cycles == base_array + allowance * retry_array &&
               res.inv_cycles == base_inv + allowance * retry_inv,
           name);
  }

  /* a denied group keeps its first loading and delivers zeros, a granted one is the group function */
  sq_model_reset();
  sq_model_set_retry_max(2);
  rc = run(&reset_regs, &job, &res);
  ok = rc == 0;
  for (g = 0; g < 5; g++) {
    uint32_t base = REC_ADDR + 128 * (uint32_t)failing[g], k, s, addr;
    if (g < 2)
      continue;
    ok &= get32(base + 4) == 0 && get32(base + 0x0c) == 0;
    for (k = 0; k < 4; k++)
      ok &= memory.bytes[base + 0x10 + k] == 18 && get32(base + 0x40 + 4 * k) == 0;
    for (s = 0; s < 1; s++)
      for (addr = 0; addr < 12 * 4 * 4; addr++)
        ok &= memory.bytes[OUT_ADDR + 4 * 4 * 12 * (uint32_t)failing[g] + addr] == 0;
  }
  expect(ok, "retry denied: first loading, zero factors and outputs");
  {
    uint32_t h[16 * 4], w[4 * 16], a, l;
    uint8_t record[128];
    sq_model_group_t group;

    for (l = 0; l < 4; l++)
      for (a = 0; a < 16; a++)
        h[a * 4 + l] = get32(H_ADDR + 256 * 3 + 4 * (16 * l + a));
    sq_model_ul_filter(&reset_regs, 1, 16, 4, job.noise, h, w, &group);
    sq_model_ul_record(&group, 4, 3, job.tag, record);
    expect(group.flags == SQ_FLAG_RETRIED && memcmp(record, memory.bytes + REC_ADDR + 128 * 3, 128) == 0,
           "retry granted: record of the group function");
  }

  /* only bits 8:0 of the register count, and a reset restores 511 */
  sq_model_reset();
  sq_model_set_retry_max(0x600);
  rc = run(&reset_regs, &job, &res);
  retry_flags(flags, &retried, &denied);
  expect(rc == 0 && retried == 0 && denied == 5 && res.array_cycles == base_array,
         "retry allowance takes bits 8:0");
  sq_model_reset();
  rc = run(&reset_regs, &job, &res);
  retry_flags(flags, &retried, &denied);
  expect(rc == 0 && retried == 5 && denied == 0 && res.inv_cycles == base_inv + 10 * retry_inv,
         "retry allowance 511 after reset");
}

int main(void)
{
  test_field_checks();
  test_cost();
  test_admission();
  test_footprint();
  test_full_slot();
  test_retry_allowance();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
