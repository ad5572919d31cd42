#include <stdio.h>
#include <string.h>

#include "sq_driver.h"
#include "sq_regs.h"
#include "sq_tb_tests.h"

sq_model_regs_t tb_regs = {SQ_SLOT_LEN_RESET, SQ_PIVOT_THRESH_RESET, SQ_RETRY_LOAD_RESET, SQ_MMSE_FLOOR_RESET,
                           SQ_REF_FLOOR_RESET};

/* bytes the model wrote, with the number of jobs that wrote each */
static tb_map_t expect;
static uint64_t alloc_next;

#define MAX_REPORT 24

static void sb_check_record_after_outputs(const tb_job_t *job, int single);

/* memory layout */
void tb_alloc_reset(void) { alloc_next = 0x123400000ull; }

uint64_t tb_alloc(uint64_t bytes) {
  if (!alloc_next) tb_alloc_reset();
  uint64_t base = (alloc_next + 4095) & ~4095ull;
  base += 64ull * (tb_rand() % 64);
  alloc_next = base + bytes + 4096;
  return base;
}

int tb_job_groups(const sq_drv_job_t *d) {
  if (d->group <= 0 || d->last < d->first) return 0;
  return (d->last - d->first + 1 + d->group - 1) / d->group;
}

static int pow2_ceil(int v) {
  int p = 1;
  while (p < v) p <<= 1;
  return p;
}

void tb_job_ul(tb_job_t *job, int mode, int antennas, int layers, int first, int last, int group, int symbols) {
  memset(job, 0, sizeof(*job));
  job->d.dir = 0;
  job->d.mode = mode;
  job->d.antennas = antennas;
  job->d.layers = layers;
  job->d.first = first;
  job->d.last = last;
  job->d.group = group;
  job->d.symbols = symbols;
  job->d.noise = 0x3a83126fu;
  job->d.tag = tb_rand();
}

static uint32_t rand_iq(uint32_t amp) {
  if (!amp) return 0;
  int32_t re = (int32_t)(tb_rand() % (2 * amp + 1)) - (int32_t)amp;
  int32_t im = (int32_t)(tb_rand() % (2 * amp + 1)) - (int32_t)amp;
  if (re > 32767) re = 32767;
  if (im > 32767) im = 32767;
  return (uint32_t)(uint16_t)re | ((uint32_t)(uint16_t)im << 16);
}

static void fill_random(uint64_t addr, uint64_t bytes, uint32_t amp) {
  for (uint64_t i = 0; i < bytes; i += 4) tb_mem_write32(addr + i, rand_iq(amp));
}

/* a descriptor from a case file, its memory already in place */
void tb_job_decode(tb_job_t *job, const uint8_t *desc) {
  memset(job, 0, sizeof(*job));
  sq_drv_decode(desc, &job->d);
  memcpy(job->raw, desc, sizeof(job->raw));
  job->use_raw = 1;
  int n = job->d.antennas >= 8 ? job->d.antennas : 8;
  job->per_plane = n < 16 ? n : 16;
  job->planes = n / job->per_plane;
  job->layers_pad = pow2_ceil(job->d.layers > 0 ? job->d.layers : 1);
  job->groups = tb_job_groups(&job->d);
}

