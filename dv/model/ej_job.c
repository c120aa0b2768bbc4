#include <string.h>

#include "ej_model_int.h"

static struct ej_job last_job;
static struct ej_job last_arms[2];

static void copy_prep(const struct ej_job *job, int32_t *snap_prep)
{
  int n;
  int ch;
  for (n = 0; n < EJ_SNAPS_MAX; n++) {
    for (ch = 0; ch < EJ_CH_MAX; ch++) {
      snap_prep[2 * EJ_CH_MAX * n + 2 * ch] = job->snap_re[n][ch];
      snap_prep[2 * EJ_CH_MAX * n + 2 * ch + 1] = job->snap_im[n][ch];
    }
  }
}

void ej_job_run(struct ej_job *job, struct ej_job *arms, const int32_t *cfg, const uint8_t *desc, const uint8_t *snap,
                int ring, int index, int desc_err, int snap_err)
{
  memset(job, 0, sizeof(*job));
  memset(arms, 0, 2 * sizeof(*arms));
  ej_cfg_unpack(cfg, &job->cfg);

  /* descriptor */
  if (desc_err) {
    job->code = EJ_CODE_DESC_ERROR;
    job->tag = ((uint32_t)(ring & 1) << EJ_DESC_ERR_RING_BIT) | (uint32_t)(index & ((1 << EJ_RING_IDX_W) - 1));
    return;
  }
  ej_desc_parse(desc, &job->desc);
  job->tag = job->desc.tag;
  job->code = ej_desc_check(&job->desc, &job->cfg);
  if (job->code != EJ_CODE_OK)
    return;

  /* snapshot */
  if (snap_err) {
    job->code = EJ_CODE_SNAP_ERROR;
    return;
  }

  if (job->desc.my != 0) {
    ej_two(job, arms, snap);
    return;
  }

  ej_prep(job, snap);
  ej_cov(job);
  memcpy(job->a, job->a_in, sizeof(job->a));
  if (!(job->flags & (1 << EJ_FLAG_ZERO_SIGNAL))) {
    int flags = 0;
    ej_jac(job->desc.m, job->cfg.thresh, job->trace, job->a_in, job->a, job->v, job->eig, job->idx, &job->sweeps,
           &flags, &job->sat);
    job->flags |= flags;
  }
  ej_mdl(job);
  if (job->desc.method == EJ_METHOD_ESPRIT)
    ej_esp(job);
  else
    ej_spec(job);
}

void ej_model_job(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int ring, int index, int desc_err,
                  int snap_err, uint8_t *rec)
{
  ej_job_run(&last_job, last_arms, cfg, desc, snap, ring, index, desc_err, snap_err);
  ej_rec_pack(&last_job, rec);
}

void ej_model_job_inject(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int ring, int index,
                         int desc_err, int snap_err, int inject, uint8_t *rec, int *taken, uint32_t *fault,
                         int *count)
{
  ej_job_run(&last_job, last_arms, cfg, desc, snap, ring, index, desc_err, snap_err);
  if (last_job.desc.my != 0)
    ej_two_inject(&last_job, last_arms, inject);
  else
    ej_store_inject(&last_job, inject);
  ej_rec_pack(&last_job, rec);
  *taken = last_job.inject_taken;
  *fault = last_job.store_fault;
  *count = last_job.store_count;
}

static void trace_of(const struct ej_job *job, int32_t *snap_prep, int32_t *a_in, int32_t *a_out, int32_t *v_out,
                     int32_t *eig, int32_t *idx, int *trace, int *blk_exp, int *sweeps)
{
  copy_prep(job, snap_prep);
  memcpy(a_in, job->a_in, sizeof(job->a_in));
  memcpy(a_out, job->a, sizeof(job->a));
  memcpy(v_out, job->v, sizeof(job->v));
  memcpy(eig, job->eig, sizeof(job->eig));
  memcpy(idx, job->idx, sizeof(job->idx));
  *trace = job->trace;
  *blk_exp = job->blk_exp;
  *sweeps = job->sweeps;
}

