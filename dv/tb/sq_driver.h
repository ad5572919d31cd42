#ifndef SQ_DRIVER_H
#define SQ_DRIVER_H

#include <stdint.h>

typedef struct {
  int dir, mode, antennas, layers, group, symbols, slot;
  int first, last;
  uint32_t noise, tag;
  uint64_t h, in, out, rec;
  uint32_t ant_sym_stride, ant_plane_stride, lay_sym_stride;
  uint32_t ctrl_raw;
  int use_ctrl_raw;
} sq_drv_job_t;

typedef struct {
  uint64_t base;
  unsigned log2;
  unsigned head;
} sq_drv_ring_t;

extern sq_drv_ring_t sq_drv_ring;

void sq_drv_write(uint32_t reg, uint32_t value);
uint32_t sq_drv_read(uint32_t reg);
void sq_drv_expect_slverr(uint32_t reg, int write);

void sq_drv_init(void);
void sq_drv_ring_setup(uint64_t base, unsigned log2);
void sq_drv_enable(int on);
void sq_drv_abort(void);
uint32_t sq_drv_ctrl_word(const sq_drv_job_t *job);
void sq_drv_encode(const sq_drv_job_t *job, uint8_t *desc);
uint64_t sq_drv_post(const sq_drv_job_t *job);
uint64_t sq_drv_post_raw(const uint8_t *desc);
void sq_drv_decode(const uint8_t *desc, sq_drv_job_t *job);
void sq_drv_kick(void);
unsigned sq_drv_tail(void);
int sq_drv_wait_irq(uint32_t max_cycles, uint32_t *irq_status);
int sq_drv_wait_idle(uint32_t max_cycles);
int sq_drv_wait_tail(unsigned tail, uint32_t max_cycles);
uint64_t sq_drv_err_addr(void);
uint64_t sq_drv_desc_addr(unsigned index);

#endif
