#include <string.h>

#include "ej_model_int.h"

/* arm 1 is a 1-D job of the y arm's geometry, so cov, jac, mdl and spec run unchanged */
static void run_arm(struct ej_job *job, struct ej_job *arm_job, int arm)
{
  int layout = arm ? EJ_LAYOUT_Y : EJ_LAYOUT_X;
  int channels[EJ_CH_MAX];
  int count = ej_prep_layout(job, layout, channels);
  struct ej_arm *out = &job->arm[arm];

  *arm_job = *job;
  arm_job->flags = 0;
  if (arm) {
    arm_job->desc.l = job->cfg.ly;
    arm_job->desc.m = job->desc.my;
    arm_job->desc.start = job->desc.start_y;
    arm_job->desc.step = job->desc.step_y;
  }
  ej_prep_fill(arm_job, channels, count, job->shift[layout]);
  arm_job->blk_exp = 2 * job->shift[layout] + 12;

  ej_cov(arm_job);
  memcpy(arm_job->a, arm_job->a_in, sizeof(arm_job->a));
  if (!(arm_job->flags & (1 << EJ_FLAG_ZERO_SIGNAL))) {
    int flags = 0;
    ej_jac(arm_job->desc.m, arm_job->cfg.thresh, arm_job->trace, arm_job->a_in, arm_job->a, arm_job->v, arm_job->eig,
           arm_job->idx, &arm_job->sweeps, &flags, &arm_job->sat);
    arm_job->flags |= flags;
  }
  ej_mdl(arm_job);
  if (arm_job->desc.method == EJ_METHOD_ESPRIT)
    ej_esp(arm_job);
  else
    ej_spec(arm_job);
  job->sat = arm_job->sat;

  out->code = arm_job->code;
  out->flags = arm_job->flags;
  out->blk_exp = arm_job->blk_exp;
  out->sweeps = arm_job->sweeps;
  out->k = arm_job->k;
  out->noise = arm_job->noise;
  out->found = arm_job->found;
  memcpy(out->angle, arm_job->angle, sizeof(out->angle));
  out->sweeps2 = arm_job->sweeps2;
  out->qr2 = arm_job->qr2;
}

void ej_two(struct ej_job *job, struct ej_job *arms, const uint8_t *snap)
{
  const int zero = 1 << EJ_FLAG_ZERO_SIGNAL;
  int channels[EJ_CH_MAX];
  int count;

  ej_prep_two(job, snap);

  /* an arm 0 without signal ends the job */
  run_arm(job, &arms[0], 0);
  job->flags = job->arm[0].flags;
  if (job->flags & zero)
    return;

  run_arm(job, &arms[1], 1);
  job->flags |= job->arm[1].flags;
  if (job->flags & zero)
    return;

  if (job->arm[0].found == 0 || job->arm[1].found == 0) {
    job->flags |= 1 << EJ_FLAG_FEWER_PEAKS;
    return;
  }

  /* pairing window at the job shift */
  count = ej_prep_layout(job, EJ_LAYOUT_JOB, channels);
  ej_prep_fill(job, channels, count, job->shift[EJ_LAYOUT_JOB]);
  ej_pair(job);
}

/* the injection is taken by the covariance pass of arm 0 only */
void ej_two_inject(struct ej_job *job, struct ej_job *arms, int inject)
{
  if (job->code != EJ_CODE_OK) {
    ej_store_inject(job, inject);
    return;
  }
  ej_store_inject(&arms[0], inject);
  job->inject_taken = arms[0].inject_taken;
  job->store_fault = arms[0].store_fault;
  job->store_count = arms[0].store_count;
  if (arms[0].code != EJ_CODE_OK)
    job->code = arms[0].code;
}
