#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sq_regs.h"
#include "sq_tb_tests.h"

#define RING_LOG2 4
#define CYCLE_TARGET 110592u
#define MAX_JOBS 40

static uint64_t ring_base;

/* job shapes that fit the array, the layout size D = 4 runs only N = 8 with L <= 2 */
static int mid_antennas(void) { return tb_dim < 16 ? 8 : 16; }
static int mid_layers(void) { return tb_dim < 16 ? 2 : 4; }
static const tb_bus_cfg_t bus_default = {200, 70, 70, 70, 70, 70};
static const tb_bus_cfg_t bus_heavy = {200, 15, 15, 15, 20, 20};
/* the target is stated for latency alone, so nothing else throttles the bus */
static const tb_bus_cfg_t bus_latency_only = {200, 100, 100, 100, 100, 100};

/* common steps */
static void bring_up(unsigned ring_log2) {
  tb_reset(8);
  sb_reset();
  tb_err_clear();
  tb_alloc_reset();
  tb_regs = (sq_model_regs_t){SQ_SLOT_LEN_RESET, SQ_PIVOT_THRESH_RESET, SQ_RETRY_LOAD_RESET, SQ_MMSE_FLOOR_RESET,
                              SQ_REF_FLOOR_RESET};
  ring_base = tb_alloc(64ull << ring_log2);
  sq_drv_init();
  sq_drv_ring_setup(ring_base, ring_log2);
  sq_drv_enable(1);
}

static void set_param(uint32_t reg, uint32_t value) {
  sq_drv_write(reg, value);
  if (reg == SQ_REG_SLOT_LEN) tb_regs.slot_len = value;
  if (reg == SQ_REG_PIVOT_THRESH) tb_regs.pivot_thresh = value;
  if (reg == SQ_REG_RETRY_LOAD) tb_regs.retry_load = value;
  if (reg == SQ_REG_MMSE_FLOOR) tb_regs.mmse_floor = value;
  if (reg == SQ_REG_REF_FLOOR) tb_regs.ref_floor = value;
}

static unsigned ring_free(void) {
  unsigned size = 1u << sq_drv_ring.log2;
  unsigned used = (sq_drv_ring.head - sq_drv_tail()) & (size - 1);
  return size - 1 - used;
}

static void post(tb_job_t *job) {
  job->desc = job->use_raw ? sq_drv_post_raw(job->raw) : sq_drv_post(&job->d);
  sb_predict(job);
  job->cost_array = tb_job_expected_cost(job, &job->cost_inv);
}

static uint64_t job_budget(const tb_job_t *jobs, int count) {
  uint64_t cycles = 20000;
  for (int i = 0; i < count; i++) cycles += 4 * (jobs[i].cost_array + jobs[i].cost_inv) + 20000;
  return cycles;
}

/* waits until the ring is empty, returns the interrupt bits seen or -1 */
static int wait_ring(uint64_t max_cycles, uint64_t *irq_cycle) {
  uint64_t start = tb_cycle();
  int seen = 0;
  while (tb_cycle() - start < max_cycles) {
    uint32_t irq_status;
    int waited = sq_drv_wait_irq((uint32_t)(max_cycles - (tb_cycle() - start)) + 1, &irq_status);
    if (waited < 0) break;
    if (irq_cycle && !seen) *irq_cycle = tb_cycle();
    seen |= (int)irq_status;
    unsigned tail = sq_drv_tail();
    tb_info("interrupt 0x%x, RING_TAIL %u", irq_status, tail);
    if (tail == sq_drv_ring.head) {
      uint32_t late = sq_drv_read(SQ_REG_IRQ_STATUS);
      sq_drv_write(SQ_REG_IRQ_STATUS, late);
      return seen | (int)late;
    }
  }
  tb_fail("ring did not drain within %llu cycles (tail %u head %u, STATUS 0x%x)", (unsigned long long)max_cycles,
          sq_drv_tail(), sq_drv_ring.head, sq_drv_read(SQ_REG_STATUS));
  return -1;
}

static void check_last(const tb_job_t *job) {
  uint32_t status = sq_drv_read(SQ_REG_LAST_STATUS);
  uint32_t tag = sq_drv_read(SQ_REG_LAST_TAG);
  if (job->predicted && status != job->res.status_word)
    tb_fail("LAST_STATUS 0x%08x, model 0x%08x", status, job->res.status_word);
  if (tag != job->d.tag) tb_fail("LAST_TAG 0x%08x, expected 0x%08x", tag, job->d.tag);
}

static int expected_irq(const tb_job_t *jobs, int count) {
  int bits = 0;
  for (int i = 0; i < count; i++) bits |= (jobs[i].res.status_word & SQ_DSTAT_CODE_MASK) == SQ_STATUS_DONE ? SQ_IRQ_DONE : SQ_IRQ_FAIL;
  return bits;
}

/* posts a batch that fits the ring, runs it and checks every byte */
static void run_batch(tb_job_t *jobs, int count, const char *label) {
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  unsigned first_entry = sq_drv_ring.head;
  sq_drv_write(SQ_REG_IRQ_STATUS, SQ_IRQ_MASK);
  for (int i = 0; i < count; i++) post(&jobs[i]);
  uint64_t start = tb_cycle(), irq_at = 0;
  sq_drv_kick();
  int seen = wait_ring(job_budget(jobs, count), &irq_at);
  if (seen < 0) {
    int stuck = (int)((sq_drv_tail() - first_entry) & ((1u << sq_drv_ring.log2) - 1));
    if (stuck < count) {
      const sq_drv_job_t *d = &jobs[stuck].d;
      int records = 0;
      for (int g = 0; g < jobs[stuck].groups; g++) records += tb_map_count(&tb_mem, d->rec + 128ull * g) != 0;
      tb_fail("%s: job %d did not complete (mode %d N=%d L=%d PRB %d-%d G=%d S=%d), %d of %d records written", label,
              stuck, d->mode, d->antennas, d->layers, d->first, d->last, d->group, d->symbols, records, jobs[stuck].groups);
    }
    sb_check_writes_inside(jobs, count);
    return;
  }
  if (seen != expected_irq(jobs, count)) tb_fail("%s: interrupt status 0x%x, expected 0x%x", label, seen, expected_irq(jobs, count));
  check_last(&jobs[count - 1]);
  uint32_t job_cycles = sq_drv_read(SQ_REG_JOB_CYCLES);
  if (count == 1)
    printf("%s: JOB_CYCLES %u, testbench %llu cycles from RING_HEAD write to interrupt\n", label, job_cycles,
           (unsigned long long)(irq_at - start));
  else
    printf("%s: %d jobs in %llu cycles, JOB_CYCLES of the last %u\n", label, count,
           (unsigned long long)(tb_cycle() - start), job_cycles);
  if (sq_drv_wait_idle(2000) < 0) tb_fail("%s: STATUS.IDLE not set after the ring drained", label);
  sb_check_done(jobs, count);
}

static void finish_bus_stats(void) {
  for (int i = 0; i < TB_PORTS; i++) {
    tb_port_stats_t *s = &tb_port_stats[i];
    tb_info("port %d: %llu reads (%llu beats, %llu interleaved), %llu writes (%llu beats), max outstanding %llu/%llu", i,
            (unsigned long long)s->ar, (unsigned long long)s->r_beats, (unsigned long long)s->interleaved,
            (unsigned long long)s->aw, (unsigned long long)s->w_beats, (unsigned long long)s->max_rd_outstanding,
            (unsigned long long)s->max_wr_outstanding);
  }
}

static void run_one(int mode, int n, int l, int first, int last, int g, int s, const char *label) {
  tb_job_t job;
  tb_job_ul(&job, mode, n, l, first, last, g, s);
  tb_job_layout(&job, NULL);
  run_batch(&job, 1, label);
}

/* tests */
static void test_smoke(void) {
  tb_watchdog(400000);
  bring_up(RING_LOG2);
  uint32_t id = sq_drv_read(SQ_REG_ID);
  if (id != SQ_ID_VALUE) tb_fail("ID 0x%08x", id);
  run_one(0, 8, 2, 0, 1, 1, 1, "smoke N=8 L=2 PRB 0-1 G=1 S=1");
  finish_bus_stats();
}