void tb_job_layout(tb_job_t *job, const tb_fill_t *fill) {
  sq_drv_job_t *d = &job->d;
  tb_fill_t def = {4096, 8192, 0, 0};
  if (!fill) fill = &def;
  int n = d->antennas > 0 ? d->antennas : 8;
  int layers = d->layers > 0 ? d->layers : 1;
  int per_plane = n < 16 ? n : 16;
  int planes = n / per_plane;
  int lp = pow2_ceil(layers);
  int subcarriers = 12 * (d->last + 1);
  if (subcarriers < 12) subcarriers = 12;
  job->groups = tb_job_groups(d);
  job->planes = planes;
  job->per_plane = per_plane;
  job->layers_pad = lp;

  uint64_t block = ((uint64_t)4 * n * layers + 63) / 64 * 64;
  d->ant_plane_stride = (uint32_t)(((uint64_t)4 * per_plane * subcarriers + 63) / 64 * 64 + 64u * (uint32_t)fill->plane_gap);
  d->ant_sym_stride = (uint32_t)((uint64_t)planes * d->ant_plane_stride + 64u * (uint32_t)fill->sym_gap);
  d->lay_sym_stride = (uint32_t)(((uint64_t)4 * lp * subcarriers + 63) / 64 * 64 + 64u * (uint32_t)fill->sym_gap);
  int symbols = d->symbols > 0 && d->symbols <= 14 ? d->symbols : 1;
  int groups = job->groups > 0 && job->groups < 600 ? job->groups : 1;

  d->h = tb_alloc(block * groups);
  d->in = tb_alloc((uint64_t)symbols * d->ant_sym_stride);
  d->out = tb_alloc((uint64_t)symbols * d->lay_sym_stride);
  d->rec = tb_alloc((uint64_t)128 * groups);
  tb_info("layout: h 0x%llx in 0x%llx out 0x%llx rec 0x%llx, strides %u %u %u", (unsigned long long)d->h,
          (unsigned long long)d->in, (unsigned long long)d->out, (unsigned long long)d->rec, d->ant_sym_stride,
          d->ant_plane_stride, d->lay_sym_stride);
  fill_random(d->h, block * groups, fill->h_amp);
  fill_random(d->in, (uint64_t)symbols * d->ant_sym_stride, fill->y_amp);
}

/* cost from the admission table, written apart from the model */
uint64_t tb_job_expected_cost(const tb_job_t *job, uint64_t *inv) {
  const sq_drv_job_t *d = &job->d;
  int n = d->antennas, l = d->layers;
  int planes = n / (n < 16 ? n : 16);
  uint64_t array = 0, inversion = 0;
  *inv = 0;
  if (d->group < 1 || n < 8 || l < 1 || d->last < d->first) return 0;
  uint64_t inv_group = l <= 8 ? ((uint64_t)5 * l * l * l + 15) / 16 : ((uint64_t)75 * l * l * l + 255) / 256;
  for (int rb = d->first; rb <= d->last; rb += d->group) {
    int gsize = d->last - rb + 1 < d->group ? d->last - rb + 1 : d->group;
    uint64_t elems = (uint64_t)12 * gsize * d->symbols;
    if (d->dir == 0)
      array += (uint64_t)planes * l + (uint64_t)planes * l + 8 + (elems + 7) / 8 * (uint64_t)(n > 16 ? n : 16) / 4;
    else
      array += (uint64_t)n + (uint64_t)planes * l + (elems + 15) / 16 * planes * (uint64_t)(l > 16 ? l : 16);
    inversion += inv_group;
  }
  *inv = inversion;
  return array;
}

/* model on an overlay of memory */
static uint8_t overlay_read8(void *ctx, uint64_t addr) {
  (void)ctx;
  tb_page_t *p = tb_map_page(&expect, addr, 0);
  unsigned off = (unsigned)(addr & (TB_PAGE_BYTES - 1));
  if (p && p->count[off]) return p->data[off];
  return tb_map_read8(&tb_mem, addr);
}

static void overlay_write8(void *ctx, uint64_t addr, uint8_t value) {
  (void)ctx;
  tb_page_t *p = tb_map_page(&expect, addr, 1);
  unsigned off = (unsigned)(addr & (TB_PAGE_BYTES - 1));
  p->data[off] = value;
  if (p->count[off] < 255) p->count[off]++;
}

void sb_reset(void) {
  sq_model_reset();
  sb_clear();
}

void sb_clear(void) {
  tb_map_clear(&expect);
  tb_map_clear_counts(&tb_mem);
  tb_wlog_clear();
  tb_err_events_clear();
}

