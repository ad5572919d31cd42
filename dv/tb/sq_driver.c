#include <string.h>

#include "sq_driver.h"
#include "sq_regs.h"
#include "sq_tb.h"

sq_drv_ring_t sq_drv_ring;

void sq_drv_write(uint32_t reg, uint32_t value) {
  if (tb_apb_write_raw(reg, value, 0xf)) tb_fail("apb write 0x%03x: unexpected pslverr", reg);
}

uint32_t sq_drv_read(uint32_t reg) {
  uint32_t value;
  if (tb_apb_read_raw(reg, &value)) tb_fail("apb read 0x%03x: unexpected pslverr", reg);
  return value;
}

void sq_drv_expect_slverr(uint32_t reg, int write) {
  uint32_t value = 0;
  int err = write ? tb_apb_write_raw(reg, 0xffffffffu, 0xf) : tb_apb_read_raw(reg, &value);
  if (!err) tb_fail("apb %s 0x%03x: pslverr expected", write ? "write" : "read", reg);
  if (!write && value) tb_fail("apb read 0x%03x: unmapped read returned 0x%08x", reg, value);
}

void sq_drv_init(void) {
  sq_drv_write(SQ_REG_IRQ_ENABLE, SQ_IRQ_MASK);
}

uint64_t sq_drv_desc_addr(unsigned index) { return sq_drv_ring.base + (uint64_t)SQ_DESC_BYTES * index; }

void sq_drv_ring_setup(uint64_t base, unsigned log2) {
  sq_drv_ring.base = base;
  sq_drv_ring.log2 = log2;
  sq_drv_write(SQ_REG_RING_BASE_LO, (uint32_t)base);
  sq_drv_write(SQ_REG_RING_BASE_HI, (uint32_t)(base >> 32));
  sq_drv_write(SQ_REG_RING_SIZE, log2);
  sq_drv_ring.head = sq_drv_tail();
  sq_drv_write(SQ_REG_RING_HEAD, sq_drv_ring.head);
}

unsigned sq_drv_tail(void) { return sq_drv_read(SQ_REG_RING_TAIL) & SQ_RING_TAIL_MASK; }

void sq_drv_enable(int on) { sq_drv_write(SQ_REG_CTRL, on ? SQ_CTRL_ENABLE : 0); }

void sq_drv_abort(void) { sq_drv_write(SQ_REG_CTRL, SQ_CTRL_ABORT); }

uint32_t sq_drv_ctrl_word(const sq_drv_job_t *job) {
  if (job->use_ctrl_raw) return job->ctrl_raw;
  return (((uint32_t)job->dir << SQ_DESC_DIR_SHIFT) & SQ_DESC_DIR_MASK) |
         (((uint32_t)job->mode << SQ_DESC_MODE_SHIFT) & SQ_DESC_MODE_MASK) |
         (((uint32_t)job->antennas << SQ_DESC_ANT_SHIFT) & SQ_DESC_ANT_MASK) |
         (((uint32_t)job->layers << SQ_DESC_LAYERS_SHIFT) & SQ_DESC_LAYERS_MASK) |
         (((uint32_t)job->group << SQ_DESC_GROUP_SHIFT) & SQ_DESC_GROUP_MASK) |
         (((uint32_t)job->symbols << SQ_DESC_SYMBOLS_SHIFT) & SQ_DESC_SYMBOLS_MASK) |
         (((uint32_t)job->slot << SQ_DESC_SLOT_SHIFT) & SQ_DESC_SLOT_MASK);
}

static void put32(uint8_t *p, uint32_t v) {
  for (int i = 0; i < 4; i++) p[i] = (uint8_t)(v >> (8 * i));
}

static void put64(uint8_t *p, uint64_t v) {
  put32(p, (uint32_t)v);
  put32(p + 4, (uint32_t)(v >> 32));
}

void sq_drv_encode(const sq_drv_job_t *job, uint8_t *desc) {
  memset(desc, 0, SQ_DESC_BYTES);
  put32(desc + SQ_DESC_CTRL, sq_drv_ctrl_word(job));
  put32(desc + SQ_DESC_RANGE, (((uint32_t)job->first << SQ_DESC_FIRST_SHIFT) & SQ_DESC_FIRST_MASK) |
                                   (((uint32_t)job->last << SQ_DESC_LAST_SHIFT) & SQ_DESC_LAST_MASK));
  put32(desc + SQ_DESC_NOISE, job->noise);
  put32(desc + SQ_DESC_TAG, job->tag);
  put64(desc + SQ_DESC_H, job->h);
  put64(desc + SQ_DESC_IN, job->in);
  put64(desc + SQ_DESC_OUT, job->out);
  put64(desc + SQ_DESC_REC, job->rec);
  put32(desc + SQ_DESC_ANT_SYM_STRIDE, job->ant_sym_stride);
  put32(desc + SQ_DESC_ANT_PLANE_STRIDE, job->ant_plane_stride);
  put32(desc + SQ_DESC_LAY_SYM_STRIDE, job->lay_sym_stride);
  put32(desc + SQ_DESC_STATUS, SQ_STATUS_PENDING);
}

