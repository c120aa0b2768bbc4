#include <string.h>

#include "ej_model_int.h"

struct ej_minimum {
  int bin;
  int32_t depth;
};

static int32_t grid_sine(const struct ej_job *job, int bin)
{
  return (int32_t)ej_sext(job->desc.start + (int64_t)bin * job->desc.step, EJ_Q15_W);
}

static int32_t lane_result(int op, int shift, int32_t a0, int32_t b0, uint32_t *sat)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  *sat += (uint32_t)ej_lane(op, shift, 0, a0, 0, b0, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  return r0;
}

/* D(u) of one bin, lsb 2^-18 */
static int32_t scan_bin(const struct ej_job *job, int32_t sine, int32_t weight[EJ_K_MAX][EJ_N], uint32_t *sat)
{
  int m = job->desc.m;
  int64_t proj[EJ_K_MAX];
  int64_t q[EJ_K_MAX];
  int64_t high[EJ_K_MAX];
  int64_t low[EJ_K_MAX];
  int64_t acc[4][2];
  int64_t square;
  int64_t depth;
  int i;
  int j;
  int lane;

  for (j = 0; j < EJ_K_MAX; j++)
    proj[j] = (m & 1) ? (int64_t)weight[j][m - 1] * ((int64_t)1 << 21) : 0;

  /* steering vector and projections */
  for (i = m / 2 - 1; i >= 0; i--) {
    int32_t phase = (int32_t)ej_zext((int64_t)(2 * i - m + 1) * sine * 128, EJ_ANG_W);
    int32_t cos_part;
    int32_t sin_part;
    int32_t zo;
    int shift;
    int32_t r0;
    int32_t r1;
    ej_cordic(EJ_COR_OP_ROTATE, 1, 0, 0, phase, &cos_part, &sin_part, &zo, &shift);
    cos_part >>= 1;
    sin_part >>= 1;
    for (lane = 0; lane < 2; lane++) {
      *sat += (uint32_t)ej_lane(EJ_ROT_OP_DOT, 0, 0, cos_part, sin_part, weight[2 * lane][2 * i],
                                weight[2 * lane][2 * i + 1], weight[2 * lane + 1][2 * i],
                                weight[2 * lane + 1][2 * i + 1], &acc[lane][0], &acc[lane][1], &r0, &r1);
      proj[2 * lane] += acc[lane][0];
      proj[2 * lane + 1] += acc[lane][1];
    }
  }

  /* exact squares, split over two lanes */
  for (j = 0; j < EJ_K_MAX; j++) {
    q[j] = (proj[j] + ((int64_t)1 << 17)) >> 18;
    high[j] = q[j] >> 6;
    low[j] = q[j] - 64 * high[j];
  }
  for (lane = 2; lane < 4; lane++) {
    int32_t r0;
    int32_t r1;
    int first = 2 * (lane - 2);
    *sat += (uint32_t)ej_lane(EJ_ROT_OP_DOT, 0, 0, (int32_t)q[first], (int32_t)q[first + 1], (int32_t)high[first],
                              (int32_t)high[first + 1], (int32_t)low[first], (int32_t)low[first + 1], &acc[lane][0],
                              &acc[lane][1], &r0, &r1);
  }
  square = 64 * (acc[2][0] + acc[3][0]) + acc[2][1] + acc[3][1];
  depth = ((int64_t)m * ((int64_t)1 << 40) - square + ((int64_t)1 << 21)) >> 22;
  if (depth < 0)
    depth = 0;
  if (depth > (1 << 22) - 1)
    depth = (1 << 22) - 1;
  return (int32_t)depth;
}

