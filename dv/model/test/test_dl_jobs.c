#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sq_model.h"

#define MEM_BYTES (1u << 23)
#define DESC_ADDR 0x1000u
#define H_ADDR 0x10000u
#define IN_ADDR 0x200000u
#define OUT_ADDR 0x400000u
#define REC_ADDR 0x300000u
#define OUT_SYM_STRIDE 0x100000u
#define OUT_PLANE_STRIDE 0x40000u
#define IN_SYM_STRIDE 0x20000u

typedef struct {
  uint8_t bytes[MEM_BYTES];
  uint8_t written[MEM_BYTES];
  uint8_t expected[MEM_BYTES];
  long stray;
} memory_t;

static memory_t memory;
static int passed, failed;
static uint32_t seed = 12345;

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
  if (m->written[addr] < 255)
    m->written[addr]++;
}

static const sq_model_mem_t mem = {read8, write8, &memory};
static const sq_model_regs_t reset_regs = {SQ_SLOT_LEN_RESET, SQ_PIVOT_THRESH_RESET, SQ_RETRY_LOAD_RESET,
                                           SQ_MMSE_FLOOR_RESET, SQ_REF_FLOOR_RESET};

static void expect(int condition, const char *name)
{
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s\n", name);
  }
}

static uint32_t next_random(void)
{
  seed = seed * 1664525u + 1013904223u;
  return seed >> 8;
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

static uint32_t random_word(int amplitude)
{
  int re = (int)(next_random() % (uint32_t)(2 * amplitude + 1)) - amplitude;
  int im = (int)(next_random() % (uint32_t)(2 * amplitude + 1)) - amplitude;
  return (uint32_t)(uint16_t)re | ((uint32_t)(uint16_t)im << 16);
}

typedef struct {
  int mode, antennas, layers, group_size, symbols, slot, first, last;
  uint32_t rho, tag;
} job_t;

static void post(const job_t *job)
{
  uint32_t ctrl = 1u | ((uint32_t)job->mode << 1) | ((uint32_t)job->antennas << 4) |
                  ((uint32_t)job->layers << 11) | ((uint32_t)job->group_size << 16) |
                  ((uint32_t)job->symbols << 20) | ((uint32_t)job->slot << 24);
  put32(DESC_ADDR, ctrl);
  put32(DESC_ADDR + 0x04, (uint32_t)job->first | ((uint32_t)job->last << 16));
  put32(DESC_ADDR + 0x08, job->rho);
  put32(DESC_ADDR + 0x0c, job->tag);
  put32(DESC_ADDR + 0x10, H_ADDR);
  put32(DESC_ADDR + 0x14, 0);
  put32(DESC_ADDR + 0x18, IN_ADDR);
  put32(DESC_ADDR + 0x1c, 0);
  put32(DESC_ADDR + 0x20, OUT_ADDR);
  put32(DESC_ADDR + 0x24, 0);
  put32(DESC_ADDR + 0x28, REC_ADDR);
  put32(DESC_ADDR + 0x2c, 0);
  put32(DESC_ADDR + 0x30, OUT_SYM_STRIDE);
  put32(DESC_ADDR + 0x34, OUT_PLANE_STRIDE);
  put32(DESC_ADDR + 0x38, IN_SYM_STRIDE);
  put32(DESC_ADDR + 0x3c, 0);
}

static int run(const sq_model_regs_t *regs, const job_t *job, sq_model_result_t *res)
{
  post(job);
  memset(memory.written, 0, sizeof memory.written);
  memory.stray = 0;
  return sq_model_run_job(regs, &mem, DESC_ADDR, res);
}

static int layer_slots(int layers)
{
  int slots = 4;
  while (slots < layers)
    slots <<= 1;
  return slots;
}

/* padding slots of s hold larger values, so a job that used them would differ from the group functions */
static void fill_inputs(const job_t *job, int zero_group)
{
  int groups = (job->last - job->first + job->group_size) / job->group_size;
  uint64_t block = (4ull * (uint64_t)job->antennas * (uint64_t)job->layers + 63) / 64 * 64, addr;
  int g, s, k, i, slots = layer_slots(job->layers);

  for (g = 0; g < groups; g++)
    for (addr = 0; addr < block; addr += 4)
      put32(H_ADDR + (uint64_t)g * block + addr, g == zero_group ? 0 : random_word(3000));
  for (s = 0; s < job->symbols; s++)
    for (k = 12 * job->first; k < 12 * (job->last + 1); k++)
      for (i = 0; i < slots; i++)
        put32(IN_ADDR + (uint64_t)s * IN_SYM_STRIDE + 4ull * ((uint64_t)slots * (uint64_t)k + (uint64_t)i),
              random_word(i < job->layers ? 8000 : 32767));
}

/* expected footprint and values from the group functions */
static void expect_job(const job_t *job, uint32_t *flags_or)
{
  int groups = (job->last - job->first + job->group_size) / job->group_size;
  int plane_ant = job->antennas < 16 ? job->antennas : 16, planes = job->antennas / plane_ant;
  int slots = layer_slots(job->layers), g, s, c, p, a, l;
  uint64_t block = (4ull * (uint64_t)job->antennas * (uint64_t)job->layers + 63) / 64 * 64;
  uint32_t h[64 * 16], w[64 * 16], sym[16], z[64];
  uint8_t record[128];
  sq_model_dl_group_t group;

  memset(memory.expected, 0, sizeof memory.expected);
  *flags_or = 0;
  for (g = 0; g < groups; g++) {
    int first_block = job->first + g * job->group_size;
    int blocks = job->last - first_block + 1 < job->group_size ? job->last - first_block + 1 : job->group_size;

    for (p = 0; p < planes; p++)
      for (l = 0; l < job->layers; l++)
        for (a = 0; a < plane_ant; a++)
          h[(p * plane_ant + a) * job->layers + l] =
              get32(H_ADDR + (uint64_t)g * block + 4ull * (uint64_t)(plane_ant * (job->layers * p + l) + a));
    sq_model_dl_filter(&reset_regs, job->mode, job->antennas, job->layers, job->rho, h, w, &group);
    *flags_or |= group.flags;

    for (s = 0; s < job->symbols; s++)
      for (c = 0; c < 12 * blocks; c++) {
        uint64_t k = 12ull * (uint64_t)first_block + (uint64_t)c;
        for (l = 0; l < job->layers; l++)
          sym[l] = get32(IN_ADDR + (uint64_t)s * IN_SYM_STRIDE + 4ull * ((uint64_t)slots * k + (uint64_t)l));
        sq_model_dl_precode(job->antennas, job->layers, w, sym, z);
        for (p = 0; p < planes; p++)
          for (a = 0; a < plane_ant; a++) {
            uint64_t addr = OUT_ADDR + (uint64_t)s * OUT_SYM_STRIDE + (uint64_t)p * OUT_PLANE_STRIDE +
                            4ull * ((uint64_t)plane_ant * k + (uint64_t)a);
            memory.expected[addr] = 1;
            memory.expected[addr + 1] = 1;
            memory.expected[addr + 2] = 1;
            memory.expected[addr + 3] = 1;
            put32(addr, z[p * plane_ant + a]);
          }
      }

    sq_model_dl_record(&group, job->layers, (uint32_t)g, job->tag, record);
    for (a = 0; a < 128; a++) {
      memory.bytes[REC_ADDR + 128ull * (uint64_t)g + (uint64_t)a] = record[a];
      memory.expected[REC_ADDR + 128ull * (uint64_t)g + (uint64_t)a] = 1;
    }
  }
  for (a = 0; a < 4; a++)
    memory.expected[DESC_ADDR + 0x3c + (uint64_t)a] = 1;
}

/* runs the job, then compares footprint and values against the group functions */
static void footprint_case(const char *label, const job_t *job, int zero_group)
{
  static uint8_t image[MEM_BYTES];
  sq_model_result_t res;
  uint32_t flags_or, addr;
  long missing = 0, extra = 0, twice = 0, differ = 0;
  int groups = (job->last - job->first + job->group_size) / job->group_size, rc;
  char name[160];

  fill_inputs(job, zero_group);
  memset(memory.bytes + OUT_ADDR, 0x5a, MEM_BYTES - OUT_ADDR);
  memset(memory.bytes + REC_ADDR, 0x5a, 0x10000);
  rc = run(&reset_regs, job, &res);
  memcpy(image, memory.bytes, MEM_BYTES);

  expect_job(job, &flags_or);
  for (addr = 0; addr < MEM_BYTES; addr++) {
    if (memory.expected[addr] && !memory.written[addr])
      missing++;
    if (!memory.expected[addr] && memory.written[addr])
      extra++;
    if (memory.written[addr] > 1)
      twice++;
    if (memory.expected[addr] && addr != DESC_ADDR + 0x3c && (addr < DESC_ADDR + 0x3c || addr >= DESC_ADDR + 0x40) &&
        image[addr] != memory.bytes[addr])
      differ++;
  }

  snprintf(name, sizeof name, "%s footprint (missing %ld, extra %ld, twice %ld, stray %ld)", label, missing,
           extra, twice, memory.stray);
  expect(rc == 0 && missing == 0 && extra == 0 && twice == 0 && memory.stray == 0, name);
  snprintf(name, sizeof name, "%s values against the group functions (%ld bytes differ)", label, differ);
  expect(differ == 0, name);
  snprintf(name, sizeof name, "%s status word", label);
  expect(res.status_word == (SQ_STATUS_DONE | ((flags_or & 0xffu) << 8) | ((uint32_t)groups << 16)) &&
             get32(DESC_ADDR + 0x3c) == res.status_word && res.groups == (uint32_t)groups,
         name);
}

static void test_footprint(void)
{
  job_t job = {2, 32, 5, 4, 2, 0, 268, 272, 0x3a000000u, 0xd1d1d1d1u};
  int i, layers_ok = 1;

  sq_model_reset();
  footprint_case("32x5 RZF G4 blocks 268-272", &job, -1);

  job = (job_t){1, 8, 1, 2, 3, 1, 0, 2, 0, 0x0000beefu};
  footprint_case("8x1 ZF G2 blocks 0-2", &job, -1);

  job = (job_t){1, 64, 16, 1, 1, 2, 10, 12, 0, 0x64161616u};
  footprint_case("64x16 ZF G1 blocks 10-12 with an all-zero group", &job, 1);
  expect((get32(REC_ADDR + 128) >> 24) == (SQ_FLAG_SINGULAR | SQ_FLAG_REF_FLOOR) &&
             (get32(DESC_ADDR + 0x3c) >> 8 & 0xffu) == (SQ_FLAG_SINGULAR | SQ_FLAG_REF_FLOOR),
         "all-zero ZF group flags in its record and the status word");
  for (i = 0; i < 16; i++)
    layers_ok &= (int8_t)memory.bytes[REC_ADDR + 128 + 0x10 + (unsigned)i] == 15 &&
                 get32(REC_ADDR + 128 + 0x40 + 4u * (unsigned)i) == 0;
  expect(layers_ok, "all-zero ZF group record has shift 15 and zero scales");

  job = (job_t){2, 16, 3, 1, 1, 3, 5, 5, 0x38000000u, 0x0000cafeu};
  footprint_case("16x3 RZF one group", &job, -1);
}

static void test_record_layout(void)
{
  sq_model_dl_group_t group;
  uint8_t record[128];
  int i, ok = 1;

  memset(&group, 0, sizeof group);
  group.flags = SQ_FLAG_RETRIED | SQ_FLAG_LAYER_FLOOR;
  group.lambda = 0x3c800000u;
  group.floor_mask = 0x4u;
  for (i = 0; i < 16; i++) {
    group.filter_shift[i] = (int8_t)(i - 5);
    group.scale[i] = 0x3f000000u + (uint32_t)i;
  }
  sq_model_dl_record(&group, 3, 0x1234u, 0xabcdef01u, record);

  ok &= record[0] == 0x34 && record[1] == 0x12 && record[2] == SQ_STATUS_DONE && record[3] == 0x09;
  ok &= record[4] == 0x00 && record[5] == 0x00 && record[6] == 0x80 && record[7] == 0x3c;
  ok &= record[8] == 0x01 && record[11] == 0xab && record[12] == 0x04 && record[13] == 0;
  for (i = 0; i < 16; i++)
    ok &= record[0x10 + i] == (i < 3 ? (uint8_t)(i - 5) : 0);
  for (i = 0x20; i < 0x40; i++)
    ok &= record[i] == 0;
  for (i = 0; i < 16; i++) {
    uint32_t value = (uint32_t)record[0x40 + 4 * i] | ((uint32_t)record[0x41 + 4 * i] << 8) |
                     ((uint32_t)record[0x42 + 4 * i] << 16) | ((uint32_t)record[0x43 + 4 * i] << 24);
    ok &= value == (i < 3 ? 0x3f000000u + (uint32_t)i : 0);
  }
  expect(ok, "downlink record layout");
}

/* every job here may take a retry per group of one Gram pass, 16 cycles and one inversion; at
   D = 16 precoding is charged in whole windows of 16 elements (32 at N = 8) per group. Below 16
   layers a group is charged its read-out, 2 L^2 + 8 L + 112 cycles with its norm pass and two
   commands ahead of it (a 64 x 1 group 2 + 8 + 112 + 19 + 2 * 19 = 179). */
static void test_cost(void)
{
  uint64_t array, inv;

  sq_model_reset();
  sq_model_cost(1, 64, 16, 0, 272, 1, 12, &array, &inv);
  expect(array == 273ull * (64 + 128 + 9 * 64 + 20) + 273ull * (64 + 16) && inv == 546ull * 1200,
         "cost 64x16 G1 S12 is 788 and 1200 per group and a retry per group");
  sq_model_cost(1, 64, 4, 0, 0, 1, 1, &array, &inv);
  expect(array == 16 + 2 * (3 * 4 + 16) + 4 * 16 + 20 + (16 + 16) && inv == 260 + 80, "cost 64x4 one block one symbol");
  sq_model_cost(1, 64, 1, 0, 0, 1, 1, &array, &inv);
  expect(array == 16 + 2 * (3 + 16) + 4 * 16 + 20 + (16 + 16) && inv == 179 + 20, "cost 64x1 one block one symbol");
  sq_model_cost(1, 64, 8, 0, 0, 1, 1, &array, &inv);
  expect(array == 32 + 2 * (24 + 16) + 4 * 16 + 20 + (32 + 16) && inv == 424 + 160, "cost 64x8 Gram above the drain");
  sq_model_cost(1, 32, 12, 0, 0, 1, 1, &array, &inv);
  expect(array == 32 + 2 * (12 + 16) + 2 * 16 + 20 + (32 + 16) && inv == 616 + (75 * 1728 + 255) / 256,
         "cost 32x12 Gram of N");
  sq_model_cost(1, 8, 8, 0, 0, 1, 1, &array, &inv);
  expect(array == 16 + 32 + 16 + 20 + (16 + 16) && inv == 352 + 160, "cost 8x8 square");
  sq_model_cost(1, 8, 2, 0, 0, 1, 7, &array, &inv);
  expect(array == 16 + 32 + 3 * 16 + 20 + (16 + 16), "cost 8x2 seven symbols");
  sq_model_cost(1, 16, 16, 0, 4, 2, 3, &array, &inv);
  expect(array == 2 * (16 + 32 + 5 * 16 + 20) + (16 + 32 + 3 * 16 + 20) + 3 * (16 + 16) && inv == 6 * 1200,
         "cost 16x16 partial group");

  /* layout size: folded passes, no charge for the last window */
  sq_model_set_array_dim(4);
  expect(sq_model_dl_group_cost(64, 16, 144, 1) == 1024 + 2050 + 36 * 256 + 20, "cost 64x16 G1 S12 at D = 4");
  expect(sq_model_dl_group_cost(64, 16, 144, 0) == 12310, "cost 64x16 G1 S12 at D = 4 before the last group");
  expect(sq_model_dl_group_cost(8, 1, 12, 1) == 4 + 4 + 2 * 16 + 20, "cost 8x1 one block one symbol at D = 4");
  expect(sq_model_dl_group_cost(16, 16, 72, 0) == 256 + 514 + 18 * 64 + 20 &&
             sq_model_dl_group_cost(16, 16, 36, 1) == 256 + 514 + 9 * 64 + 20,
         "cost 16x16 full and partial group at D = 4");
  expect(sq_model_dl_group_cost(32, 5, 12, 1) == 3 * 2 * 17 + 2 * (2 * 3 * 5 * 2 + 1) + 3 * 2 * 20 + 20,
         "cost 32x5 Gram folds at D = 4");
  expect(sq_model_dl_group_cost(8, 8, 24, 0) == 4 * 8 + 2 * (4 * 8 + 1) + 3 * 32 + 20, "cost 8x8 at D = 4");
  expect(sq_model_dl_group_cost(64, 2, 24, 0) == 4 * 4 + 2 * (2 * 2 * 4 + 1) + 6 * 4 * 16 + 20,
         "cost 64x2 one quadrant Gram, short precoding commands at D = 4");
  sq_model_cost(1, 16, 16, 0, 4, 2, 3, &array, &inv);
  expect(array >= 2 * (256 + 514 + 18 * 64 + 20) + (256 + 514 + 9 * 64 + 20), "job cost at D = 4 holds its groups");
  sq_model_set_array_dim(16);
  expect(sq_model_dl_group_cost(64, 16, 144, 1) == 788 && sq_model_dl_group_cost(64, 16, 144, 0) == 788,
         "group cost at D = 16 the same for the last group");
}

static uint32_t admit(int group_size, int symbols, int last, uint32_t retry_max, sq_model_result_t *res)
{
  job_t job = {1, 64, 16, 0, 0, 0, 0, 0, 0, 1};
  int rc;

  job.group_size = group_size;
  job.symbols = symbols;
  job.last = last;
  memset(memory.bytes + H_ADDR, 0, IN_ADDR - H_ADDR);
  sq_model_reset();
  sq_model_set_retry_max(retry_max);
  rc = run(&reset_regs, &job, res);
  return rc == 0 ? res->status_word & 0xffu : 0;
}

static void test_boundaries(void)
{
  sq_model_result_t res;
  uint32_t code;

  /* with RETRY_MAX at its reset value every group may retry, 80 array and 1,200 inversion cycles */
  code = admit(1, 14, 68, 511, &res);
  expect(code == SQ_STATUS_DONE && res.groups == 69 && res.inv_cycles == 165600 &&
             res.array_cycles == 69 * (64 + 128 + 11 * 64 + 20) + 69 * 80,
         "admission 64x16 G1 69 groups S14 accepted");
  code = admit(1, 1, 69, 511, &res);
  expect(code == SQ_STATUS_REFUSED && res.inv_cycles == 168000, "admission 64x16 G1 70 groups refused");
  code = admit(2, 10, 272, 511, &res);
  expect(code == SQ_STATUS_REFUSED && res.inv_cycles == 328800, "admission 64x16 G2 S10 refused on inversion cycles");
  code = admit(4, 11, 272, 511, &res);
  expect(code == SQ_STATUS_DONE && res.groups == 69 && res.array_cycles == 164340 && res.inv_cycles == 165600,
         "admission 64x16 G4 S11 accepted");
  code = admit(4, 12, 272, 511, &res);
  expect(code == SQ_STATUS_REFUSED && res.array_cycles == 177396, "admission 64x16 G4 S12 refused");

  /* without retries the boundaries of the groups alone */
  code = admit(1, 14, 137, 0, &res);
  expect(code == SQ_STATUS_DONE && res.groups == 138 && res.inv_cycles == 165600 && res.array_cycles == 126408,
         "admission 64x16 G1 138 groups S14 accepted without retries");
  code = admit(1, 1, 138, 0, &res);
  expect(code == SQ_STATUS_REFUSED && res.inv_cycles == 166800, "admission 64x16 G1 139 groups refused without retries");
  code = admit(2, 10, 272, 0, &res);
  expect(code == SQ_STATUS_DONE && res.groups == 137 && res.array_cycles == 160116 && res.inv_cycles == 164400,
         "admission 64x16 G2 S10 accepted without retries");
  code = admit(2, 11, 272, 0, &res);
  expect(code == SQ_STATUS_REFUSED && res.array_cycles == 177588, "admission 64x16 G2 S11 refused without retries");
  sq_model_reset();
}

/* three failing groups of six with RETRY_MAX 1: the first is retried, the others are denied */
static void test_retry_allowance(void)
{
  job_t job = {1, 16, 4, 1, 1, 0, 0, 5, 0, 0x0000d00du};
  sq_model_result_t res;
  uint64_t base_array, base_inv, retry_array, retry_inv;
  int failing[3] = {1, 2, 4}, i, g, a, k, rc, ok = 1, zeros = 1;

  fill_inputs(&job, -1);
  for (i = 0; i < 3; i++)
    for (a = 0; a < 16; a++)
      put32(H_ADDR + 256ull * (uint64_t)failing[i] + 4ull * (uint64_t)(16 + a),
            get32(H_ADDR + 256ull * (uint64_t)failing[i] + 4ull * (uint64_t)a));

  sq_model_reset();
  sq_model_set_retry_max(0);
  sq_model_cost(1, 16, 4, 0, 5, 1, 1, &base_array, &base_inv);
  sq_model_retry_cost(1, 16, 4, &retry_array, &retry_inv);
  sq_model_set_retry_max(1);
  rc = run(&reset_regs, &job, &res);

  for (g = 0; g < 6; g++) {
    uint32_t flags = get32(REC_ADDR + 128ull * (uint64_t)g) >> 24, want = 0;
    if (g == 1)
      want = SQ_FLAG_RETRIED;
    if (g == 2 || g == 4)
      want = SQ_FLAG_SINGULAR | SQ_FLAG_RETRY_DENIED;
    ok &= flags == want;
  }
  expect(rc == 0 && ok && ((res.status_word >> 8) & 0xffu) == (SQ_FLAG_RETRIED | SQ_FLAG_SINGULAR | SQ_FLAG_RETRY_DENIED),
         "downlink retry allowance 1: group 1 retried, groups 2 and 4 denied");
  expect(res.array_cycles == base_array + retry_array && res.inv_cycles == base_inv + retry_inv &&
             retry_array == 16 + 16 && retry_inv == 80,
         "downlink retry allowance 1: cost charges one retry");

  /* denied groups: ZF loading 0, shift 15, zero scales and zero antenna samples */
  for (i = 1; i < 3; i++) {
    uint64_t base = REC_ADDR + 128ull * (uint64_t)failing[i];
    zeros &= get32(base + 4) == 0 && get32(base + 0x0c) == 0;
    for (k = 0; k < 4; k++)
      zeros &= memory.bytes[base + 0x10 + (uint64_t)k] == 15 && get32(base + 0x40 + 4ull * (uint64_t)k) == 0;
    for (k = 0; k < 12; k++)
      for (a = 0; a < 16; a++)
        zeros &= get32(OUT_ADDR + 4ull * (uint64_t)(16 * (12 * failing[i] + k) + a)) == 0;
  }
  expect(zeros, "downlink retry denied: first loading, zero scales and outputs");
  sq_model_reset();
}

int main(void)
{
  test_record_layout();
  test_cost();
  test_footprint();
  test_boundaries();
  test_retry_allowance();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
