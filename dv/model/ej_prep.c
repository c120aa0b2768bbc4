#include "ej_model_int.h"

static int32_t snap_part(const uint8_t *snap, int channel, int part)
{
  const uint8_t *bytes = snap + 4 * channel + 2 * part;
  return (int32_t)ej_sext(bytes[0] | (bytes[1] << 8), EJ_SNAP_W);
}

static uint32_t redundant(int32_t value)
{
  return (uint32_t)(value >= 0 ? value : -value - 1);
}

/* snapshot n of the job starts at byte 128 n of snap */
void ej_prep(struct ej_job *job, const uint8_t *snap)
{
  int32_t z_re[EJ_SNAPS_MAX][EJ_CH_MAX];
  int32_t z_im[EJ_SNAPS_MAX][EJ_CH_MAX];
  uint32_t any = 0;
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int width = 0;
  int shift;
  int n;
  int ch;

  /* calibration of every snapshot */
  for (n = 0; n <= job->desc.nx; n++) {
    const uint8_t *cell = snap + EJ_SNAP_BYTES * n;
    for (ch = 0; ch < job->desc.l; ch++) {
      int source = job->cfg.chmap[ch];
      uint32_t gain = job->cfg.cal[job->desc.calset & 3][ch];
      int32_t gain_re = (int32_t)ej_sext(gain & 0xffff, EJ_CAL_W);
      int32_t gain_im = (int32_t)ej_sext(gain >> 16, EJ_CAL_W);
      job->sat += (uint32_t)ej_lane(EJ_ROT_OP_CMUL, 9, 0, snap_part(cell, source, 0), snap_part(cell, source, 1),
                                    gain_re, gain_im, 0, 0, &acc0, &acc1, &z_re[n][ch], &z_im[n][ch]);
      any |= redundant(z_re[n][ch]) | redundant(z_im[n][ch]);
    }
  }

  /* one block exponent for the job */
  while (any >> width)
    width++;
  shift = width - 15;

  /* normalization */
  for (n = 0; n < EJ_SNAPS_MAX; n++) {
    for (ch = 0; ch < EJ_CH_MAX; ch++) {
      int32_t x_re = 0;
      int32_t x_im = 0;
      if (n <= job->desc.nx && ch < job->desc.l) {
        int up = shift < 0 ? -shift : 0;
        int down = shift > 0 ? shift : 0;
        job->sat += (uint32_t)ej_lane(EJ_ROT_OP_CMUL, down, 0, z_re[n][ch], z_im[n][ch], 1 << up, 0, 0, 0, &acc0,
                                      &acc1, &x_re, &x_im);
        x_re = (int32_t)ej_sat(x_re, EJ_SNAP_W, 0);
        x_im = (int32_t)ej_sat(x_im, EJ_SNAP_W, 0);
      }
      job->snap_re[n][ch] = x_re;
      job->snap_im[n][ch] = x_im;
    }
  }

  job->blk_exp = 2 * shift + 12;
}
