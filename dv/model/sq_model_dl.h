#ifndef SQ_MODEL_DL_H
#define SQ_MODEL_DL_H

#include "sq_model.h"

typedef struct {
  int mode, antennas, layers, first, last, group_size, symbols;
  uint32_t rho, tag;
  uint64_t h, in, out, rec;
  uint32_t ant_sym_stride, ant_plane_stride, lay_sym_stride;
  uint32_t retry_allowance;
} sq_dl_job_t;

/* Gram, loading, inversion and the retry of one group, shared with the uplink; 1 when singular.
   Without retry_allowed a failed first inversion is delivered singular with RETRY_DENIED. */
int sq_model_group_inverse(const sq_model_regs_t *regs, const uint32_t *h, int antennas, int n,
                           uint32_t lambda0, int retry_allowed, uint32_t *dmax_out,
                           uint32_t *lambda_out, uint32_t *flags, uint32_t *inverse);

/* array cycles of the Gram pass of one downlink group at D = 16 */
uint64_t sq_model_dl_gram_cycles(int antennas, int layers);

/* runs every group of an accepted downlink job; returns the OR of the record flags */
uint32_t sq_model_dl_job(const sq_model_regs_t *regs, const sq_model_mem_t *mem, const sq_dl_job_t *job);

#endif