void ej_model_job_trace(int32_t *snap_prep, int32_t *a_in, int32_t *a_out, int32_t *v_out, int32_t *eig,
                        int32_t *idx, int *trace, int *blk_exp, int *sweeps)
{
  trace_of(last_job.desc.my != 0 ? &last_arms[0] : &last_job, snap_prep, a_in, a_out, v_out, eig, idx, trace,
           blk_exp, sweeps);
}

void ej_model_job_trace_arm(int arm, int32_t *snap_prep, int32_t *a_in, int32_t *a_out, int32_t *v_out,
                            int32_t *eig, int32_t *idx, int *trace, int *blk_exp, int *sweeps)
{
  trace_of(last_job.desc.my != 0 && (arm == 0 || arm == 1) ? &last_arms[arm] : &last_job, snap_prep, a_in, a_out,
           v_out, eig, idx, trace, blk_exp, sweeps);
}

void ej_model_job_esp(int arm, int32_t *ag, uint32_t *trace, int32_t *v2, int32_t *idx2, int *sweeps2, int32_t *h,
                      int *q, int32_t *d, int *m_sel, int32_t *nu, int *count, int *steps)
{
  const struct ej_job *job = last_job.desc.my != 0 && (arm == 0 || arm == 1) ? &last_arms[arm] : &last_job;
  memcpy(ag, job->esp_ag, sizeof(job->esp_ag));
  memcpy(v2, job->esp_v2, sizeof(job->esp_v2));
  memcpy(idx2, job->esp_idx2, sizeof(job->esp_idx2));
  memcpy(h, job->esp_h, sizeof(job->esp_h));
  memcpy(nu, job->esp_nu, sizeof(job->esp_nu));
  *trace = job->esp_trace;
  *sweeps2 = job->sweeps2;
  *q = job->esp_q;
  *d = job->esp_d;
  *m_sel = job->esp_m_sel;
  *count = job->esp_count;
  *steps = job->qr2;
}

void ej_model_prep_cov(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int32_t *snap_prep,
                       int32_t *a_in, int *trace, int *blk_exp, int *flags)
{
  struct ej_job job;

  memset(&job, 0, sizeof(job));
  ej_cfg_unpack(cfg, &job.cfg);
  ej_desc_parse(desc, &job.desc);
  if (job.desc.m >= EJ_M_MIN && job.desc.m <= EJ_M_MAX && job.desc.l >= job.desc.m && job.desc.l <= EJ_CH_MAX &&
      job.desc.nx < EJ_SNAPS_MAX) {
    ej_prep(&job, snap);
    ej_cov(&job);
  }
  copy_prep(&job, snap_prep);
  memcpy(a_in, job.a_in, sizeof(job.a_in));
  *trace = job.trace;
  *blk_exp = job.blk_exp;
  *flags = job.flags;
}

void ej_model_back(int m, int l, int kreq, int flags, int start, int step, int count, const int32_t *eig,
                   const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out, int32_t *eigidx,
                   int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out)
{
  ej_model_back_nx(m, l, 0, kreq, flags, start, step, count, eig, idx, v, k, noise, eig_out, eigidx, angle, peakm,
                   peake, flags_out);
}

static void back_run(int m, int l, int nx, int kreq, int alt_m, int flags, int start, int step, int count,
                     const int32_t *eig, const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out,
                     int32_t *eigidx, int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out, int *found)
{
  struct ej_job job;
  int n;

  memset(&job, 0, sizeof(job));
  if (m < EJ_M_MIN || m > EJ_M_MAX || l < m || l > EJ_CH_MAX || nx < 0 || nx >= EJ_SNAPS_MAX || kreq < 0 ||
      kreq > EJ_K_MAX || count < 1 || count > EJ_BIN_MAX)
    job.flags = 1 << EJ_FLAG_ZERO_SIGNAL;
  job.desc.m = m;
  job.desc.l = l;
  job.desc.nx = nx;
  job.desc.k = kreq;
  job.desc.my = alt_m;
  job.desc.start = (int)ej_sext(start, EJ_Q15_W);
  job.desc.step = (int)ej_zext(step, EJ_Q15_W);
  job.desc.count = count;
  job.flags |= flags & (1 << EJ_FLAG_ZERO_SIGNAL);
  for (n = 0; n < EJ_N; n++) {
    job.eig[n] = n < m ? eig[n] : 0;
    job.idx[n] = n < m ? idx[n] & (EJ_N - 1) : 0;
  }
  memcpy(job.v, v, sizeof(job.v));

  ej_mdl(&job);
  ej_spec(&job);

  *k = job.k;
  *noise = job.noise;
  for (n = 0; n < EJ_K_MAX; n++) {
    eig_out[n] = job.eig_sig[n];
    eigidx[n] = job.idx_sig[n];
    angle[n] = job.angle[n];
    peakm[n] = job.peak_m[n];
    peake[n] = job.peak_e[n];
  }
  *flags_out = flags | (job.flags & (1 << EJ_FLAG_FEWER_PEAKS));
  *found = job.found;
}

