#include <stdint.h>
#include <string.h>

#include "sq_model.h"
#include "sq_regs.h"

#define RING_ENTRIES_MAX 256u
#define RING_BYTES (RING_ENTRIES_MAX * SQ_DESC_BYTES)

static uint8_t ring[RING_BYTES];
static uint64_t ring_base;

static int in_ring(uint64_t addr)
{
  return addr >= ring_base && addr - ring_base < RING_BYTES;
}

static uint8_t ring_read8(void *ctx, uint64_t addr)
{
  (void)ctx;
  return in_ring(addr) ? ring[addr - ring_base] : 0;
}

/* the model's own writes are dropped so that the ring holds only what the block wrote */
static void drop_write8(void *ctx, uint64_t addr, uint8_t value)
{
  (void)ctx;
  (void)addr;
  (void)value;
}

void jobq_ring_init(uint64_t base)
{
  ring_base = base;
  memset(ring, 0, sizeof ring);
}

uint32_t jobq_mem_read32(uint64_t addr)
{
  uint32_t value = 0;
  int i;
  for (i = 0; i < 4; i++)
    value |= (uint32_t)ring_read8(0, addr + (uint64_t)i) << (8 * i);
  return value;
}

void jobq_mem_write32(uint64_t addr, uint32_t value, uint32_t strobe)
{
  int i;
  for (i = 0; i < 4; i++)
    if (((strobe >> i) & 1u) && in_ring(addr + (uint64_t)i))
      ring[addr + (uint64_t)i - ring_base] = (uint8_t)(value >> (8 * i));
}

void jobq_model_reset(void)
{
  sq_model_reset();
}

/* Hands one descriptor to the model as the block consumes it. Returns the status word the model
   writes for an INVALID or REFUSED job, or 0 for an accepted job. */
uint32_t jobq_model_consume(uint64_t desc_addr, uint32_t slot_len, uint32_t retry_max)
{
  sq_model_regs_t regs;
  sq_model_mem_t mem;
  sq_model_result_t res;
  uint32_t code;

  memset(&regs, 0, sizeof regs);
  regs.slot_len = slot_len;
  regs.pivot_thresh = SQ_PIVOT_THRESH_RESET;
  regs.retry_load = SQ_RETRY_LOAD_RESET;
  regs.mmse_floor = SQ_MMSE_FLOOR_RESET;
  regs.ref_floor = SQ_REF_FLOOR_RESET;
  mem.read8 = ring_read8;
  mem.write8 = drop_write8;
  mem.ctx = 0;

  /* an accepted downlink job returns -1 after admission, which is all that is needed here */
  memset(&res, 0, sizeof res);
  sq_model_set_retry_max(retry_max);
  (void)sq_model_run_job(&regs, &mem, desc_addr, &res);
  code = res.status_word & SQ_DSTAT_CODE_MASK;
  if (code == SQ_STATUS_INVALID || code == SQ_STATUS_REFUSED)
    return res.status_word;
  return 0;
}

void jobq_model_cost(uint32_t dir, uint32_t antennas, uint32_t layers, uint32_t first, uint32_t last,
                   uint32_t group_size, uint32_t symbols, uint64_t *array_cycles,
                   uint64_t *inv_cycles)
{
  /* the cost of the groups alone; the testbench adds its own rendering of the retry charge */
  sq_model_set_retry_max(0);
  sq_model_cost((int)dir, (int)antennas, (int)layers, (int)first, (int)last, (int)group_size,
                (int)symbols, array_cycles, inv_cycles);
}
