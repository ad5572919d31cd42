#include <stdint.h>

#include "Vsq_tb_top__Dpi.h"
#include "sq_model.h"

/* the model reads byte by byte, so one line is kept on this side */
static long long cached_line = -1;
static uint8_t cached[64];

static uint8_t model_read8(void *context, uint64_t addr) {
  (void)context;
  long long line = (long long)(addr >> 6);
  if (line != cached_line) {
    svBitVecVal value[16];
    sq_tb_model_line(line, value);
    for (int i = 0; i < 64; i++) cached[i] = (uint8_t)(value[i / 4] >> (8 * (i % 4)));
    cached_line = line;
  }
  return cached[addr & 63];
}

static void model_write8(void *context, uint64_t addr, uint8_t value) {
  (void)context;
  sq_tb_model_write8((long long)addr, value);
  if ((long long)(addr >> 6) == cached_line) cached[addr & 63] = value;
}

int sq_tb_model_run(long long desc, unsigned int slot_len, unsigned int pivot_thresh,
                    unsigned int retry_load, unsigned int mmse_floor, unsigned int ref_floor,
                    unsigned int retry_max, unsigned int *status_word, unsigned int *groups, unsigned int *flags_or,
                    unsigned long long *array_cycles, unsigned long long *inv_cycles) {
  sq_model_regs_t regs = {slot_len, pivot_thresh, retry_load, mmse_floor, ref_floor};
  sq_model_mem_t mem = {model_read8, model_write8, 0};
  sq_model_result_t result = {};
  cached_line = -1;
  sq_model_set_retry_max(retry_max);
  int rc = sq_model_run_job(&regs, &mem, (uint64_t)desc, &result);
  cached_line = -1;
  *status_word = result.status_word;
  *groups = result.groups;
  *flags_or = result.record_flags_or;
  *array_cycles = result.array_cycles;
  *inv_cycles = result.inv_cycles;
  return rc;
}

void sq_tb_model_reset() { sq_model_reset(); }

void sq_tb_model_cost(int dir, int antennas, int layers, int first, int last, int group_size,
                      int symbols, unsigned int retry_max, unsigned long long *array_cycles,
                      unsigned long long *inv_cycles) {
  uint64_t array = 0, inv = 0;
  sq_model_set_retry_max(retry_max);
  sq_model_cost(dir, antennas, layers, first, last, group_size, symbols, &array, &inv);
  *array_cycles = array;
  *inv_cycles = inv;
}