void ej_model_back_nx(int m, int l, int nx, int kreq, int flags, int start, int step, int count, const int32_t *eig,
                      const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out, int32_t *eigidx,
                      int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out)
{
  int found;
  back_run(m, l, nx, kreq, 0, flags, start, step, count, eig, idx, v, k, noise, eig_out, eigidx, angle, peakm, peake,
           flags_out, &found);
}

void ej_model_back_arm(int m, int l, int nx, int kreq, int alt_m, int flags, int start, int step, int count,
                       const int32_t *eig, const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out,
                       int32_t *eigidx, int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out, int *found)
{
  back_run(m, l, nx, kreq, alt_m != 0, flags, start, step, count, eig, idx, v, k, noise, eig_out, eigidx, angle,
           peakm, peake, flags_out, found);
}

void ej_model_pair(int l, int ly, int nx, int job_exp, int fx, const int32_t *u, int fy, const int32_t *v,
                   const int32_t *window, int *k, int32_t *angle, int32_t *angle_y, int32_t *peakm, int32_t *peake,
                   int *weak_pair, int64_t *pair_sum, int64_t *group_sum)
{
  static struct ej_job job;
  int n;
  int ch;

  memset(&job, 0, sizeof(job));
  job.desc.l = l;
  job.cfg.ly = ly;
  job.desc.nx = nx;
  job.shift[EJ_LAYOUT_JOB] = (job_exp - 12) / 2;
  job.arm[0].found = fx;
  job.arm[1].found = fy;
  for (n = 0; n < EJ_K_MAX; n++) {
    job.arm[0].angle[n] = (int32_t)ej_sext(u[n], EJ_Q15_W);
    job.arm[1].angle[n] = (int32_t)ej_sext(v[n], EJ_Q15_W);
  }
  for (n = 0; n < EJ_SNAPS_MAX; n++)
    for (ch = 0; ch < EJ_CH_MAX; ch++) {
      job.snap_re[n][ch] = (int32_t)ej_sext(window[2 * EJ_CH_MAX * n + 2 * ch], EJ_SNAP_W);
      job.snap_im[n][ch] = (int32_t)ej_sext(window[2 * EJ_CH_MAX * n + 2 * ch + 1], EJ_SNAP_W);
    }
  if (l >= EJ_M_MIN && ly >= EJ_M_MIN && l + ly - 1 <= EJ_CH_MAX && nx >= 0 && nx < EJ_SNAPS_MAX && fx >= 1 &&
      fx <= EJ_K_MAX && fy >= 1 && fy <= EJ_K_MAX)
    ej_pair(&job);

  *k = job.k;
  *weak_pair = job.weak_pair;
  for (n = 0; n < EJ_K_MAX; n++) {
    angle[n] = job.angle[n];
    angle_y[n] = job.angle_y[n];
    peakm[n] = job.peak_m[n];
    peake[n] = job.peak_e[n];
  }
  for (n = 0; n < EJ_K_MAX * EJ_K_MAX; n++) {
    pair_sum[n] = job.pair_sum[n / EJ_K_MAX][n % EJ_K_MAX];
    group_sum[n] = job.group_sum[n / EJ_K_MAX][n % EJ_K_MAX];
  }
}