static void test_regs(void) {
  uint32_t value;
  tb_watchdog(100000);

  /* first access after the initial reset */
  if (tb_reset_then_read(8, SQ_REG_ID, &value)) tb_fail("ID read in the first cycle after reset: pslverr");
  if (value != SQ_ID_VALUE) tb_fail("ID read in the first cycle after reset: 0x%08x", value);

  static const struct {
    uint32_t reg, reset;
  } resets[] = {
      {SQ_REG_ID, SQ_ID_VALUE},      {SQ_REG_CTRL, 0},           {SQ_REG_STATUS, SQ_STATUS_RESET},
      {SQ_REG_IRQ_STATUS, 0},        {SQ_REG_IRQ_ENABLE, 0},     {SQ_REG_RING_BASE_LO, 0},
      {SQ_REG_RING_BASE_HI, 0},      {SQ_REG_RING_SIZE, 0},      {SQ_REG_RING_HEAD, 0},
      {SQ_REG_RING_TAIL, 0},         {SQ_REG_SLOT_LEN, SQ_SLOT_LEN_RESET}, {SQ_REG_PIVOT_THRESH, SQ_PIVOT_THRESH_RESET},
      {SQ_REG_RETRY_LOAD, SQ_RETRY_LOAD_RESET}, {SQ_REG_MMSE_FLOOR, SQ_MMSE_FLOOR_RESET}, {SQ_REG_REF_FLOOR, SQ_REF_FLOOR_RESET},
      {SQ_REG_LAST_TAG, 0},          {SQ_REG_LAST_STATUS, 0},    {SQ_REG_ERR_CODE, 0},
      {SQ_REG_ERR_ADDR_LO, 0},       {SQ_REG_ERR_ADDR_HI, 0},    {SQ_REG_JOB_CYCLES, 0},
  };
  for (size_t i = 0; i < sizeof(resets) / sizeof(resets[0]); i++) {
    value = sq_drv_read(resets[i].reg);
    if (value != resets[i].reset) tb_fail("register 0x%03x resets to 0x%08x, expected 0x%08x", resets[i].reg, value, resets[i].reset);
  }
  for (uint32_t reg = SQ_REG_CNT_BASE; reg <= SQ_REG_CNT_END; reg += 4) {
    if (tb_apb_read_raw(reg, &value)) tb_fail("counter 0x%03x: pslverr", reg);
    if (value) tb_fail("counter 0x%03x reads 0x%08x after reset", reg, value);
  }
  static const uint32_t unmapped[] = {0x03c, 0x054, 0x058, 0x05c, 0x064, 0x070, 0x07c, 0x100, 0x400, 0xffc};
  for (size_t i = 0; i < sizeof(unmapped) / sizeof(unmapped[0]); i++) {
    sq_drv_expect_slverr(unmapped[i], 0);
    sq_drv_expect_slverr(unmapped[i], 1);
  }

  /* fields */
  sq_drv_write(SQ_REG_RING_BASE_LO, 0xffffffffu);
  if ((value = sq_drv_read(SQ_REG_RING_BASE_LO)) != SQ_RING_BASE_LO_MASK) tb_fail("RING_BASE_LO reads 0x%08x", value);
  sq_drv_write(SQ_REG_RING_BASE_HI, 0x89abcdefu);
  if ((value = sq_drv_read(SQ_REG_RING_BASE_HI)) != 0x89abcdefu) tb_fail("RING_BASE_HI reads 0x%08x", value);
  sq_drv_write(SQ_REG_RING_SIZE, 31);
  if ((value = sq_drv_read(SQ_REG_RING_SIZE)) != SQ_RING_SIZE_MAX) tb_fail("RING_SIZE 31 reads back 0x%x", value);
  sq_drv_write(SQ_REG_RING_SIZE, 9);
  if ((value = sq_drv_read(SQ_REG_RING_SIZE)) != 9) tb_fail("RING_SIZE 9 reads back 0x%x", value);
  if (tb_apb_write_raw(SQ_REG_SLOT_LEN, 0x11223344u, 0x5)) tb_fail("strobed write: pslverr");
  if ((value = sq_drv_read(SQ_REG_SLOT_LEN)) != ((184320u & 0xff00ff00u) | 0x00220044u))
    tb_fail("SLOT_LEN after a write with strobes 0x5 reads 0x%08x", value);
  if (tb_apb_write_raw(SQ_REG_MMSE_FLOOR, 0xdeadbeefu, 0x0)) tb_fail("write without strobes: pslverr");
  if ((value = sq_drv_read(SQ_REG_MMSE_FLOOR)) != 0x35800000u) tb_fail("MMSE_FLOOR after a write without strobes reads 0x%08x", value);
  sq_drv_write(SQ_REG_IRQ_ENABLE, 0x7);
  if ((value = sq_drv_read(SQ_REG_IRQ_ENABLE)) != 0x7) tb_fail("IRQ_ENABLE reads 0x%08x", value);
  sq_drv_write(SQ_REG_CTRL, SQ_CTRL_ENABLE | SQ_CTRL_ABORT);
  if ((value = sq_drv_read(SQ_REG_CTRL)) != 0) tb_fail("CTRL after an abort while idle reads 0x%08x, expected 0", value);
  sq_drv_write(SQ_REG_CTRL, SQ_CTRL_ENABLE);
  if ((value = sq_drv_read(SQ_REG_CTRL)) != SQ_CTRL_ENABLE) tb_fail("CTRL reads 0x%08x", value);
  if (tb_irq()) tb_fail("interrupt without an event");
  if (!tb_axi_idle()) tb_fail("bus traffic without a job");

  /* second reset, enable in its first cycle */
  if (tb_reset_then_write(3, SQ_REG_CTRL, SQ_CTRL_ENABLE)) tb_fail("CTRL write in the first cycle after reset: pslverr");
  if ((value = sq_drv_read(SQ_REG_CTRL)) != SQ_CTRL_ENABLE) tb_fail("CTRL written in the first cycle after reset reads 0x%08x", value);
  if ((value = sq_drv_read(SQ_REG_RING_SIZE)) != 0) tb_fail("RING_SIZE after reset reads 0x%08x", value);
}

/* the reference job, measured against the target under latency alone */
static void full_job(const tb_bus_cfg_t *bus, int check_target, const char *label) {
  tb_watchdog(1500000);
  bring_up(RING_LOG2);
  tb_bus_cfg = *bus;
  tb_job_t job;
  tb_job_ul(&job, 0, 64, 8, 0, 272, 1, 12);
  tb_job_layout(&job, NULL);
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  post(&job);
  uint64_t start = tb_cycle(), irq_at = 0;
  sq_drv_kick();
  int seen = wait_ring(1400000, &irq_at);
  uint32_t job_cycles = sq_drv_read(SQ_REG_JOB_CYCLES);
  printf("%s: JOB_CYCLES %u, testbench %llu cycles from RING_HEAD write to interrupt, target %u\n", label, job_cycles,
         (unsigned long long)(irq_at - start), CYCLE_TARGET);
  printf("%s: model array cycles %llu, inversion cycles %llu\n", label, (unsigned long long)job.res.array_cycles,
         (unsigned long long)job.res.inv_cycles);
  if (seen < 0) return;
  check_last(&job);
  if (check_target && job_cycles > CYCLE_TARGET) tb_fail("JOB_CYCLES %u misses the target of %u", job_cycles, CYCLE_TARGET);
  if (check_target && irq_at - start > CYCLE_TARGET + 200)
    tb_fail("%llu cycles to the interrupt miss the target", (unsigned long long)(irq_at - start));
  sb_check_done(&job, 1);
  finish_bus_stats();
}

static void test_ul_full(void) { full_job(&bus_latency_only, 1, "ul_full"); }

/* the same job with default backpressure as well, where the target does not apply */
static void test_ul_full_backpressure(void) { full_job(&bus_default, 0, "ul_full_backpressure"); }

static void test_ul_antennas(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  static const int counts[] = {8, 16, 32, 64};
  tb_job_t jobs[4];
  for (int i = 0; i < 4; i++) {
    tb_job_ul(&jobs[i], 0, counts[i], 4, 5 + i, 8 + i, 2, 2);
    tb_job_layout(&jobs[i], NULL);
  }
  run_batch(jobs, 4, "antennas 8 16 32 64");
  finish_bus_stats();
}

