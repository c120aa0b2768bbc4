#include <string.h>

#include "ej_model_int.h"

#define EJ_V_ONE ((1 << 20) - 1)

/* pairs of step s in the round-robin ordering, returns N / 2 */
int ej_jac_pairs(int m, int step, int *p, int *q)
{
  int size = m + (m & 1);
  int last = size - 1;
  int k;

  for (k = 0; k < size / 2; k++) {
    int first;
    int second;
    if (k == 0) {
      first = step;
      second = last;
    } else {
      first = (step + k) % last;
      second = ((step - k) % last + last) % last;
    }
    p[k] = first < second ? first : second;
    q[k] = first < second ? second : first;
  }
  return size / 2;
}

void ej_jac_coeffs(int m, const int32_t *a, int pairs, const int *p, const int *q, int32_t *omc, int32_t *sine)
{
  int k;

  for (k = 0; k < pairs; k++) {
    int64_t x;
    int64_t y;
    int32_t xo;
    int32_t yo;
    int32_t zo;
    int32_t theta;
    int shift;
    int64_t c_prime;

    omc[k] = 0;
    sine[k] = 0;
    /* a pivot below 4 lsb only moves rounding noise */
    if (q[k] >= m || (a[EJ_AT(p[k], q[k])] > -4 && a[EJ_AT(p[k], q[k])] < 4))
      continue;

    x = ej_sat((int64_t)a[EJ_AT(q[k], q[k])] - a[EJ_AT(p[k], p[k])], EJ_A_W, 0);
    y = ej_sat(2 * (int64_t)a[EJ_AT(p[k], q[k])], EJ_A_W, 0);
    ej_cordic(EJ_COR_OP_VECTOR, 0, (int32_t)x, (int32_t)y, 0, &xo, &yo, &zo, &shift);
    theta = zo >> 1;
    ej_cordic(EJ_COR_OP_ROTATE, 0, 0, 0, theta, &xo, &yo, &zo, &shift);

    sine[k] = (int32_t)ej_sat(ej_round_shift(yo, 5), EJ_SIN_W, 0);
    c_prime = ej_round_shift(((int64_t)1 << 22) - xo, 3);
    if (c_prime < 0)
      c_prime = 0;
    if (c_prime > (1 << EJ_OMC_W) - 1)
      c_prime = (1 << EJ_OMC_W) - 1;
    omc[k] = (int32_t)c_prime;
  }
}

static int32_t at_or_zero(const int32_t *a, int m, int row, int col)
{
  return (row < m && col < m) ? a[EJ_AT(row, col)] : 0;
}

static void rotate(int vsat, int32_t *x, int32_t *y, int32_t omc, int32_t sine, uint32_t *sat)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  *sat += (uint32_t)ej_lane(EJ_ROT_OP_ROTATE, 0, vsat, *x, *y, omc, sine, 0, 0, &acc0, &acc1, &r0, &r1);
  *x = r0;
  *y = r1;
}

static void rotate_rows(int32_t block[2][2], int32_t omc, int32_t sine, uint32_t *sat)
{
  int col;
  for (col = 0; col < 2; col++)
    rotate(0, &block[0][col], &block[1][col], omc, sine, sat);
}

static void rotate_cols(int32_t block[2][2], int32_t omc, int32_t sine, uint32_t *sat)
{
  int row;
  for (row = 0; row < 2; row++)
    rotate(0, &block[row][0], &block[row][1], omc, sine, sat);
}

void ej_jac_step(int m, int pairs, const int *p, const int *q, const int32_t *omc, const int32_t *sine, int32_t *a,
                 int32_t *v, uint32_t *sat)
{
  int32_t old[EJ_N * EJ_N];
  int k;
  int l;
  int row;

  memcpy(old, a, sizeof(old));

  /* a blocks, the pass of the smaller pair index first */
  for (k = 0; k < pairs; k++)
    for (l = 0; l < pairs; l++) {
      int32_t block[2][2];
      int rows[2];
      int cols[2];
      int r;
      int c;

      rows[0] = p[k];
      rows[1] = q[k];
      cols[0] = p[l];
      cols[1] = q[l];
      for (r = 0; r < 2; r++)
        for (c = 0; c < 2; c++)
          block[r][c] = at_or_zero(old, m, rows[r], cols[c]);

      if (k <= l) {
        rotate_rows(block, omc[k], sine[k], sat);
        rotate_cols(block, omc[l], sine[l], sat);
      } else {
        rotate_cols(block, omc[l], sine[l], sat);
        rotate_rows(block, omc[k], sine[k], sat);
      }
      if (k == l) {
        block[0][1] = 0;
        block[1][0] = 0;
      }

      for (r = 0; r < 2; r++)
        for (c = 0; c < 2; c++)
          if (rows[r] < m && cols[c] < m)
            a[EJ_AT(rows[r], cols[c])] = block[r][c];
    }

  /* v rows */
  for (row = 0; row < m; row++)
    for (k = 0; k < pairs; k++) {
      int32_t x;
      int32_t y;
      if (q[k] >= m)
        continue;
      x = v[EJ_AT(row, p[k])];
      y = v[EJ_AT(row, q[k])];
      rotate(1, &x, &y, omc[k], sine[k], sat);
      v[EJ_AT(row, p[k])] = x;
      v[EJ_AT(row, q[k])] = y;
    }
}