void ej_spec(struct ej_job *job)
{
  int32_t depth[EJ_BIN_MAX];
  int32_t weight[EJ_K_MAX][EJ_N];
  struct ej_minimum kept[EJ_K_MAX];
  int32_t peak_m[EJ_K_MAX];
  int32_t peak_e[EJ_K_MAX];
  int32_t angle[EJ_K_MAX];
  int count = job->desc.count;
  int full_circle = (int64_t)count * job->desc.step == ((int64_t)1 << 16);
  int m = job->desc.m;
  int found = 0;
  int bin;
  int j;
  int row;

  memset(job->angle, 0, sizeof(job->angle));
  memset(job->peak_m, 0, sizeof(job->peak_m));
  memset(job->peak_e, 0, sizeof(job->peak_e));
  job->found = 0;
  if (job->k == 0 || (job->flags & (1 << EJ_FLAG_ZERO_SIGNAL)))
    return;

  /* eigenvector operands */
  memset(weight, 0, sizeof(weight));
  for (j = 0; j < job->k; j++)
    for (row = 0; row < m; row++) {
      int64_t value = ((int64_t)job->v[EJ_AT(row, job->idx_sig[j])] + 4) >> 3;
      weight[j][row] = (int32_t)ej_sat(value, EJ_LANE_B_W, 0);
    }

  for (bin = 0; bin < count; bin++)
    depth[bin] = scan_bin(job, grid_sine(job, bin), weight, &job->sat);

  /* minima, the k deepest, ties to the lower bin */
  for (bin = 0; bin < count; bin++) {
    int left = bin > 0 ? bin - 1 : (full_circle ? count - 1 : -1);
    int right = bin < count - 1 ? bin + 1 : (full_circle ? 0 : -1);
    int slot;
    if (left >= 0 && !(depth[bin] < depth[left]))
      continue;
    if (right >= 0 && !(depth[bin] <= depth[right]))
      continue;
    slot = found < job->k ? found : job->k;
    while (slot > 0 && kept[slot - 1].depth > depth[bin]) {
      if (slot < job->k)
        kept[slot] = kept[slot - 1];
      slot--;
    }
    if (slot < job->k) {
      kept[slot].bin = bin;
      kept[slot].depth = depth[bin];
    }
    if (found < job->k)
      found++;
  }
  if (found < job->k)
    job->flags |= 1 << EJ_FLAG_FEWER_PEAKS;
  job->found = found;

  /* refinement and peak values */
  for (j = 0; j < found; j++) {
    int b = kept[j].bin;
    int left = b > 0 ? b - 1 : (full_circle ? count - 1 : -1);
    int right = b < count - 1 ? b + 1 : (full_circle ? 0 : -1);
    int32_t sine = grid_sine(job, b);
    int32_t vertex = depth[b];
    int32_t xo;
    int32_t q;
    int32_t zo;
    int e;

    angle[j] = sine;
    if (left >= 0 && right >= 0) {
      int32_t num = depth[left] - depth[right];
      int32_t den = depth[left] - 2 * depth[b] + depth[right];
      int32_t delta;
      int64_t value;
      ej_cordic(EJ_COR_OP_RECIP, 0, den, num, 0, &xo, &q, &zo, &e);
      delta = lane_result(EJ_ROT_OP_CMUL, 6 - e, q, 1, &job->sat);
      if (delta > (1 << 16))
        delta = 1 << 16;
      if (delta < -(1 << 16))
        delta = -(1 << 16);
      angle[j] = (int32_t)ej_sext(sine + lane_result(EJ_ROT_OP_CMUL, 19, 4 * job->desc.step, delta, &job->sat),
                                  EJ_Q15_W);
      value = depth[b] - (int64_t)lane_result(EJ_ROT_OP_CMUL, 19, num, delta, &job->sat);
      vertex = (int32_t)(value < 0 ? 0 : value);
    }

    ej_cordic(EJ_COR_OP_RECIP, 0, vertex, 1, 0, &xo, &q, &zo, &e);
    if (q >= (1 << 22)) {
      peak_m[j] = q >> 7;
      peak_e[j] = e + 18;
    } else if (q >= (1 << 21)) {
      peak_m[j] = q >> 6;
      peak_e[j] = e + 17;
    } else {
      peak_m[j] = q >> 5;
      peak_e[j] = e + 16;
    }
  }

  /* strongest first, then the lower bin */
  for (j = 0; j < found; j++) {
    int slot = j;
    int32_t this_m = peak_m[j];
    int32_t this_e = peak_e[j];
    int32_t this_angle = angle[j];
    int this_bin = kept[j].bin;
    while (slot > 0) {
      int before = slot - 1;
      int stronger = this_e > job->peak_e[before] ||
                     (this_e == job->peak_e[before] &&
                      (this_m > job->peak_m[before] || (this_m == job->peak_m[before] && this_bin < kept[before].bin)));
      if (!stronger)
        break;
      job->peak_e[slot] = job->peak_e[before];
      job->peak_m[slot] = job->peak_m[before];
      job->angle[slot] = job->angle[before];
      kept[slot].bin = kept[before].bin;
      slot--;
    }
    job->peak_e[slot] = this_e;
    job->peak_m[slot] = this_m;
    job->angle[slot] = this_angle;
    kept[slot].bin = this_bin;
  }
}
