#include <string.h>

#include "ej_model_int.h"

/* sqrt 2 in Q1.16 */
#define EJ_SQRT2_Q16 92682

static int64_t rnd(int64_t value, int shift)
{
  if (shift == 0)
    return value;
  return (value + ((int64_t)1 << (shift - 1)) - (value < 0 ? 1 : 0)) >> shift;
}

static void unitary(const struct ej_job *job, int first, int32_t *y_re, int32_t *y_im)
{
  int m = job->desc.m;
  int i;

  for (i = 0; i < m / 2; i++) {
    int lo = first + i;
    int hi = first + m - 1 - i;
    y_re[2 * i] = job->snap_re[lo] + job->snap_re[hi];
    y_im[2 * i] = job->snap_im[lo] + job->snap_im[hi];
    y_re[2 * i + 1] = job->snap_im[lo] - job->snap_im[hi];
    y_im[2 * i + 1] = job->snap_re[hi] - job->snap_re[lo];
  }
  if (m & 1) {
    int center = first + m / 2;
    y_re[m - 1] = (int32_t)rnd((int64_t)job->snap_re[center] * EJ_SQRT2_Q16, 16);
    y_im[m - 1] = (int32_t)rnd((int64_t)job->snap_im[center] * EJ_SQRT2_Q16, 16);
  }
}

void ej_cov(struct ej_job *job)
{
  int64_t c[EJ_N * EJ_N];
  int64_t trace = 0;
  int64_t delta = 0;
  int64_t loaded;
  int m = job->desc.m;
  int subarrays = job->desc.l - m + 1;
  int load = job->cfg.load;
  int exponent;
  int shift;
  int p;
  int j;
  int k;

  memset(c, 0, sizeof(c));
  memset(job->a_in, 0, sizeof(job->a_in));
  memset(job->v, 0, sizeof(job->v));
  for (j = 0; j < m; j++)
    job->v[EJ_AT(j, j)] = (1 << 20) - 1;

  /* smoothing over subarrays, exact in the 40-bit accumulators */
  for (p = 0; p < subarrays; p++) {
    int32_t y_re[EJ_N];
    int32_t y_im[EJ_N];
    unitary(job, p, y_re, y_im);
    for (j = 0; j < m; j++)
      for (k = 0; k < m; k++)
        c[EJ_AT(j, k)] += (int64_t)y_re[j] * y_re[k] + (int64_t)y_im[j] * y_im[k];
  }

  /* trace and loading */
  for (j = 0; j < m; j++)
    trace += c[EJ_AT(j, j)];
  if (load > 0)
    delta = (trace + ((int64_t)1 << (load - 1))) >> load;
  for (j = 0; j < m; j++)
    c[EJ_AT(j, j)] += delta;
  loaded = trace + m * delta;

  if (loaded == 0) {
    job->flags |= 1 << EJ_FLAG_ZERO_SIGNAL;
    job->trace = 0;
    job->blk_exp = 0;
    return;
  }

  /* exponent and a codes */
  exponent = 0;
  while (loaded >> (exponent + 1))
    exponent++;
  shift = exponent - 21;
  job->trace = 0;
  for (j = 0; j < m; j++) {
    for (k = 0; k < m; k++)
      job->a_in[EJ_AT(j, k)] = (int32_t)rnd(c[EJ_AT(j, k)], shift);
    job->trace += job->a_in[EJ_AT(j, j)];
  }
  job->blk_exp += shift;
}
