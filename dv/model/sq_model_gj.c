#include <string.h>

#include "sq_model.h"
#include "sq_fp.h"

#define MAX_DIM 16

int sq_model_gj(int n, const uint32_t *a, uint32_t thresh, uint32_t *b)
{
  sq_cf_t m[MAX_DIM][MAX_DIM];
  sq_cf_t pivot_row[MAX_DIM], inv, mult, zero = {0, 0};
  int perm[MAX_DIM], step_of_row[MAX_DIM], used[MAX_DIM];
  int i, j, k, r;
  uint32_t best, mag, rr;

  if (n < 1 || n > MAX_DIM)
    return 1;

  for (i = 0; i < n; i++) {
    used[i] = 0;
    for (j = 0; j < n; j++) {
      m[i][j].re = a[2 * (i * n + j)];
      m[i][j].im = a[2 * (i * n + j) + 1];
    }
  }

  for (k = 0; k < n; k++) {
    /* pivot search, unsigned compare of the patterns */
    r = -1;
    best = 0;
    for (i = 0; i < n; i++) {
      if (used[i])
        continue;
      mag = sq_mag2(m[i][k]);
      if (r < 0 || mag > best) {
        r = i;
        best = mag;
      }
    }
    perm[k] = r;
    used[r] = 1;
    step_of_row[r] = k;

    if (sq_fle(best, thresh)) {
      memset(b, 0, sizeof(uint32_t) * 2 * n * n);
      return 1;
    }

    /* normalization */
    rr = sq_recip(best);
    inv.re = sq_fmul(m[r][k].re, rr);
    inv.im = sq_fmul(m[r][k].im ^ 0x80000000u, rr);
    for (j = 0; j < n; j++)
      if (j != k)
        m[r][j] = sq_cmul(m[r][j], inv);
    m[r][k] = inv;
    memcpy(pivot_row, m[r], sizeof pivot_row);

    /* elimination */
    for (i = 0; i < n; i++) {
      if (i == r)
        continue;
      mult = m[i][k];
      for (j = 0; j < n; j++)
        if (j != k)
          m[i][j] = sq_cmsub(m[i][j], mult, pivot_row[j]);
      m[i][k] = sq_cmsub(zero, mult, inv);
    }
  }

  /* read out through the permutation */
  for (k = 0; k < n; k++)
    for (j = 0; j < n; j++) {
      b[2 * (k * n + j)] = m[perm[k]][step_of_row[j]].re;
      b[2 * (k * n + j) + 1] = m[perm[k]][step_of_row[j]].im;
    }
  return 0;
}
