#include <assert.h>
#include <string.h>

#include "ej_model_int.h"

static int lead(int64_t value)
{
  int position = 0;
  while (value >> (position + 1))
    position++;
  return position;
}

static int arm_length(const struct ej_job *job, int arm)
{
  return arm ? job->cfg.ly : job->desc.l;
}

/* element e of the y arm is the corner for e = 0 and channel l - 1 + e after it */
static int element_channel(const struct ej_job *job, int arm, int e)
{
  return (arm == 0 || e == 0) ? e : job->desc.l - 1 + e;
}

/* beam of one angle on one snapshot of the pairing window in job->snap_re and snap_im, rounded by t */
static void beam(struct ej_job *job, int arm, int n, int32_t angle, int t, int32_t *beam_re, int32_t *beam_im)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int e;

  for (e = 0; e < arm_length(job, arm); e++) {
    int32_t phase = (int32_t)ej_zext((int64_t)e * angle * 256, EJ_ANG_W);
    int ch = element_channel(job, arm, e);
    int32_t xo;
    int32_t yo;
    int32_t zo;
    int32_t r0;
    int32_t r1;
    int32_t c;
    int32_t s;
    int shift;
    ej_cordic(EJ_COR_OP_ROTATE, 0, 0, 0, phase, &xo, &yo, &zo, &shift);
    c = (xo + 32) >> 6;
    s = (yo + 32) >> 6;
    job->sat += (uint32_t)ej_lane(e == 0 ? EJ_ROT_OP_DOT : EJ_ROT_OP_DOTACC, 0, 0, job->snap_re[n][ch],
                                  job->snap_im[n][ch], c, s, -s, c, &acc0, &acc1, &r0, &r1);
  }
  *beam_re = (int32_t)((acc0 + ((int64_t)1 << (t - 1))) >> t);
  *beam_im = (int32_t)((acc1 + ((int64_t)1 << (t - 1))) >> t);
  assert(*beam_re >= -92685 && *beam_re <= 92685 && *beam_im >= -92685 && *beam_im <= 92685);
}

static int64_t dot(struct ej_job *job, int32_t a_re, int32_t a_im, int32_t b_re, int32_t b_im)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  job->sat += (uint32_t)ej_lane(EJ_ROT_OP_DOT, 0, 0, a_re, a_im, b_re, b_im, 0, 0, &acc0, &acc1, &r0, &r1);
  return acc0;
}

/* onto maps from the long arm's angles, in lexicographic order, the first of the highest score;
   pair_sum[i][j] is P of long-arm angle i and short-arm angle j */
void ej_pair_map(int f_long, int f_short, int l_long, int l_short, const int64_t pair_sum[EJ_K_MAX][EJ_K_MAX],
                 const int64_t group_sum[EJ_K_MAX][EJ_K_MAX], int *best)
{
  int64_t best_score = 0;
  int map[EJ_K_MAX];
  int candidates = 1;
  int found_best = 0;
  int candidate;
  int i;
  int j;

  for (i = 0; i < f_long; i++)
    candidates *= f_short;
  for (candidate = 0; candidate < candidates; candidate++) {
    int used = 0;
    int64_t score;
    int64_t sum_p = 0;
    int64_t sum_g = 0;
    int digits = candidate;
    for (i = f_long - 1; i >= 0; i--) {
      map[i] = digits % f_short;
      digits /= f_short;
      used |= 1 << map[i];
    }
    if (used != (1 << f_short) - 1)
      continue;
    for (i = 0; i < f_long; i++) {
      sum_p += pair_sum[i][map[i]];
      for (j = i + 1; j < f_long; j++)
        if (map[i] == map[j])
          sum_g += group_sum[i][j];
    }
    score = l_long * sum_p - l_short * sum_g;
    assert(score > -((int64_t)1 << 45) && score < ((int64_t)1 << 45));
    if (!found_best || score > best_score) {
      found_best = 1;
      best_score = score;
      memcpy(best, map, sizeof(map));
    }
  }
}