static void test_ul_layers(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[8];
  for (int l = 1; l <= 8; l++) {
    tb_job_ul(&jobs[l - 1], l & 1, 16, l, 10, 12, 1, 2);
    tb_job_layout(&jobs[l - 1], NULL);
  }
  run_batch(jobs, 8, "layers 1 to 8");
}

static void test_ul_groups(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[5];
  tb_job_ul(&jobs[0], 0, 16, 4, 0, 4, 1, 2);
  tb_job_ul(&jobs[1], 0, 16, 4, 3, 9, 2, 2);
  tb_job_ul(&jobs[2], 0, 16, 4, 261, 272, 4, 2);
  tb_job_ul(&jobs[3], 0, 32, 3, 100, 109, 4, 3);
  tb_job_ul(&jobs[4], 1, 8, 2, 270, 272, 2, 1);
  for (int i = 0; i < 5; i++) tb_job_layout(&jobs[i], NULL);
  run_batch(jobs, 5, "group sizes 1 2 4 with partial last groups");
}

static void test_ul_symbols(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[14];
  for (int s = 1; s <= 14; s++) {
    tb_job_ul(&jobs[s - 1], 0, 8, 2, 7, 7 + (s & 1), 1 + (s & 1), s);
    tb_job_layout(&jobs[s - 1], NULL);
  }
  run_batch(jobs, 14, "symbols 1 to 14");
}

/* more jobs than entries, posted while the ring runs */
static void test_ul_ring(void) {
  tb_watchdog(3000000);
  bring_up(2);
  tb_job_t jobs[10];
  for (int i = 0; i < 10; i++) {
    tb_job_ul(&jobs[i], i % 3 == 2, 8 << (i % 3), 1 + i % 8, 3 * i, 3 * i + 1 + i % 3, 1 + (i & 1), 1 + i % 4);
    tb_job_layout(&jobs[i], NULL);
  }
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  uint64_t start = tb_cycle();
  int posted = 0;
  while (posted < 10) {
    int free_entries = (int)ring_free();
    for (int k = 0; k < free_entries && posted < 10; k++) post(&jobs[posted++]);
    sq_drv_kick();
    if (posted < 10) {
      uint32_t irq_status;
      if (sq_drv_wait_irq((uint32_t)job_budget(jobs, 1), &irq_status) < 0) {
        tb_fail("no completion while the ring ran");
        break;
      }
    }
  }
  if (wait_ring(job_budget(jobs, 10), NULL) >= 0) {
    printf("ring of 4 entries: 10 jobs in %llu cycles\n", (unsigned long long)(tb_cycle() - start));
    check_last(&jobs[9]);
  }
  sb_check_done(jobs, 10);
}

static uint32_t random_noise(void) {
  switch (tb_rand() % 6) {
    case 0: return 0;
    case 1: return 0x80000000u;
    case 2: return 0x3c23d70au;
    default: return 0x38000000u + (tb_rand() % 0x04000000u);
  }
}

