#include <assert.h>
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

static void unitary(const struct ej_job *job, int cell, int first, int32_t *y_re, int32_t *y_im)
{
  const int32_t *x_re = job->snap_re[cell];
  const int32_t *x_im = job->snap_im[cell];
  int m = job->desc.m;
  int i;

  for (i = 0; i < m / 2; i++) {
    int lo = first + i;
    int hi = first + m - 1 - i;
    y_re[2 * i] = x_re[lo] + x_re[hi];
    y_im[2 * i] = x_im[lo] + x_im[hi];
    y_re[2 * i + 1] = x_im[lo] - x_im[hi];
    y_im[2 * i + 1] = x_re[hi] - x_re[lo];
  }
  if (m & 1) {
    int center = first + m / 2;
    y_re[m - 1] = (int32_t)rnd((int64_t)x_re[center] * EJ_SQRT2_Q16, 16);
    y_im[m - 1] = (int32_t)rnd((int64_t)x_im[center] * EJ_SQRT2_Q16, 16);
  }
}

void ej_cov(struct ej_job *job)
{
  int64_t c[EJ_N * EJ_N];
  int64_t trace = 0;
  int64_t delta = 0;
  int64_t loaded;
  int64_t bound;
  int m = job->desc.m;
  int subarrays = job->desc.l - m + 1;
  int load = job->cfg.load;
  int exponent;
  int shift;
  int n;
  int p;
  int j;
  int k;

  memset(c, 0, sizeof(c));
  memset(job->a_in, 0, sizeof(job->a_in));
  memset(job->v, 0, sizeof(job->v));
  for (j = 0; j < m; j++)
    job->v[EJ_AT(j, j)] = (1 << 20) - 1;

  /* smoothing over subarrays and snapshots */
  for (n = 0; n <= job->desc.nx; n++) {
    for (p = 0; p < subarrays; p++) {
      int32_t y_re[EJ_N];
      int32_t y_im[EJ_N];
      unitary(job, n, p, y_re, y_im);
      for (j = 0; j < m; j++)
        for (k = 0; k < m; k++)
          c[EJ_AT(j, k)] += (int64_t)y_re[j] * y_re[k] + (int64_t)y_im[j] * y_im[k];
    }
  }
  bound = (int64_t)(job->desc.nx + 1) * subarrays << 33;
  for (j = 0; j < m; j++)
    for (k = 0; k < m; k++)
      assert(c[EJ_AT(j, k)] >= -bound && c[EJ_AT(j, k)] <= bound && bound < ((int64_t)1 << 41));

  /* trace and loading */
  for (j = 0; j < m; j++)
    trace += c[EJ_AT(j, j)];
  assert(trace >= 0 && trace < (job->desc.nx + 1) * (272 * ((int64_t)1 << 32) + (1 << 18)));
  if (load > 0)
    delta = (trace + ((int64_t)1 << (load - 1))) >> load;
  for (j = 0; j < m; j++)
    c[EJ_AT(j, j)] += delta;
  loaded = trace + m * delta;
  assert(loaded <= 9 * trace + 8 && loaded < ((int64_t)1 << EJ_COV_TRACE_W));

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
  assert(exponent >= 28 && exponent <= EJ_COV_TRACE_W - 1);
  job->trace = 0;
  for (j = 0; j < m; j++) {
    for (k = 0; k < m; k++)
      job->a_in[EJ_AT(j, k)] = (int32_t)rnd(c[EJ_AT(j, k)], shift);
    job->trace += job->a_in[EJ_AT(j, j)];
  }
  job->blk_exp += shift;
  assert(job->blk_exp >= -9 && job->blk_exp <= 53);
}
