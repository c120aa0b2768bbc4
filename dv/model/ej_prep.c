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
static void calibrate(struct ej_job *job, const uint8_t *snap, int channels)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int n;
  int ch;

  for (n = 0; n <= job->desc.nx; n++) {
    const uint8_t *cell = snap + EJ_SNAP_BYTES * n;
    for (ch = 0; ch < channels; ch++) {
      int source = job->cfg.chmap[ch];
      uint32_t gain = job->cfg.cal[job->desc.calset & 3][ch];
      int32_t gain_re = (int32_t)ej_sext(gain & 0xffff, EJ_CAL_W);
      int32_t gain_im = (int32_t)ej_sext(gain >> 16, EJ_CAL_W);
      job->sat += (uint32_t)ej_lane(EJ_ROT_OP_CMUL, 9, 0, snap_part(cell, source, 0), snap_part(cell, source, 1),
                                    gain_re, gain_im, 0, 0, &acc0, &acc1, &job->cal_re[n][ch], &job->cal_im[n][ch]);
    }
  }
}

/* shift s of the channels in the list, from their redundant sign bits */
static int block_shift(const struct ej_job *job, const int *channels, int count)
{
  uint32_t any = 0;
  int width = 0;
  int n;
  int m;

  for (n = 0; n <= job->desc.nx; n++)
    for (m = 0; m < count; m++)
      any |= redundant(job->cal_re[n][channels[m]]) | redundant(job->cal_im[n][channels[m]]);
  while (any >> width)
    width++;
  return width - 15;
}

/* channels of each window, the corner first in the y arm */
int ej_prep_layout(const struct ej_job *job, int layout, int *channels)
{
  int count = 0;
  int ch;

  if (layout == EJ_LAYOUT_Y) {
    channels[count++] = 0;
    for (ch = job->desc.l; ch < ej_desc_channels(&job->desc, &job->cfg); ch++)
      channels[count++] = ch;
    return count;
  }
  for (ch = 0; ch < (layout == EJ_LAYOUT_X ? job->desc.l : ej_desc_channels(&job->desc, &job->cfg)); ch++)
    channels[count++] = ch;
  return count;
}

/* window entry m of every snapshot is calibrated channel channels[m] at the given shift */
void ej_prep_fill(struct ej_job *job, const int *channels, int count, int shift)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int n;
  int m;

  for (n = 0; n < EJ_SNAPS_MAX; n++) {
    for (m = 0; m < EJ_CH_MAX; m++) {
      int32_t x_re = 0;
      int32_t x_im = 0;
      if (n <= job->desc.nx && m < count) {
        int up = shift < 0 ? -shift : 0;
        int down = shift > 0 ? shift : 0;
        job->sat += (uint32_t)ej_lane(EJ_ROT_OP_CMUL, down, 0, job->cal_re[n][channels[m]],
                                      job->cal_im[n][channels[m]], 1 << up, 0, 0, 0, &acc0, &acc1, &x_re, &x_im);
        x_re = (int32_t)ej_sat(x_re, EJ_SNAP_W, 0);
        x_im = (int32_t)ej_sat(x_im, EJ_SNAP_W, 0);
      }
      job->snap_re[n][m] = x_re;
      job->snap_im[n][m] = x_im;
    }
  }
}

void ej_prep(struct ej_job *job, const uint8_t *snap)
{
  int channels[EJ_CH_MAX];
  int count = ej_prep_layout(job, EJ_LAYOUT_X, channels);
  int shift;

  calibrate(job, snap, count);
  shift = block_shift(job, channels, count);
  ej_prep_fill(job, channels, count, shift);
  job->blk_exp = 2 * shift + 12;
}

/* every channel of a 2-D job, and the shifts of both arms and of pairing */
void ej_prep_two(struct ej_job *job, const uint8_t *snap)
{
  int channels[EJ_CH_MAX];
  int layout;

  calibrate(job, snap, ej_desc_channels(&job->desc, &job->cfg));
  for (layout = 0; layout < EJ_LAYOUTS; layout++) {
    int count = ej_prep_layout(job, layout, channels);
    job->shift[layout] = block_shift(job, channels, count);
  }
}