/* exact sum for the decision, lane accumulators for the saturation count */
uint64_t ej_jac_offnorm(int m, const int32_t *a, uint32_t *sat)
{
  int64_t acc[EJ_LANES][2];
  int64_t sum = 0;
  int first = 1;
  int row;
  int half;
  int lane;

  for (row = 0; row < m; row++)
    for (half = 0; half * 8 < m; half++) {
      for (lane = 0; lane < EJ_LANES; lane++) {
        int32_t x[2];
        int32_t r0;
        int32_t r1;
        int n;
        for (n = 0; n < 2; n++) {
          int col = 8 * half + 2 * lane + n;
          x[n] = (col < m && col != row) ? a[EJ_AT(row, col)] : 0;
          sum += (int64_t)x[n] * (x[n] >> 6);
        }
        *sat += (uint32_t)ej_lane(first ? EJ_ROT_OP_DOT : EJ_ROT_OP_DOTACC, 0, 0, x[0], x[1], x[0] >> 6, x[1] >> 6, 0,
                                  0, &acc[lane][0], &acc[lane][1], &r0, &r1);
      }
      first = 0;
    }
  return (uint64_t)sum;
}

uint64_t ej_jac_threshold(int trace, int e)
{
  uint64_t clipped = (uint64_t)(uint32_t)trace;
  if (clipped > (1u << 22) - 1)
    clipped = (1u << 22) - 1;
  return (clipped * (clipped >> 6)) >> (2 * (e & 31));
}

/* descending, equal values keep ascending index order */
void ej_jac_sort(int m, const int32_t *a, int32_t *eig, int32_t *idx)
{
  int r;
  memset(eig, 0, sizeof(int32_t) * EJ_N);
  memset(idx, 0, sizeof(int32_t) * EJ_N);
  for (r = 0; r < m; r++) {
    int32_t value = a[EJ_AT(r, r)];
    int slot = r;
    while (slot > 0 && eig[slot - 1] < value) {
      eig[slot] = eig[slot - 1];
      idx[slot] = idx[slot - 1];
      slot--;
    }
    eig[slot] = value;
    idx[slot] = r;
  }
}

void ej_jac(int m, int thresh, int trace, const int32_t *a_in, int32_t *a, int32_t *v, int32_t *eig, int32_t *idx,
            int *sweeps, int *flags, uint32_t *sat)
{
  uint64_t threshold = ej_jac_threshold(trace, thresh);
  int converged = 0;
  int i;
  int j;
  int sweep;

  memset(a, 0, sizeof(int32_t) * EJ_N * EJ_N);
  memset(v, 0, sizeof(int32_t) * EJ_N * EJ_N);
  for (i = 0; i < m; i++) {
    for (j = 0; j < m; j++)
      a[EJ_AT(i, j)] = a_in[EJ_AT(i, j)];
    v[EJ_AT(i, i)] = EJ_V_ONE;
  }
  *flags = 0;
  *sweeps = 0;

  for (sweep = 1; sweep <= EJ_SWEEP_MAX; sweep++) {
    int steps = m - 1 + (m & 1);
    int step;
    for (step = 0; step < steps; step++) {
      int p[EJ_N / 2 + 1];
      int q[EJ_N / 2 + 1];
      int32_t omc[EJ_N / 2 + 1];
      int32_t sine[EJ_N / 2 + 1];
      int pairs = ej_jac_pairs(m, step, p, q);
      ej_jac_coeffs(m, a, pairs, p, q, omc, sine);
      ej_jac_step(m, pairs, p, q, omc, sine, a, v, sat);
    }
    *sweeps = sweep;
    converged = ej_jac_offnorm(m, a, sat) <= threshold;
    if (converged)
      break;
  }
  if (!converged)
    *flags |= 1 << EJ_FLAG_SWEEP_CAP;

  ej_jac_sort(m, a, eig, idx);
}

void ej_model_jac_run(int m, int thresh, int trace, const int32_t *a_in, int32_t *a_out, int32_t *v_out,
                      int32_t *eig, int32_t *idx, int *sweeps, int *flags)
{
  uint32_t sat = 0;
  if (m < EJ_M_MIN || m > EJ_M_MAX) {
    memset(a_out, 0, sizeof(int32_t) * EJ_N * EJ_N);
    memset(v_out, 0, sizeof(int32_t) * EJ_N * EJ_N);
    memset(eig, 0, sizeof(int32_t) * EJ_N);
    memset(idx, 0, sizeof(int32_t) * EJ_N);
    *sweeps = 0;
    *flags = 0;
    return;
  }
  ej_jac(m, thresh, trace, a_in, a_out, v_out, eig, idx, sweeps, flags, &sat);
}