static void test_ul_random(void) {
  tb_watchdog(6000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[12];
  for (int i = 0; i < 12; i++) {
    static const int counts[] = {8, 16, 32, 64};
    int n = counts[tb_rand() % 4];
    int l = 1 + (int)(tb_rand() % 8);
    int g = 1 << (tb_rand() % 3);
    int first = (int)(tb_rand() % 273);
    int last = first + (int)(tb_rand() % 7);
    if (last > 272) last = 272;
    tb_job_ul(&jobs[i], (int)(tb_rand() % 2), n, l, first, last, g, 1 + (int)(tb_rand() % 14));
    jobs[i].d.noise = random_noise();
    jobs[i].d.slot = (int)(tb_rand() % 4);
    tb_fill_t fill = {256u + tb_rand() % 12000u, 256u + tb_rand() % 30000u, (int)(tb_rand() % 3), (int)(tb_rand() % 2)};
    tb_job_layout(&jobs[i], &fill);
    printf("random job %d: mode %d N=%d L=%d PRB %d-%d G=%d S=%d noise 0x%08x\n", i, jobs[i].d.mode, n, l, first, last, g,
           jobs[i].d.symbols, jobs[i].d.noise);
  }
  tb_bus_cfg = (tb_bus_cfg_t){(int)(tb_rand() % 201), 30 + (int)(tb_rand() % 70), 30 + (int)(tb_rand() % 70),
                              30 + (int)(tb_rand() % 70), 30 + (int)(tb_rand() % 70), 30 + (int)(tb_rand() % 70)};
  run_batch(jobs, 12, "random configurations");
  finish_bus_stats();
}

static void test_ul_zf(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[4];
  tb_job_ul(&jobs[0], 1, 8, 8, 20, 23, 1, 2);
  tb_job_ul(&jobs[1], 1, 16, 4, 0, 5, 2, 3);
  tb_job_ul(&jobs[2], 1, 64, 8, 30, 33, 4, 1);
  tb_job_ul(&jobs[3], 1, 32, 1, 200, 203, 1, 2);
  for (int i = 0; i < 4; i++) tb_job_layout(&jobs[i], NULL);
  run_batch(jobs, 4, "zero forcing incl. square 8x8");
}

static uint64_t h_block(const tb_job_t *job) { return ((uint64_t)4 * job->d.antennas * job->d.layers + 63) / 64 * 64; }

static void test_ul_zero_channel(void) {
  tb_watchdog(2000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[2];
  for (int i = 0; i < 2; i++) {
    tb_job_ul(&jobs[i], i, 16, 4, 40, 44, 1, 2);
    tb_job_layout(&jobs[i], NULL);
    tb_mem_fill(jobs[i].d.h + 2 * h_block(&jobs[i]), h_block(&jobs[i]), 0);
  }
  run_batch(jobs, 2, "all-zero channel in group 2, MMSE and ZF");
  for (int i = 0; i < 2; i++) {
    uint32_t w0 = sb_record_word(&jobs[i], 2, 0);
    printf("zero channel, mode %d: record flags 0x%02x\n", i, w0 >> 24);
  }
}

/* layers 0 and 1 identical in group 1 */
static void test_ul_singular(void) {
  tb_watchdog(2000000);
  bring_up(RING_LOG2);
  static const uint32_t amps[2] = {8000, 253};
  tb_job_t jobs[2];
  for (int i = 0; i < 2; i++) {
    tb_job_ul(&jobs[i], 1, 16, 4, 60, 63, 1, 2);
    tb_fill_t fill = {amps[i], 8192, 0, 0};
    tb_job_layout(&jobs[i], &fill);
    uint64_t block = jobs[i].d.h + h_block(&jobs[i]);
    for (int a = 0; a < 16; a++) tb_mem_write32(block + 4ull * (16 * 1 + a), tb_mem_read32(block + 4ull * a));
  }
  run_batch(jobs, 2, "identical user columns under ZF at two levels 30 dB apart");
  for (int i = 0; i < 2; i++) {
    uint32_t w0 = sb_record_word(&jobs[i], 1, 0);
    printf("identical columns, amplitude %u: record flags 0x%02x, lambda 0x%08x\n", amps[i], w0 >> 24,
           sb_record_word(&jobs[i], 1, 4));
    if (!((w0 >> 24) & (SQ_FLAG_RETRIED | SQ_FLAG_SINGULAR))) tb_fail("identical columns: neither RETRIED nor SINGULAR in the record");
  }
}

/* each field check alone, then several at once */
static void test_desc_invalid(void) {
  tb_watchdog(2000000);
  bring_up(RING_LOG2);
  tb_job_t jobs[15];
  uint32_t bits[15];
  int count = 0;
  int n = mid_antennas();
  for (int i = 0; i < 15; i++) {
    tb_job_ul(&jobs[i], 0, n, 2, 4, 5, 1, 1);
    tb_job_layout(&jobs[i], NULL);
  }
  jobs[count].d.antennas = 12, bits[count++] = SQ_INV_ANT;
  jobs[count].d.layers = 0, bits[count++] = SQ_INV_LAYERS;
  jobs[count].d.layers = 9, bits[count++] = SQ_INV_LAYERS;
  jobs[count].d.first = 6, bits[count++] = SQ_INV_RANGE;
  jobs[count].d.last = 273, bits[count++] = SQ_INV_RANGE;
  jobs[count].d.group = 3, bits[count++] = SQ_INV_GROUP;
  jobs[count].d.symbols = 0, bits[count++] = SQ_INV_SYMBOLS;
  jobs[count].d.symbols = 15, bits[count++] = SQ_INV_SYMBOLS;
  jobs[count].d.h += 32, bits[count++] = SQ_INV_ALIGN;
  jobs[count].d.lay_sym_stride += 4, bits[count++] = SQ_INV_ALIGN;
  jobs[count].d.ctrl_raw = sq_drv_ctrl_word(&jobs[count].d) | (SQ_DESC_CTRL_RESERVED & 0xfu);
  jobs[count].d.use_ctrl_raw = 1, bits[count++] = SQ_INV_ALIGN;
  jobs[count].d.noise = 0x7fc00000u, bits[count++] = SQ_INV_NOISE;
  jobs[count].d.noise = 0xbf800000u, bits[count++] = SQ_INV_NOISE;
  jobs[count].d.mode = 2, bits[count++] = SQ_INV_MODE;
  jobs[count].d.antennas = 8, jobs[count].d.group = 0, jobs[count].d.noise = 0x7f800000u, jobs[count].d.mode = 3,
  bits[count++] = SQ_INV_GROUP | SQ_INV_NOISE | SQ_INV_MODE;
  run_batch(jobs, count, "invalid descriptors");
  for (int i = 0; i < count; i++) {
    uint32_t status = tb_mem_read32(jobs[i].desc + SQ_DESC_STATUS);
    uint32_t want = bits[i];
    if ((status & SQ_DSTAT_CODE_MASK) != SQ_STATUS_INVALID || (status & SQ_DSTAT_CAUSE_MASK) != want)
      tb_fail("invalid job %d: status 0x%08x, expected code 2 with causes 0x%04x", i, status, want);
  }

  /* a negative zero noise and reserved bit 19 */
  tb_job_t more[2];
  tb_job_ul(&more[0], 0, n, 2, 4, 5, 1, 1);
  tb_job_ul(&more[1], 0, n, 2, 4, 5, 1, 1);
  for (int i = 0; i < 2; i++) tb_job_layout(&more[i], NULL);
  more[0].d.noise = 0x80000000u;
  more[1].d.ctrl_raw = sq_drv_ctrl_word(&more[1].d) | (SQ_DESC_CTRL_RESERVED & 0xf0000u);
  more[1].d.use_ctrl_raw = 1;
  sb_clear();
  run_batch(more, 2, "negative zero noise and reserved bit 19");
  if ((tb_mem_read32(more[0].desc + SQ_DESC_STATUS) & SQ_DSTAT_CODE_MASK) != SQ_STATUS_DONE) tb_fail("negative zero noise was not accepted");
  if ((tb_mem_read32(more[1].desc + SQ_DESC_STATUS) & (SQ_DSTAT_CODE_MASK | SQ_DSTAT_CAUSE_MASK)) != (SQ_STATUS_INVALID | SQ_INV_ALIGN))
    tb_fail("reserved bit 19: status 0x%08x", tb_mem_read32(more[1].desc + SQ_DESC_STATUS));
}

/* slot sums at the 90 % boundary */
static void test_admission(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t probe;
  uint64_t cost = 0, inv = 0, array = 0;
  int prbs = 0, n = mid_antennas(), l = mid_layers();
  for (prbs = 1; prbs < 60; prbs++) {
    tb_job_ul(&probe, 0, n, l, 0, prbs - 1, 1, 2);
    array = tb_job_expected_cost(&probe, &inv);
    cost = array > inv ? array : inv;
    if (cost % 9 == 0) break;
  }
  uint64_t model_array, model_inv;
  sq_model_cost(0, n, l, 0, prbs - 1, 1, 2, &model_array, &model_inv);
  if (model_array != array || model_inv != inv)
    tb_fail("admission cost: testbench %llu/%llu, model %llu/%llu", (unsigned long long)array, (unsigned long long)inv,
            (unsigned long long)model_array, (unsigned long long)model_inv);
  uint32_t slot_len = (uint32_t)(cost * 10 / 9);
  printf("admission: %d PRBs cost %llu array and %llu inversion cycles, SLOT_LEN %u\n", prbs, (unsigned long long)array,
         (unsigned long long)inv, slot_len);

  /* one cycle short of the boundary */
  set_param(SQ_REG_SLOT_LEN, slot_len - 1);
  tb_job_t first[1];
  tb_job_ul(&first[0], 0, n, l, 0, prbs - 1, 1, 2);
  first[0].d.slot = 1;
  tb_job_layout(&first[0], NULL);
  run_batch(first, 1, "one cycle over the budget");
  if ((tb_mem_read32(first[0].desc + SQ_DESC_STATUS) & SQ_DSTAT_CODE_MASK) != SQ_STATUS_REFUSED) tb_fail("job over budget by one was not refused");

  /* exactly at 90 %, then the same slot again, then a new slot */
  set_param(SQ_REG_SLOT_LEN, slot_len);
  tb_job_t jobs[5];
  static const int slots[5] = {2, 2, 3, 3, 4};
  static const int want[5] = {SQ_STATUS_DONE, SQ_STATUS_REFUSED, SQ_STATUS_DONE, SQ_STATUS_INVALID, SQ_STATUS_DONE};
  for (int i = 0; i < 5; i++) {
    tb_job_ul(&jobs[i], 0, n, l, 0, prbs - 1, 1, 2);
    jobs[i].d.slot = slots[i];
    tb_job_layout(&jobs[i], NULL);
  }
  jobs[3].d.symbols = 0;
  jobs[4].d.last = (prbs - 1) / 2;
  sb_clear();
  run_batch(jobs, 5, "slot sums");
  for (int i = 0; i < 5; i++) {
    uint32_t status = tb_mem_read32(jobs[i].desc + SQ_DESC_STATUS);
    if ((status & SQ_DSTAT_CODE_MASK) != (uint32_t)want[i]) tb_fail("admission job %d (slot %d): status 0x%08x, expected code %d", i, slots[i], status, want[i]);
  }
}

/* two jobs of one slot, each under 90 % of SLOT_LEN, that exceed it together */
static void test_admission_slot(void) {
  tb_watchdog(4000000);
  bring_up(RING_LOG2);

  /* array-bound job X and inversion-bound job Y, Y only where the array runs L = 8 */
  int with_inversion = tb_dim >= 16;
  tb_job_t probe;
  uint64_t x_array, x_inv, y_array = 0, y_inv = 0, small_array, small_inv;
  int x_last = with_inversion ? 18 : 9;
  tb_job_ul(&probe, 0, 8, 1, 0, x_last, 1, 4);
  x_array = tb_job_expected_cost(&probe, &x_inv);
  tb_job_ul(&probe, 0, 8, 1, 0, 1, 1, 4);
  small_array = tb_job_expected_cost(&probe, &small_inv);
  if (with_inversion) {
    tb_job_ul(&probe, 0, 8, 8, 0, 3, 1, 1);
    y_array = tb_job_expected_cost(&probe, &y_inv);
  }

  /* the limit 9 * SLOT_LEN / 10 lands near 1.5 times the larger single cost */
  uint64_t single = x_array > y_inv ? x_array : y_inv;
  uint32_t slot_len = (uint32_t)((single * 15 + 8) / 9);
  uint64_t limit = 9ull * slot_len;
  if (10 * x_array > limit || 20 * x_array <= limit || 10 * (x_array + small_array) > limit ||
      (with_inversion && (10 * y_inv > limit || 20 * y_inv <= limit || 10 * (x_array + y_array) > limit ||
                          10 * (x_inv + y_inv) > limit || 10 * (x_array + y_inv) <= limit)))
    tb_fail("admission_slot: job costs %llu/%llu and %llu/%llu do not fit SLOT_LEN %u as intended",
            (unsigned long long)x_array, (unsigned long long)x_inv, (unsigned long long)y_array,
            (unsigned long long)y_inv, slot_len);
  printf("admission_slot: X costs %llu array and %llu inversion cycles, Y %llu and %llu, SLOT_LEN %u\n",
         (unsigned long long)x_array, (unsigned long long)x_inv, (unsigned long long)y_array,
         (unsigned long long)y_inv, slot_len);
  set_param(SQ_REG_SLOT_LEN, slot_len);

  static const struct {
    char kind;
    int slot, code;
    const char *what;
  } plan[] = {
      {'X', 5, SQ_STATUS_DONE, "first of slot 5"},
      {'X', 5, SQ_STATUS_REFUSED, "array sum over the limit"},
      {'s', 5, SQ_STATUS_DONE, "small job, the refused one added nothing"},
      {'X', 6, SQ_STATUS_DONE, "new slot"},
      {'X', 7, SQ_STATUS_DONE, "the same pair in different slots"},
      {'Y', 8, SQ_STATUS_DONE, "first of slot 8"},
      {'Y', 8, SQ_STATUS_REFUSED, "inversion sum over the limit"},
      {'Y', 9, SQ_STATUS_DONE, "new slot"},
      {'X', 9, SQ_STATUS_DONE, "array and inversion summed apart"},
  };
  int count = with_inversion ? 9 : 5;
  tb_job_t jobs[9];
  for (int i = 0; i < count; i++) {
    if (plan[i].kind == 'X')
      tb_job_ul(&jobs[i], 0, 8, 1, 0, x_last, 1, 4);
    else if (plan[i].kind == 's')
      tb_job_ul(&jobs[i], 0, 8, 1, 0, 1, 1, 4);
    else
      tb_job_ul(&jobs[i], 0, 8, 8, 0, 3, 1, 1);
    jobs[i].d.slot = plan[i].slot;
    tb_job_layout(&jobs[i], NULL);
  }
  run_batch(jobs, count, "slot sums below the limit each");
  for (int i = 0; i < count; i++) {
    uint32_t code = jobs[i].res.status_word & SQ_DSTAT_CODE_MASK;
    uint32_t status = tb_mem_read32(jobs[i].desc + SQ_DESC_STATUS);
    if (code != (uint32_t)plan[i].code)
      tb_fail("admission_slot job %d (%s): model status 0x%08x, expected code %d", i, plan[i].what,
              jobs[i].res.status_word, plan[i].code);
    if ((status & SQ_DSTAT_CODE_MASK) != code)
      tb_fail("admission_slot job %d (%s, slot %d): status 0x%08x, model 0x%08x", i, plan[i].what, plan[i].slot, status,
              jobs[i].res.status_word);
  }
}

static void test_ul_backpressure(void) {
  tb_watchdog(6000000);
  bring_up(RING_LOG2);
  tb_bus_cfg = bus_heavy;
  tb_job_t jobs[3];
  tb_job_ul(&jobs[0], 0, 64, 8, 100, 103, 1, 3);
  tb_job_ul(&jobs[1], 0, 8, 8, 0, 3, 2, 2);
  tb_job_ul(&jobs[2], 1, 32, 5, 50, 54, 4, 2);
  for (int i = 0; i < 3; i++) tb_job_layout(&jobs[i], NULL);
  run_batch(jobs, 3, "heavy backpressure");
  finish_bus_stats();
}

/* a reset in mid-job, the memory models reset with the block */
static void test_reset_mid_job(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t job;
  if (tb_dim < 16)
    tb_job_ul(&job, 0, 8, 2, 0, 29, 1, 4);
  else
    tb_job_ul(&job, 0, 32, 8, 0, 29, 1, 4);
  tb_job_layout(&job, NULL);
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  post(&job);
  sq_drv_kick();
  uint64_t start = tb_cycle();
  while (!tb_map_count(&tb_mem, job.d.rec + 128 * 4) && tb_cycle() - start < 400000) tb_wait(37);
  if (!tb_map_count(&tb_mem, job.d.rec + 128 * 4)) tb_fail("record of group 4 never written");
  tb_info("reset after %llu cycles of the job", (unsigned long long)(tb_cycle() - start));
  if (tb_reset_then_write(5, SQ_REG_CTRL, SQ_CTRL_ENABLE)) tb_fail("CTRL write in the first cycle after reset: pslverr");
  sb_check_writes_inside(&job, 1);
  uint32_t value;
  if ((value = sq_drv_read(SQ_REG_CTRL)) != SQ_CTRL_ENABLE) tb_fail("CTRL written in the first cycle after reset reads 0x%08x", value);
  if ((value = sq_drv_read(SQ_REG_RING_TAIL)) != 0) tb_fail("RING_TAIL after reset reads %u", value);
  if ((value = sq_drv_read(SQ_REG_STATUS)) != SQ_STATUS_IDLE) tb_fail("STATUS after reset reads 0x%x", value);
  if (tb_irq()) tb_fail("interrupt after reset");

  /* the next job from a clean ring */
  sb_reset();
  ring_base = tb_alloc(64ull << RING_LOG2);
  sq_drv_init();
  sq_drv_ring_setup(ring_base, RING_LOG2);
  tb_job_t next[1];
  tb_job_ul(&next[0], 0, mid_antennas(), mid_layers(), 0, 5, 1, 2);
  tb_job_layout(&next[0], NULL);
  run_batch(next, 1, "job after a mid-job reset");

  /* reset with a job posted, and the ring head written in the first cycle */
  tb_job_t third;
  tb_job_ul(&third, 0, mid_antennas(), mid_layers(), 0, 3, 1, 2);
  tb_job_layout(&third, NULL);
  tb_reset(4);
  sb_reset();
  if (tb_reset_then_write(3, SQ_REG_RING_BASE_LO, (uint32_t)ring_base)) tb_fail("RING_BASE_LO in the first cycle: pslverr");
  sq_drv_init();
  sq_drv_write(SQ_REG_RING_BASE_HI, (uint32_t)(ring_base >> 32));
  sq_drv_write(SQ_REG_RING_SIZE, RING_LOG2);
  sq_drv_ring.head = 0;
  sq_drv_enable(1);
  run_batch(&third, 1, "job after a second reset");
}

static tb_job_t abort_job;

static int wait_record(const tb_job_t *job, int group, uint64_t max_cycles) {
  uint64_t start = tb_cycle();
  while (tb_cycle() - start < max_cycles) {
    if (group < 0 || tb_map_count(&tb_mem, job->d.rec + 128ull * group)) return 1;
    tb_wait(5 + tb_rand() % 20);
  }
  tb_fail("record of group %d not written within %llu cycles", group, (unsigned long long)max_cycles);
  return 0;
}

static uint64_t records_written(const tb_job_t *job) {
  uint64_t count = 0;
  for (int g = 0; g < job->groups; g++) count += tb_map_count(&tb_mem, job->d.rec + 128ull * g) != 0;
  return count;
}

static void abort_at(int group, uint32_t delay) {
  tb_job_t *job = &abort_job;
  tb_job_ul(job, 0, mid_antennas(), mid_layers(), 0, 23, 1, 2);
  tb_job_layout(job, NULL);
  sb_clear();
  tb_wlog_clear();
  unsigned tail = sq_drv_tail();
  sq_drv_write(SQ_REG_IRQ_STATUS, SQ_IRQ_MASK);
  post(job);
  sq_drv_kick();
  if (group < 0) {
    uint64_t start = tb_cycle();
    while (!(sq_drv_read(SQ_REG_STATUS) & SQ_STATUS_BUSY) && tb_cycle() - start < 20000) tb_wait(3);
  } else if (!wait_record(job, group, 400000)) {
    return;
  }
  tb_wait(delay);
  tb_info("abort written after record %d, %llu records in memory", group, (unsigned long long)records_written(job));
  sq_drv_abort();
  uint32_t irq_status = 0;
  if (sq_drv_wait_irq(200000, &irq_status) < 0) {
    tb_fail("abort after group %d: no interrupt", group);
    return;
  }
  uint32_t status = tb_mem_read32(job->desc + SQ_DESC_STATUS);
  if ((status & SQ_DSTAT_CODE_MASK) == SQ_STATUS_DONE) {
    tb_info("abort after group %d came too late, the job completed", group);
    sb_check_done(job, 1);
    sq_drv_enable(1);
    return;
  }
  if (irq_status != SQ_IRQ_FAIL) tb_fail("abort: interrupt status 0x%x", irq_status);
  uint32_t value;
  if ((value = sq_drv_read(SQ_REG_CTRL)) != 0) tb_fail("abort: CTRL reads 0x%x, ENABLE not cleared", value);
  if ((value = sq_drv_tail()) != ((tail + 1) & 15)) tb_fail("abort: RING_TAIL %u, expected %u", value, (tail + 1) & 15);
  if ((value = sq_drv_read(SQ_REG_LAST_STATUS)) != status) tb_fail("abort: LAST_STATUS 0x%08x, descriptor 0x%08x", value, status);
  if (sq_drv_wait_idle(5000) < 0) tb_fail("abort: STATUS.IDLE not set");
  sb_check_terminated(job, SQ_STATUS_ABORTED, 0);
  sb_check_writes_inside(job, 1);
  sq_drv_enable(1);
}

static void test_abort(void) {
  tb_watchdog(4000000);
  bring_up(RING_LOG2);
  abort_at(-1, 40);
  abort_at(2, 0);
  abort_at(11, 7);
  abort_at(22, 0);

  /* abort while idle */
  sq_drv_abort();
  uint32_t value;
  if ((value = sq_drv_read(SQ_REG_CTRL)) != 0) tb_fail("abort while idle: CTRL reads 0x%x", value);
  if (tb_irq()) tb_fail("abort while idle raised the interrupt");
  sq_drv_enable(1);
  tb_job_t after[1];
  tb_job_ul(&after[0], 0, 8, 2, 0, 2, 1, 1);
  tb_job_layout(&after[0], NULL);
  sb_clear();
  run_batch(after, 1, "job after the aborts");
}

/* job A runs while B waits fetched in the next entry, then B's entry is rewritten with C */
static void prefetch_case(int abort, const char *label) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t a, b, c;
  tb_job_ul(&a, 0, mid_antennas(), mid_layers(), 0, 23, 1, 2);
  tb_job_ul(&b, 0, 8, 2, 0, 24, 1, 2);
  tb_job_ul(&c, 1, 8, 2, 0, 24, 1, 2);
  tb_job_layout(&a, NULL);
  tb_job_layout(&b, NULL);
  tb_job_layout(&c, NULL);

  /* A and B fit one slot together, and so do A and C, but not all three */
  uint64_t a_inv, b_inv, c_inv;
  uint64_t a_array = tb_job_expected_cost(&a, &a_inv);
  uint64_t b_array = tb_job_expected_cost(&b, &b_inv);
  uint64_t c_array = tb_job_expected_cost(&c, &c_inv);
  uint64_t pair = a_array + (b_array > c_array ? b_array : c_array);
  uint32_t slot_len = (uint32_t)((pair * 10 + 8) / 9);
  if (10 * (a_inv + b_inv + c_inv) > 9ull * slot_len || 10 * (a_array + b_array + c_array) <= 9ull * slot_len)
    tb_fail("%s: costs %llu, %llu and %llu do not fit SLOT_LEN %u as intended", label, (unsigned long long)a_array,
            (unsigned long long)b_array, (unsigned long long)c_array, slot_len);
  set_param(SQ_REG_SLOT_LEN, slot_len);
  printf("%s: array costs A %llu B %llu C %llu, SLOT_LEN %u\n", label, (unsigned long long)a_array,
         (unsigned long long)b_array, (unsigned long long)c_array, slot_len);

  /* B is posted raw, so the model never runs it and any write to its regions is outside */
  sb_clear();
  tb_desc_reads_clear();
  unsigned tail = sq_drv_tail();
  unsigned size = 1u << RING_LOG2;
  sq_drv_write(SQ_REG_IRQ_STATUS, SQ_IRQ_MASK);
  post(&a);
  b.desc = sq_drv_post(&b.d);
  uint64_t entry = b.desc;
  sq_drv_kick();

  /* wait until B is fetched and A has records out, so the block has had time to check B */
  uint64_t start = tb_cycle();
  int fetched = 0;
  while (tb_cycle() - start < 400000) {
    tb_desc_reads(entry, &fetched);
    if (fetched && tb_map_count(&tb_mem, a.d.rec + 128ull * 3)) break;
    if (tb_map_count(&tb_mem, a.d.rec + 128ull * (a.groups - 4))) break;
    tb_wait(9);
  }
  if (!fetched) tb_info("%s: B was not fetched while A ran", label);
  tb_wait(60);
  tb_info("%s: %s after %llu records of A, B fetched %d times", label, abort ? "abort" : "ENABLE cleared",
          (unsigned long long)records_written(&a), fetched);
  if (abort)
    sq_drv_abort();
  else
    sq_drv_enable(0);

  uint32_t irq_status = 0, value;
  if (sq_drv_wait_irq((uint32_t)job_budget(&a, 1), &irq_status) < 0) {
    tb_fail("%s: A did not complete", label);
    return;
  }
  uint32_t a_status = tb_mem_read32(a.desc + SQ_DESC_STATUS);
  if (abort) {
    if (irq_status != SQ_IRQ_FAIL) tb_fail("%s: interrupt status 0x%x after the abort", label, irq_status);
    if (sq_drv_wait_idle(5000) < 0) tb_fail("%s: STATUS.IDLE not set after the abort", label);
    sb_check_terminated(&a, SQ_STATUS_ABORTED, 0);
  } else {
    if (irq_status != SQ_IRQ_DONE) tb_fail("%s: interrupt status 0x%x, A should complete", label, irq_status);
    if (a_status != a.res.status_word) tb_fail("%s: A status 0x%08x, model 0x%08x", label, a_status, a.res.status_word);
  }
  if ((value = sq_drv_read(SQ_REG_CTRL)) != 0) tb_fail("%s: CTRL reads 0x%x, ENABLE should be clear", label, value);
  if ((value = sq_drv_tail()) != ((tail + 1) & (size - 1))) tb_fail("%s: RING_TAIL %u after A, expected %u", label, value, (tail + 1) & (size - 1));

  /* B must not start while the ring is disabled */
  tb_wait(3000);
  if ((value = sq_drv_read(SQ_REG_STATUS)) != SQ_STATUS_IDLE) tb_fail("%s: STATUS 0x%x while disabled", label, value);
  if ((value = sq_drv_tail()) != ((tail + 1) & (size - 1))) tb_fail("%s: RING_TAIL moved to %u while disabled", label, value);
  if (abort)
    sb_check_writes_inside(&a, 1);
  else
    sb_check_done(&a, 1);

  /* C replaces B in the same entry */
  sb_clear();
  tb_desc_reads_clear();
  uint8_t raw[SQ_DESC_BYTES];
  sq_drv_encode(&c.d, raw);
  for (unsigned i = 0; i < SQ_DESC_BYTES; i++) tb_map_write8(&tb_mem, entry + i, raw[i]);
  c.desc = entry;
  sb_predict(&c);
  c.cost_array = c_array;
  c.cost_inv = c_inv;
  if ((c.res.status_word & SQ_DSTAT_CODE_MASK) != SQ_STATUS_DONE) tb_fail("%s: model status 0x%08x for C", label, c.res.status_word);
  sq_drv_enable(1);
  uint64_t irq_at = 0;
  int seen = wait_ring(job_budget(&c, 1), &irq_at);
  if (seen >= 0) {
    if (seen != SQ_IRQ_DONE) tb_fail("%s: interrupt status 0x%x for C", label, seen);
    check_last(&c);
  }
  int done = 0;
  if (!tb_desc_reads(entry, &done)) tb_fail("%s: the entry was not fetched again after ENABLE", label);
  if ((value = sq_drv_tail()) != ((tail + 2) & (size - 1))) tb_fail("%s: RING_TAIL %u after C, expected %u", label, value, (tail + 2) & (size - 1));
  if (sq_drv_wait_idle(2000) < 0) tb_fail("%s: STATUS.IDLE not set after C", label);
  sb_check_done(&c, 1);
}

static void test_abort_prefetch(void) { prefetch_case(1, "abort_prefetch"); }

static void test_disable_prefetch(void) { prefetch_case(0, "disable_prefetch"); }

/* one abort from SQ_ABORT="record,delay", for reproducing a failure */
static void test_abort_one(void) {
  int record = -1, delay = 40;
  const char *spec = getenv("SQ_ABORT");
  tb_watchdog(2000000);
  bring_up(RING_LOG2);
  if (spec && sscanf(spec, "%d,%d", &record, &delay) != 2) tb_fail("SQ_ABORT must be record,delay");
  abort_at(record, (uint32_t)delay);
}

/* one bus error, then the invariants and a clean job */
static void bus_error_case(const char *label, int channel, int ports, int kind, int resp, int region, int group) {
  tb_job_t job;
  tb_job_ul(&job, 0, mid_antennas(), mid_layers(), 0, 15, 1, 2);
  tb_job_layout(&job, NULL);
  sb_clear();
  tb_err_clear();
  uint64_t lo = 0, hi = 0;
  if (region == 0) {
    lo = job.d.h + h_block(&job) * group;
    hi = lo + 64;
  } else if (region == 1) {
    lo = job.d.in + 4ull * job.per_plane * 12 * group + job.d.ant_sym_stride;
    hi = lo + 64;
  } else if (region == 2) {
    lo = job.d.out + 4ull * job.layers_pad * 12 * group;
    hi = lo + 64;
  } else {
    lo = job.d.rec + 128ull * group;
    hi = job.d.rec + 128ull * job.groups;
  }
  tb_err_add(ports, kind, resp, lo, hi);
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  unsigned tail = sq_drv_tail();
  sq_drv_write(SQ_REG_IRQ_STATUS, SQ_IRQ_MASK);
  post(&job);
  sq_drv_kick();
  uint32_t irq_status = 0;
  if (sq_drv_wait_irq((uint32_t)job_budget(&job, 1), &irq_status) < 0) {
    tb_fail("%s: no interrupt", label);
    return;
  }
  if (irq_status != SQ_IRQ_FAIL) tb_fail("%s: interrupt status 0x%x", label, irq_status);
  uint32_t value;
  if ((value = sq_drv_tail()) != ((tail + 1) & 15)) tb_fail("%s: RING_TAIL %u", label, value);
  uint32_t code = sq_drv_read(SQ_REG_ERR_CODE);
  uint64_t addr = sq_drv_err_addr();
  const tb_err_event_t *events;
  size_t count = tb_err_events(&events);
  int known = 0;
  for (size_t i = 0; i < count; i++)
    if (events[i].addr == addr) known = 1;
  printf("%s: ERR_CODE 0x%02x, ERR_ADDR 0x%llx, %zu error responses, first at 0x%llx\n", label, code,
         (unsigned long long)addr, count, count ? (unsigned long long)events[0].addr : 0ull);
  if (code != (((uint32_t)channel << SQ_ERR_CHAN_SHIFT) | ((uint32_t)resp << SQ_ERR_RESP_SHIFT))) tb_fail("%s: ERR_CODE 0x%x, expected 0x%x", label, code, channel | (resp << 4));
  if (!known) tb_fail("%s: ERR_ADDR 0x%llx is not the address of an erroring burst", label, (unsigned long long)addr);
  if (count && events[0].addr != addr && !(count > 1 && events[1].cycle == events[0].cycle))
    tb_fail("%s: ERR_ADDR 0x%llx, first error response was for 0x%llx", label, (unsigned long long)addr,
            (unsigned long long)events[0].addr);
  if (sq_drv_wait_idle(5000) < 0) tb_fail("%s: STATUS.IDLE not set", label);
  sb_check_terminated(&job, SQ_STATUS_BUS_ERROR, 0);
  sb_check_writes_inside(&job, 1);
  if (region == 3) {
    for (int g = 0; g < job.groups; g++) {
      uint64_t unwritten = 0;
      uint64_t bad = sb_check_group_outputs(&job, g, 1, &unwritten);
      if (bad || unwritten) tb_fail("%s: group %d outputs %llu wrong, %llu unwritten", label, g, (unsigned long long)bad, (unsigned long long)unwritten);
    }
    for (int g = 0; g < group; g++)
      if (((sb_record_word(&job, g, 0) >> 16) & SQ_DSTAT_CODE_MASK) != SQ_STATUS_DONE) tb_fail("%s: record %d not DONE", label, g);
  }
  tb_err_clear();
  if (!(sq_drv_read(SQ_REG_CTRL) & SQ_CTRL_ENABLE)) tb_fail("%s: ENABLE cleared by a job bus error", label);
}

static void clean_job(const char *label) {
  tb_job_t job[1];
  tb_job_ul(&job[0], 0, 8, 2, 0, 2, 1, 1);
  tb_job_layout(&job[0], NULL);
  sb_clear();
  run_batch(job, 1, label);
}

static void test_err_sample_read(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  bus_error_case("SLVERR on a sample read", SQ_CH_SMP_READ, 6, TB_ERR_READ, SQ_RESP_SLVERR, 1, 6);
  bus_error_case("DECERR on a channel read", SQ_CH_CHAN_READ, 6, TB_ERR_READ, SQ_RESP_DECERR, 0, 9);
  clean_job("job after read errors");
}

static void test_err_sample_write(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  bus_error_case("DECERR on a sample write", SQ_CH_SMP_WRITE, 6, TB_ERR_WRITE, SQ_RESP_DECERR, 2, 5);
  bus_error_case("SLVERR on a sample write", SQ_CH_SMP_WRITE, 6, TB_ERR_WRITE, SQ_RESP_SLVERR, 2, 0);
  clean_job("job after write errors");
}

static void test_err_record_write(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  bus_error_case("DECERR on records from group 3", SQ_CH_REC_WRITE, 4, TB_ERR_WRITE, SQ_RESP_DECERR, 3, 3);
  bus_error_case("SLVERR on every record", SQ_CH_REC_WRITE, 4, TB_ERR_WRITE, SQ_RESP_SLVERR, 3, 0);
  clean_job("job after record errors");
}

/* descriptor fetch error halts the ring, a new enable fetches again */
static void test_err_desc_read(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t job[1];
  tb_job_ul(&job[0], 0, 8, 2, 0, 2, 1, 1);
  tb_job_layout(&job[0], NULL);
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  unsigned tail = sq_drv_tail();
  uint64_t desc = sq_drv_desc_addr(sq_drv_ring.head);
  tb_err_add(1, TB_ERR_READ, SQ_RESP_SLVERR, desc, desc + SQ_DESC_BYTES);
  post(&job[0]);
  sq_drv_kick();
  uint32_t irq_status = 0;
  if (sq_drv_wait_irq(20000, &irq_status) < 0) {
    tb_fail("descriptor read error: no interrupt");
    return;
  }
  uint32_t value;
  if (irq_status != SQ_IRQ_HALT) tb_fail("descriptor read error: interrupt status 0x%x", irq_status);
  if ((value = sq_drv_read(SQ_REG_STATUS)) & SQ_STATUS_HALTED) {
  } else {
    tb_fail("descriptor read error: STATUS 0x%x without HALTED", value);
  }
  if ((value = sq_drv_read(SQ_REG_CTRL)) & SQ_CTRL_ENABLE) tb_fail("descriptor read error: ENABLE still set");
  if ((value = sq_drv_tail()) != tail) tb_fail("descriptor read error: RING_TAIL moved to %u", value);
  if ((value = sq_drv_read(SQ_REG_ERR_CODE)) != (SQ_CH_DESC_READ | (SQ_RESP_SLVERR << SQ_ERR_RESP_SHIFT))) tb_fail("descriptor read error: ERR_CODE 0x%x", value);
  if (sq_drv_err_addr() != desc) tb_fail("descriptor read error: ERR_ADDR 0x%llx, descriptor 0x%llx", (unsigned long long)sq_drv_err_addr(), (unsigned long long)desc);
  tb_wait(2000);
  for (tb_page_t *p = tb_mem.all; p; p = p->all_next)
    for (unsigned i = 0; i < TB_PAGE_BYTES; i++)
      if (p->count[i]) {
        tb_fail("descriptor read error: write at 0x%llx", (unsigned long long)((p->page << TB_PAGE_BITS) | i));
        i = TB_PAGE_BYTES;
      }

  /* restart */
  tb_err_clear();
  sq_drv_enable(0);
  sq_drv_enable(1);
  if ((value = sq_drv_read(SQ_REG_STATUS)) & SQ_STATUS_HALTED) tb_fail("HALTED not cleared by ENABLE 0 to 1");
  if (wait_ring(job_budget(job, 1), NULL) >= 0) check_last(&job[0]);
  sb_check_done(job, 1);
}

static void test_err_status_write(void) {
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  tb_job_t job;
  tb_job_ul(&job, 0, 8, 2, 0, 2, 1, 1);
  tb_job_layout(&job, NULL);
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  unsigned tail = sq_drv_tail();
  uint64_t desc = sq_drv_desc_addr(sq_drv_ring.head);
  tb_err_add(1, TB_ERR_WRITE, SQ_RESP_DECERR, desc, desc + SQ_DESC_BYTES);
  post(&job);
  sq_drv_kick();
  uint32_t irq_status = 0;
  if (sq_drv_wait_irq((uint32_t)job_budget(&job, 1), &irq_status) < 0) {
    tb_fail("status write error: no interrupt");
    return;
  }
  uint32_t value;
  if (!(irq_status & SQ_IRQ_HALT)) tb_fail("status write error: interrupt status 0x%x", irq_status);
  if (!((value = sq_drv_read(SQ_REG_STATUS)) & SQ_STATUS_HALTED)) tb_fail("status write error: STATUS 0x%x", value);
  if ((value = sq_drv_read(SQ_REG_CTRL)) & SQ_CTRL_ENABLE) tb_fail("status write error: ENABLE still set");
  if ((value = sq_drv_tail()) != tail) tb_fail("status write error: RING_TAIL moved to %u", value);
  if ((value = sq_drv_read(SQ_REG_ERR_CODE)) != (SQ_CH_DESC_WRITE | (SQ_RESP_DECERR << SQ_ERR_RESP_SHIFT))) tb_fail("status write error: ERR_CODE 0x%x", value);
  if (sq_drv_err_addr() != desc + 0x20)
    tb_fail("status write error: ERR_ADDR 0x%llx, burst at 0x%llx", (unsigned long long)sq_drv_err_addr(),
            (unsigned long long)(desc + 0x20));
  for (int g = 0; g < job.groups; g++) {
    uint64_t unwritten = 0;
    if (sb_check_group_outputs(&job, g, 1, &unwritten) || unwritten) tb_fail("status write error: group %d outputs", g);
  }
  sb_check_writes_inside(&job, 1);
}

/* committed case files, run in batches that fit the ring */
char tb_case_name[128];
char tb_case_dir[512] = "dv/tests/cases/top";

static int hex_bytes(const char *text, uint8_t *out, int max) {
  int n = 0;
  while (n < max && text[0] && text[1] && text[0] != '\n') {
    unsigned v;
    if (sscanf(text, "%2x", &v) != 1) break;
    out[n++] = (uint8_t)v;
    text += 2;
  }
  return n;
}

static void test_case_file(void) {
  static tb_job_t jobs[256];
  static char line[4096];
  char path[700];
  int count = 0;
  tb_watchdog(20000000);
  bring_up(RING_LOG2);
  snprintf(path, sizeof(path), "%s/%s.txt", tb_case_dir, tb_case_name);
  FILE *file = fopen(path, "r");
  if (!file) {
    tb_fail("case file %s cannot be opened", path);
    return;
  }
  while (fgets(line, sizeof(line), file)) {
    uint32_t regs[5];
    unsigned long long addr;
    int offset;
    if (!strncmp(line, "regs ", 5)) {
      if (sscanf(line + 5, "%x %x %x %x %x", &regs[0], &regs[1], &regs[2], &regs[3], &regs[4]) != 5) tb_fail("case: bad regs line");
      set_param(SQ_REG_SLOT_LEN, regs[0]);
      set_param(SQ_REG_PIVOT_THRESH, regs[1]);
      set_param(SQ_REG_RETRY_LOAD, regs[2]);
      set_param(SQ_REG_MMSE_FLOOR, regs[3]);
      set_param(SQ_REG_REF_FLOOR, regs[4]);
    } else if (!strncmp(line, "mem ", 4)) {
      uint8_t bytes[64];
      if (sscanf(line + 4, "%llx %n", &addr, &offset) < 1) tb_fail("case: bad mem line");
      int n = hex_bytes(line + 4 + offset, bytes, 64);
      for (int i = 0; i < n; i++) tb_map_write8(&tb_mem, addr + (uint64_t)i, bytes[i]);
    } else if (!strncmp(line, "desc ", 5)) {
      uint8_t bytes[64];
      if (hex_bytes(line + 5, bytes, 64) != 64) tb_fail("case: short descriptor");
      if (count < 256) tb_job_decode(&jobs[count++], bytes);
    } else if (!strncmp(line, "status ", 7) && count > 0) {
      sscanf(line + 7, "%x", &jobs[count - 1].file_status);
    }
  }
  fclose(file);
  printf("case %s: %d descriptors\n", tb_case_name, count);
  if (!count) tb_fail("case %s holds no descriptor", tb_case_name);

  /* each batch is checked alone, the model keeps its slot sums across batches */
  int batch = (1 << RING_LOG2) - 1;
  for (int first = 0; first < count; first += batch) {
    int n = count - first < batch ? count - first : batch;
    sb_clear();
    run_batch(&jobs[first], n, tb_case_name);
    for (int i = first; i < first + n; i++)
      if (jobs[i].res.status_word != jobs[i].file_status)
        tb_fail("case %s job %d: model status 0x%08x, case file 0x%08x", tb_case_name, i, jobs[i].res.status_word, jobs[i].file_status);
  }
}

static const tb_test_t case_test = {"case", test_case_file, 0};

/* one job from SQ_JOB="mode,N,L,first,last,G,S", for reproducing a failure */
static void test_job(void) {
  int v[7] = {0, 8, 2, 0, 1, 1, 1};
  const char *spec = getenv("SQ_JOB");
  tb_watchdog(3000000);
  bring_up(RING_LOG2);
  if (spec && sscanf(spec, "%d,%d,%d,%d,%d,%d,%d", &v[0], &v[1], &v[2], &v[3], &v[4], &v[5], &v[6]) != 7)
    tb_fail("SQ_JOB must be mode,N,L,first,last,G,S");
  run_one(v[0], v[1], v[2], v[3], v[4], v[5], v[6], spec ? spec : "default job");
}

static const tb_test_t tests[] = {
    {"smoke", test_smoke, 0},
    {"regs", test_regs, 0},
    {"ul_antennas", test_ul_antennas, 0},
    {"ul_layers", test_ul_layers, 0},
    {"ul_groups", test_ul_groups, 0},
    {"ul_symbols", test_ul_symbols, 0},
    {"ul_ring", test_ul_ring, 0},
    {"ul_random", test_ul_random, 0},
    {"ul_zf", test_ul_zf, 0},
    {"ul_zero_channel", test_ul_zero_channel, 0},
    {"ul_singular", test_ul_singular, 0},
    {"desc_invalid", test_desc_invalid, 0},
    {"admission", test_admission, 0},
    {"admission_slot", test_admission_slot, 0},
    {"ul_backpressure", test_ul_backpressure, 0},
    {"reset_mid_job", test_reset_mid_job, 0},
    {"abort", test_abort, 0},
    {"abort_prefetch", test_abort_prefetch, 0},
    {"disable_prefetch", test_disable_prefetch, 0},
    {"err_sample_read", test_err_sample_read, 0},
    {"err_sample_write", test_err_sample_write, 0},
    {"err_record_write", test_err_record_write, 0},
    {"err_desc_read", test_err_desc_read, 0},
    {"err_status_write", test_err_status_write, 0},
    {"ul_full", test_ul_full, 1},
    {"ul_full_backpressure", test_ul_full_backpressure, 1},
    {"job", test_job, 0},
    {"abort_one", test_abort_one, 0},
};

const tb_test_t *tb_find_test(const char *name) {
  if (!strncmp(name, "case_", 5)) {
    snprintf(tb_case_name, sizeof(tb_case_name), "%s", name + 5);
    return &case_test;
  }
  for (size_t i = 0; i < sizeof(tests) / sizeof(tests[0]); i++)
    if (!strcmp(tests[i].name, name)) return &tests[i];
  return NULL;
}

void tb_list_tests(void) {
  for (size_t i = 0; i < sizeof(tests) / sizeof(tests[0]); i++) printf("%s%s\n", tests[i].name, tests[i].long_run ? " long" : "");
}
