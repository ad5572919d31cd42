#ifndef SQ_MODEL_DL_H
#define SQ_MODEL_DL_H

#include "sq_model.h"

typedef struct {
  int mode, antennas, layers, first, last, group_size, symbols;
  uint32_t rho, tag;
  uint64_t h, in, out, rec;
  uint32_t ant_sym_stride, ant_plane_stride, lay_sym_stride;
} sq_dl_job_t;

/* runs every group of an accepted downlink job; returns the OR of the record flags */
uint32_t sq_model_dl_job(const sq_model_regs_t *regs, const sq_model_mem_t *mem, const sq_dl_job_t *job);

#endif