void sb_predict(tb_job_t *job) {
  sq_model_mem_t mem = {overlay_read8, overlay_write8, NULL};
  job->model_rc = sq_model_run_job(&tb_regs, &mem, job->desc, &job->res);
  job->predicted = 1;
  if (job->model_rc != 0) tb_fail("model: run_job returned %d for the job at 0x%llx", job->model_rc, (unsigned long long)job->desc);
  tb_info("model: job 0x%08x status 0x%08x groups %u flags 0x%02x array %llu inversion %llu", job->d.tag,
          job->res.status_word, job->res.groups, job->res.record_flags_or, (unsigned long long)job->res.array_cycles,
          (unsigned long long)job->res.inv_cycles);
}

static int expected_byte(uint64_t addr, uint8_t *value) {
  tb_page_t *p = tb_map_page(&expect, addr, 0);
  unsigned off = (unsigned)(addr & (TB_PAGE_BYTES - 1));
  if (!p || !p->count[off]) return 0;
  *value = p->data[off];
  return 1;
}

uint32_t sb_record_word(const tb_job_t *job, int group, int offset) {
  return tb_mem_read32(job->d.rec + 128ull * group + offset);
}

/* where a byte belongs, for reports */
static void describe(const tb_job_t *jobs, int count, uint64_t addr, char *buf, size_t len) {
  for (int j = 0; j < count; j++) {
    const tb_job_t *job = &jobs[j];
    const sq_drv_job_t *d = &job->d;
    if (addr >= job->desc && addr < job->desc + 64) {
      snprintf(buf, len, "job %d descriptor byte %llu", j, (unsigned long long)(addr - job->desc));
      return;
    }
    if (addr >= d->rec && addr < d->rec + 128ull * job->groups) {
      snprintf(buf, len, "job %d record of group %llu byte 0x%02llx", j, (unsigned long long)((addr - d->rec) / 128),
               (unsigned long long)((addr - d->rec) % 128));
      return;
    }
    if (d->lay_sym_stride && addr >= d->out && addr < d->out + (uint64_t)d->symbols * d->lay_sym_stride) {
      uint64_t off = addr - d->out;
      uint64_t sym = off / d->lay_sym_stride, rem = off % d->lay_sym_stride;
      uint64_t k = rem / (4ull * job->layers_pad);
      uint64_t layer = rem % (4ull * job->layers_pad) / 4;
      int rb = (int)(k / 12);
      int group = d->group ? (rb - d->first) / d->group : -1;
      int gfirst = d->first + group * d->group;
      int gsize = d->last - gfirst + 1 < d->group ? d->last - gfirst + 1 : d->group;
      long elem = (long)sym * 12 * gsize + (long)k - 12L * gfirst;
      snprintf(buf, len, "job %d output group %d layer %llu element %ld (symbol %llu subcarrier %llu byte %llu)", j,
               group, (unsigned long long)layer, elem, (unsigned long long)sym, (unsigned long long)k,
               (unsigned long long)(rem % 4));
      return;
    }
  }
  snprintf(buf, len, "outside every region");
}

/* every byte the block wrote must be one the model wrote */
void sb_check_writes_inside(tb_job_t *jobs, int count) {
  uint64_t outside = 0;
  char where[160];
  for (tb_page_t *p = tb_mem.all; p; p = p->all_next) {
    for (unsigned i = 0; i < TB_PAGE_BYTES; i++) {
      if (!p->count[i]) continue;
      uint64_t addr = (p->page << TB_PAGE_BITS) | i;
      uint8_t value;
      if (expected_byte(addr, &value)) continue;
      if (outside++ < MAX_REPORT) {
        describe(jobs, count, addr, where, sizeof(where));
        tb_fail("write outside the expected bytes at 0x%llx (value 0x%02x), %s", (unsigned long long)addr,
                tb_map_read8(&tb_mem, addr), where);
      }
    }
  }
  if (outside) tb_fail("%llu bytes written outside the expected bytes", (unsigned long long)outside);
}

