#ifndef SQ_FP_H
#define SQ_FP_H

#include <stdint.h>

uint32_t sq_flush(uint32_t x);
int sq_is_nan(uint32_t x);
int sq_fle(uint32_t a, uint32_t b);
int sq_flt(uint32_t a, uint32_t b);

/* complex binary32, re and im patterns */
typedef struct {
  uint32_t re, im;
} sq_cf_t;

sq_cf_t sq_cmul(sq_cf_t a, sq_cf_t b);
sq_cf_t sq_cmsub(sq_cf_t c, sq_cf_t a, sq_cf_t b);
uint32_t sq_mag2(sq_cf_t a);
sq_cf_t sq_cscale(sq_cf_t a, uint32_t s);

#endif