void ej_pair(struct ej_job *job)
{
  int32_t beam_re[2][EJ_K_MAX];
  int32_t beam_im[2][EJ_K_MAX];
  int64_t pair_sum[EJ_K_MAX][EJ_K_MAX];
  int64_t group_sum[EJ_K_MAX][EJ_K_MAX];
  int64_t oriented[EJ_K_MAX][EJ_K_MAX];
  int64_t power[EJ_K_MAX];
  int fx = job->arm[0].found;
  int fy = job->arm[1].found;
  int long_arm = fx >= fy ? 0 : 1;
  int f_long = long_arm ? fy : fx;
  int f_short = long_arm ? fx : fy;
  int l_long = arm_length(job, long_arm);
  int l_short = arm_length(job, 1 - long_arm);
  int longest = job->desc.l > job->cfg.ly ? job->desc.l : job->cfg.ly;
  int order[EJ_K_MAX];
  int best[EJ_K_MAX];
  int t = 15;
  int n;
  int i;
  int j;
  int q;
  uint32_t sat_before = job->sat;

  while ((1 << (t - 15)) < longest)
    t++;

  /* pair sums over the snapshots */
  memset(pair_sum, 0, sizeof(pair_sum));
  memset(group_sum, 0, sizeof(group_sum));
  for (n = 0; n <= job->desc.nx; n++) {
    for (i = 0; i < fx; i++)
      beam(job, 0, n, job->arm[0].angle[i], t, &beam_re[0][i], &beam_im[0][i]);
    for (j = 0; j < fy; j++)
      beam(job, 1, n, job->arm[1].angle[j], t, &beam_re[1][j], &beam_im[1][j]);
    for (i = 0; i < fx; i++)
      for (j = 0; j < fy; j++)
        pair_sum[i][j] += dot(job, beam_re[0][i], beam_im[0][i], beam_re[1][j], beam_im[1][j]);
    if (fx != fy)
      for (i = 0; i < f_long; i++)
        for (j = i + 1; j < f_long; j++)
          group_sum[i][j] += dot(job, beam_re[long_arm][i], beam_im[long_arm][i], beam_re[long_arm][j],
                                 beam_im[long_arm][j]);
  }

  for (i = 0; i < EJ_K_MAX; i++)
    for (j = 0; j < EJ_K_MAX; j++)
      assert(pair_sum[i][j] > -((int64_t)1 << 37) && pair_sum[i][j] < ((int64_t)1 << 37) &&
             group_sum[i][j] > -((int64_t)1 << 37) && group_sum[i][j] < ((int64_t)1 << 37));
  for (i = 0; i < f_long; i++)
    for (j = 0; j < f_short; j++)
      oriented[i][j] = long_arm ? pair_sum[j][i] : pair_sum[i][j];
  ej_pair_map(f_long, f_short, l_long, l_short, oriented, group_sum, best);
  assert(job->sat == sat_before);
  memcpy(job->pair_sum, pair_sum, sizeof(pair_sum));
  memcpy(job->group_sum, group_sum, sizeof(group_sum));

  /* pairs by power, equal powers in long-arm order */
  for (i = 0; i < f_long; i++) {
    power[i] = oriented[i][best[i]];
    for (q = i; q > 0 && power[order[q - 1]] < power[i]; q--)
      order[q] = order[q - 1];
    order[q] = i;
  }

  job->k = f_long;
  job->weak_pair = 0;
  memset(job->angle, 0, sizeof(job->angle));
  memset(job->angle_y, 0, sizeof(job->angle_y));
  memset(job->peak_m, 0, sizeof(job->peak_m));
  memset(job->peak_e, 0, sizeof(job->peak_e));
  for (q = 0; q < f_long; q++) {
    int64_t w = power[order[q]];
    i = order[q];
    job->angle[q] = job->arm[0].angle[long_arm ? best[i] : i];
    job->angle_y[q] = job->arm[1].angle[long_arm ? i : best[i]];
    if (w > 0) {
      int e = lead(w);
      job->peak_m[q] = (int32_t)((w << 15) >> e);
      job->peak_e[q] = e + 2 * t + 2 * job->shift[EJ_LAYOUT_JOB] - 42;
    } else {
      job->weak_pair = 1;
    }
  }
}