static int in_records(const tb_job_t *jobs, int count, uint64_t addr) {
  for (int j = 0; j < count; j++) {
    if (addr >= jobs[j].d.rec && addr < jobs[j].d.rec + 128ull * jobs[j].groups) return 1;
    if (addr >= jobs[j].desc + SQ_DESC_STATUS && addr < jobs[j].desc + SQ_DESC_STATUS + 4) return 1;
  }
  return 0;
}

/* every expected byte written with the model's value, records and status exactly once */
int sb_check_done(tb_job_t *jobs, int count) {
  uint64_t missing = 0, wrong = 0, repeated = 0, checked = 0;
  char where[160];
  for (tb_page_t *p = expect.all; p; p = p->all_next) {
    for (unsigned i = 0; i < TB_PAGE_BYTES; i++) {
      if (!p->count[i]) continue;
      uint64_t addr = (p->page << TB_PAGE_BITS) | i;
      uint8_t written = tb_map_count(&tb_mem, addr);
      uint8_t observed = tb_map_read8(&tb_mem, addr);
      checked++;
      if (!written) {
        if (missing++ < MAX_REPORT) {
          describe(jobs, count, addr, where, sizeof(where));
          tb_fail("byte 0x%llx not written, expected 0x%02x, %s", (unsigned long long)addr, p->data[i], where);
        }
      } else if (observed != p->data[i]) {
        if (wrong++ < MAX_REPORT) {
          describe(jobs, count, addr, where, sizeof(where));
          tb_fail("byte 0x%llx expected 0x%02x observed 0x%02x, %s", (unsigned long long)addr, p->data[i], observed,
                  where);
        }
      }
      if (written != p->count[i] && in_records(jobs, count, addr)) {
        if (repeated++ < MAX_REPORT) {
          describe(jobs, count, addr, where, sizeof(where));
          tb_fail("byte 0x%llx written %u times, by the model %u times, %s", (unsigned long long)addr, written,
                  p->count[i], where);
        }
      }
    }
  }
  sb_check_writes_inside(jobs, count);
  for (int j = 0; j < count; j++)
    if (jobs[j].d.lay_sym_stride && jobs[j].groups > 0) sb_check_record_after_outputs(&jobs[j], count == 1);
  if (missing || wrong || repeated)
    tb_fail("scoreboard: %llu bytes checked, %llu missing, %llu wrong, %llu with a wrong write count", (unsigned long long)checked,
            (unsigned long long)missing, (unsigned long long)wrong, (unsigned long long)repeated);
  else
    tb_info("scoreboard: %llu bytes match the model", (unsigned long long)checked);
  return (int)(missing + wrong + repeated);
}

/* outputs of one group against the model */
uint64_t sb_check_group_outputs(const tb_job_t *job, int group, int report, uint64_t *unwritten) {
  const sq_drv_job_t *d = &job->d;
  int gfirst = d->first + group * d->group;
  int gsize = d->last - gfirst + 1 < d->group ? d->last - gfirst + 1 : d->group;
  uint64_t bad = 0;
  for (int s = 0; s < d->symbols; s++)
    for (int k = 12 * gfirst; k < 12 * (gfirst + gsize); k++)
      for (int b = 0; b < 4 * job->layers_pad; b++) {
        uint64_t addr = d->out + (uint64_t)s * d->lay_sym_stride + 4ull * job->layers_pad * k + b;
        uint8_t value;
        if (!expected_byte(addr, &value)) continue;
        if (!tb_map_count(&tb_mem, addr)) {
          (*unwritten)++;
          continue;
        }
        if (tb_map_read8(&tb_mem, addr) != value) {
          if (report && bad < 4) {
            char where[160];
            describe(job, 1, addr, where, sizeof(where));
            tb_fail("byte 0x%llx expected 0x%02x observed 0x%02x, %s", (unsigned long long)addr, value,
                    tb_map_read8(&tb_mem, addr), where);
          }
          bad++;
        }
      }
  return bad;
}