static uint32_t get32(const uint8_t *p) {
  return (uint32_t)p[0] | ((uint32_t)p[1] << 8) | ((uint32_t)p[2] << 16) | ((uint32_t)p[3] << 24);
}

static uint64_t get64(const uint8_t *p) { return (uint64_t)get32(p) | ((uint64_t)get32(p + 4) << 32); }

void sq_drv_decode(const uint8_t *desc, sq_drv_job_t *job) {
  uint32_t ctrl = get32(desc + SQ_DESC_CTRL);
  uint32_t range = get32(desc + SQ_DESC_RANGE);
  memset(job, 0, sizeof(*job));
  job->dir = (int)((ctrl & SQ_DESC_DIR_MASK) >> SQ_DESC_DIR_SHIFT);
  job->mode = (int)((ctrl & SQ_DESC_MODE_MASK) >> SQ_DESC_MODE_SHIFT);
  job->antennas = (int)((ctrl & SQ_DESC_ANT_MASK) >> SQ_DESC_ANT_SHIFT);
  job->layers = (int)((ctrl & SQ_DESC_LAYERS_MASK) >> SQ_DESC_LAYERS_SHIFT);
  job->group = (int)((ctrl & SQ_DESC_GROUP_MASK) >> SQ_DESC_GROUP_SHIFT);
  job->symbols = (int)((ctrl & SQ_DESC_SYMBOLS_MASK) >> SQ_DESC_SYMBOLS_SHIFT);
  job->slot = (int)((ctrl & SQ_DESC_SLOT_MASK) >> SQ_DESC_SLOT_SHIFT);
  job->first = (int)((range & SQ_DESC_FIRST_MASK) >> SQ_DESC_FIRST_SHIFT);
  job->last = (int)((range & SQ_DESC_LAST_MASK) >> SQ_DESC_LAST_SHIFT);
  job->noise = get32(desc + SQ_DESC_NOISE);
  job->tag = get32(desc + SQ_DESC_TAG);
  job->h = get64(desc + SQ_DESC_H);
  job->in = get64(desc + SQ_DESC_IN);
  job->out = get64(desc + SQ_DESC_OUT);
  job->rec = get64(desc + SQ_DESC_REC);
  job->ant_sym_stride = get32(desc + SQ_DESC_ANT_SYM_STRIDE);
  job->ant_plane_stride = get32(desc + SQ_DESC_ANT_PLANE_STRIDE);
  job->lay_sym_stride = get32(desc + SQ_DESC_LAY_SYM_STRIDE);
  if (ctrl & SQ_DESC_CTRL_RESERVED) {
    job->ctrl_raw = ctrl;
    job->use_ctrl_raw = 1;
  }
}

/* fills the entry at the head, the block sees it after sq_drv_kick */
uint64_t sq_drv_post_raw(const uint8_t *desc) {
  uint64_t addr = sq_drv_desc_addr(sq_drv_ring.head);
  for (unsigned i = 0; i < SQ_DESC_BYTES; i++) tb_map_write8(&tb_mem, addr + i, desc[i]);
  sq_drv_ring.head = (sq_drv_ring.head + 1) & ((1u << sq_drv_ring.log2) - 1) & SQ_RING_HEAD_MASK;
  return addr;
}

uint64_t sq_drv_post(const sq_drv_job_t *job) {
  uint8_t desc[SQ_DESC_BYTES];
  sq_drv_encode(job, desc);
  return sq_drv_post_raw(desc);
}

void sq_drv_kick(void) { sq_drv_write(SQ_REG_RING_HEAD, sq_drv_ring.head); }

/* waits for the interrupt and clears what it found */
int sq_drv_wait_irq(uint32_t max_cycles, uint32_t *irq_status) {
  int waited = tb_wait_irq(max_cycles);
  *irq_status = 0;
  if (waited < 0) return -1;
  *irq_status = sq_drv_read(SQ_REG_IRQ_STATUS);
  sq_drv_write(SQ_REG_IRQ_STATUS, *irq_status);
  return waited;
}

int sq_drv_wait_idle(uint32_t max_cycles) {
  uint64_t start = tb_cycle();
  while (tb_cycle() - start < max_cycles) {
    if (sq_drv_read(SQ_REG_STATUS) & SQ_STATUS_IDLE) return (int)(tb_cycle() - start);
    tb_wait(16);
  }
  return -1;
}

int sq_drv_wait_tail(unsigned tail, uint32_t max_cycles) {
  uint64_t start = tb_cycle();
  while (tb_cycle() - start < max_cycles) {
    if (sq_drv_tail() == tail) return (int)(tb_cycle() - start);
    uint32_t irq_status;
    sq_drv_wait_irq(4096, &irq_status);
  }
  return -1;
}

uint64_t sq_drv_err_addr(void) {
  uint64_t lo = sq_drv_read(SQ_REG_ERR_ADDR_LO);
  uint64_t hi = sq_drv_read(SQ_REG_ERR_ADDR_HI);
  return lo | (hi << 32);
}