/* a record is issued only after the write responses of its group's outputs */
static void sb_check_record_after_outputs(const tb_job_t *job, int single) {
  const sq_drv_job_t *d = &job->d;
  const tb_wburst_t *log;
  size_t n = tb_wlog(&log);
  uint64_t rec_end = d->rec + 128ull * job->groups;
  uint64_t out_end = d->out + (uint64_t)d->symbols * d->lay_sym_stride;
  uint64_t sc_bytes = 4ull * job->layers_pad;
  for (size_t i = 0; i < n; i++) {
    if (log[i].port != TB_PORT_M1 || log[i].addr < d->rec || log[i].addr >= rec_end) continue;
    int g = (int)((log[i].addr - d->rec) / 128);
    int gfirst = d->first + g * d->group;
    int gsize = d->last - gfirst + 1 < d->group ? d->last - gfirst + 1 : d->group;
    for (size_t k = 0; k < n; k++) {
      if (log[k].port == TB_PORT_DM || log[k].strobed_hi < d->out || log[k].strobed_lo >= out_end) continue;
      if (log[k].strobed_lo > log[k].strobed_hi) continue;

      /* overlapping jobs of one batch write the same bytes later, so only earlier bursts count */
      if (!single && log[k].aw_cycle > log[i].aw_cycle) continue;
      int hit = 0;
      for (int s = 0; s < d->symbols && !hit; s++) {
        uint64_t lo = d->out + (uint64_t)s * d->lay_sym_stride + sc_bytes * 12 * gfirst;
        uint64_t hi = lo + sc_bytes * 12 * gsize;
        hit = log[k].strobed_lo < hi && log[k].strobed_hi >= lo;
      }
      if (!hit) continue;
      if (!log[k].b_cycle || log[k].b_cycle > log[i].aw_cycle) {
        tb_fail("record of group %d issued at %llu, output write to 0x%llx-0x%llx issued at %llu acknowledged at %llu",
                g, (unsigned long long)log[i].aw_cycle, (unsigned long long)log[k].strobed_lo,
                (unsigned long long)log[k].strobed_hi, (unsigned long long)log[k].aw_cycle,
                (unsigned long long)log[k].b_cycle);
        return;
      }
    }
  }
}

/* a job ended by an abort or a bus error */
int sb_check_terminated(tb_job_t *job, int code, int strict_outputs) {
  const sq_drv_job_t *d = &job->d;
  int errors_before = tb_errors;
  uint32_t status = tb_mem_read32(job->desc + SQ_DESC_STATUS);
  uint32_t groups = (status & SQ_DSTAT_GROUPS_MASK) >> SQ_DSTAT_GROUPS_SHIFT;
  if ((status & SQ_DSTAT_CODE_MASK) != (uint32_t)code) tb_fail("status word 0x%08x, expected code %d", status, code);
  if (groups != (uint32_t)job->groups) tb_fail("status word 0x%08x reports %u groups, expected %d", status, groups, job->groups);
  for (int i = 0; i < 4; i++)
    if (tb_map_count(&tb_mem, job->desc + SQ_DESC_STATUS + i) != 1) tb_fail("status byte %d written %u times", i, tb_map_count(&tb_mem, job->desc + SQ_DESC_STATUS + i));

  /* record issue order and placement from the write log */
  const tb_wburst_t *log;
  size_t n = tb_wlog(&log);
  uint64_t last_addr = 0;
  uint64_t rec_end = d->rec + 128ull * job->groups;
  int done_groups = 0, other_groups = 0, first_other = -1, done_after_other = 0;
  for (size_t i = 0; i < n; i++) {
    if (log[i].addr < d->rec || log[i].addr >= rec_end) continue;
    if (log[i].port != TB_PORT_M1) tb_fail("record write on port %d at 0x%llx", log[i].port, (unsigned long long)log[i].addr);
    /* a record across a 4 KB boundary takes two bursts, so order is checked by address */
    if (last_addr && log[i].addr <= last_addr)
      tb_fail("record write at 0x%llx (group %llu) after one at 0x%llx", (unsigned long long)log[i].addr,
              (unsigned long long)((log[i].addr - d->rec) / 128), (unsigned long long)last_addr);
    last_addr = log[i].addr;
  }

  for (int g = 0; g < job->groups; g++) {
    uint64_t base = d->rec + 128ull * g;
    int once = 1;
    for (int i = 0; i < 128; i++)
      if (tb_map_count(&tb_mem, base + i) != 1) once = 0;
    if (!once) {
      tb_fail("record of group %d not written exactly once (byte 0 count %u)", g, tb_map_count(&tb_mem, base));
      continue;
    }
    int stored = 0;
    for (size_t i = 0; i < n; i++)
      if (log[i].addr == base) stored = log[i].resp == 0;
    if (!stored) continue;
    uint32_t w0 = tb_mem_read32(base + SQ_REC_INFO);
    int rstatus = (int)((w0 & SQ_REC_STATUS_MASK) >> SQ_REC_STATUS_SHIFT);
    if ((w0 & SQ_REC_GROUP_MASK) != (uint32_t)g) tb_fail("record of group %d holds index %u", g, w0 & SQ_REC_GROUP_MASK);
    if (rstatus == SQ_STATUS_DONE) {
      done_groups++;
      if (first_other >= 0) done_after_other++;
      for (int i = 0; i < 128; i++) {
        uint8_t value;
        if (expected_byte(base + i, &value) && tb_map_read8(&tb_mem, base + i) != value) {
          tb_fail("record of group %d byte 0x%02x expected 0x%02x observed 0x%02x", g, i, value, tb_map_read8(&tb_mem, base + i));
          break;
        }
      }
      uint64_t unwritten = 0;
      uint64_t bad = sb_check_group_outputs(job, g, 1, &unwritten);
      if (bad || unwritten)
        tb_fail("group %d has a DONE record but %llu wrong and %llu unwritten output bytes", g, (unsigned long long)bad,
                (unsigned long long)unwritten);
    } else {
      other_groups++;
      if (first_other < 0) first_other = g;
      if (rstatus != code) tb_fail("record of group %d has status %d, expected %d", g, rstatus, code);
      if (w0 & SQ_REC_FLAGS_MASK) tb_fail("record of group %d word 0 is 0x%08x, flags set", g, w0);
      if (sb_record_word(job, g, SQ_REC_TAG) != d->tag) tb_fail("record of group %d tag 0x%08x", g, sb_record_word(job, g, SQ_REC_TAG));
      for (int off = SQ_REC_LAMBDA; off < (int)SQ_REC_BYTES; off += 4)
        if (off != SQ_REC_TAG && sb_record_word(job, g, off)) {
          tb_fail("record of group %d word 0x%02x is 0x%08x, expected 0", g, off, sb_record_word(job, g, off));
          break;
        }
      uint64_t unwritten = 0;
      uint64_t bad = sb_check_group_outputs(job, g, strict_outputs, &unwritten);
      if (bad) {
        if (strict_outputs)
          tb_fail("group %d (record status %d) has %llu output bytes unlike the model", g, rstatus, (unsigned long long)bad);
        else
          tb_info("group %d (record status %d) has %llu output bytes unlike the model", g, rstatus, (unsigned long long)bad);
      }
    }
  }
  if (done_after_other) tb_fail("%d DONE records after the first terminated group %d", done_after_other, first_other);
  tb_info("terminated job: %d groups DONE, %d groups with status %d (first %d)", done_groups, other_groups, code, first_other);

  sb_check_record_after_outputs(job, 1);
  return tb_errors - errors_before;
}
