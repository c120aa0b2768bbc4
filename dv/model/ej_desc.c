#include <string.h>

#include "ej_model_int.h"

static uint64_t get_le(const uint8_t *bytes, int count)
{
  uint64_t value = 0;
  int n;
  for (n = count - 1; n >= 0; n--)
    value = (value << 8) | bytes[n];
  return value;
}

static void put_le(uint8_t *bytes, int count, uint64_t value)
{
  int n;
  for (n = 0; n < count; n++) {
    bytes[n] = (uint8_t)(value & 0xff);
    value >>= 8;
  }
}

void ej_desc_parse(const uint8_t *bytes, struct ej_desc *desc)
{
  memset(desc, 0, sizeof(*desc));
  desc->addr = get_le(bytes + EJ_D_ADDR, 8);
  desc->tag = (uint32_t)get_le(bytes + EJ_D_TAG, 4);
  desc->l = bytes[EJ_D_L];
  desc->m = bytes[EJ_D_M];
  desc->k = bytes[EJ_D_K];
  desc->calset = bytes[EJ_D_CALSET] & 3;
  desc->method = (bytes[EJ_D_CALSET] >> 4) & 3;
  desc->byte15_reserved = bytes[EJ_D_CALSET] & 0xcc;
  desc->start = (int)ej_sext((int64_t)get_le(bytes + EJ_D_START, 2), EJ_Q15_W);
  desc->step = (int)get_le(bytes + EJ_D_STEP, 2);
  desc->count = (int)get_le(bytes + EJ_D_COUNT, 2);
  desc->nx = bytes[EJ_D_NX];
  desc->stride = ej_sext((int64_t)get_le(bytes + EJ_D_STRIDE, 4), 32);
  desc->my = bytes[EJ_D_MY];
  desc->start_y = (int)ej_sext((int64_t)get_le(bytes + EJ_D_START_Y, 2), EJ_Q15_W);
  desc->step_y = (int)get_le(bytes + EJ_D_STEP_Y, 2);
}

/* a 2-D snapshot holds the x arm and then the y arm without its corner */
int ej_desc_channels(const struct ej_desc *desc, const struct ej_cfg *cfg)
{
  return desc->my ? desc->l + cfg->ly - 1 : desc->l;
}

/* the snapshots lie on a line, so the first and the last bound the others */
static int snap_outside(const struct ej_desc *desc, int channels)
{
  int64_t top = ((int64_t)1 << EJ_ADDR_W) - 1;
  int64_t first = (int64_t)desc->addr;
  int64_t last = first + desc->nx * desc->stride;
  int64_t low = first < last ? first : last;
  int64_t high = first < last ? last : first;
  return low < 0 || high + 4 * channels - 1 > top;
}

/* returns the status code of a descriptor that was read without a bus error */
int ej_desc_check(const struct ej_desc *desc, const struct ej_cfg *cfg)
{
  int channels = ej_desc_channels(desc, cfg);
  int kmax;
  int64_t span;
  int ch;

  if (desc->m < EJ_M_MIN || desc->m > EJ_M_MAX)
    return EJ_CODE_MALFORMED;
  if (desc->l < desc->m || desc->l > EJ_CH_MAX)
    return EJ_CODE_MALFORMED;
  kmax = desc->m - 1 < EJ_K_MAX ? desc->m - 1 : EJ_K_MAX;
  if (desc->k > kmax)
    return EJ_CODE_MALFORMED;
  if (desc->byte15_reserved || desc->method > EJ_METHOD_ESPRIT)
    return EJ_CODE_MALFORMED;

  /* the grid of a music job, span in Q1.15 with 2.0 at 1 << 16 */
  if (desc->method == EJ_METHOD_MUSIC) {
    if (desc->count == 0 || desc->count > EJ_BIN_MAX)
      return EJ_CODE_MALFORMED;
    span = (int64_t)(desc->count - 1) * desc->step;
    if (span >= ((int64_t)1 << EJ_Q15_W))
      return EJ_CODE_MALFORMED;
  }

  if (desc->my == 0 && (desc->start_y != 0 || desc->step_y != 0))
    return EJ_CODE_MALFORMED;
  if ((desc->addr & 0xf) || (desc->addr >> EJ_ADDR_W))
    return EJ_CODE_MALFORMED;

  /* doppler-neighbour snapshots */
  if (desc->nx > EJ_SNAPS_MAX - 1)
    return EJ_CODE_MALFORMED;
  if (((uint64_t)desc->stride & 0xf) || (desc->stride == 0 && desc->nx != 0))
    return EJ_CODE_MALFORMED;

  /* y arm */
  if (desc->my != 0) {
    if (desc->my < EJ_M_MIN || desc->my > EJ_M_MAX)
      return EJ_CODE_MALFORMED;
    if (cfg->ly < desc->my || channels > EJ_CH_MAX)
      return EJ_CODE_MALFORMED;
    if (desc->k > desc->my - 1)
      return EJ_CODE_MALFORMED;
    span = (int64_t)(desc->count - 1) * desc->step_y;
    if (desc->method == EJ_METHOD_MUSIC && span >= ((int64_t)1 << EJ_Q15_W))
      return EJ_CODE_MALFORMED;
  }

  if (snap_outside(desc, channels))
    return EJ_CODE_MALFORMED;

  for (ch = 0; ch < channels; ch++)
    if (cfg->chmap[ch] >= channels)
      return EJ_CODE_MALFORMED;
  return EJ_CODE_OK;
}

void ej_cfg_unpack(const int32_t *words, struct ej_cfg *cfg)
{
  int set;
  int ch;
  memset(cfg, 0, sizeof(*cfg));
  cfg->thresh = (int)ej_zext(words[EJ_CFG_THRESH], EJ_THRESH_W);
  cfg->load = (int)ej_zext(words[EJ_CFG_LOAD], EJ_LOAD_W);
  cfg->ly = (int)ej_zext(words[EJ_CFG_Y_ARM], EJ_LY_W);
  for (ch = 0; ch < EJ_CH_MAX; ch++)
    cfg->chmap[ch] = (int)ej_zext(words[EJ_CFG_CHMAP + ch], 5);
  for (set = 0; set < EJ_CAL_SETS; set++)
    for (ch = 0; ch < EJ_CH_MAX; ch++)
      cfg->cal[set][ch] = (uint32_t)words[EJ_CFG_CAL + EJ_CH_MAX * set + ch];
}

void ej_rec_pack(const struct ej_job *job, uint8_t *rec)
{
  int n;
  memset(rec, 0, EJ_REC_BYTES);
  put_le(rec + EJ_R_TAG, 4, job->tag);
  if (job->code != EJ_CODE_OK) {
    rec[EJ_R_STATUS] = (uint8_t)(job->code << EJ_ST_CODE_LSB);
    return;
  }
  if (job->desc.my != 0) {
    ej_rec_pack_two(job, rec);
    return;
  }
  rec[EJ_R_STATUS] = (uint8_t)(job->flags << EJ_ST_FLAG_LSB);
  rec[EJ_R_K] = (uint8_t)job->k;
  rec[EJ_R_SWEEPS] = (uint8_t)job->sweeps;
  rec[EJ_R_EXP] = (uint8_t)job->blk_exp;
  put_le(rec + EJ_R_SAT, 4, job->sat > 0xffff ? 0xffff : job->sat);
  put_le(rec + EJ_R_NOISE, 4, (uint64_t)ej_sext(job->noise, EJ_NOISE_W));
  rec[EJ_R_SWEEPS2] = (uint8_t)job->sweeps2;
  rec[EJ_R_QR2] = (uint8_t)job->qr2;
  for (n = 0; n < EJ_K_MAX; n++) {
    put_le(rec + EJ_R_ANGLE + 2 * n, 2, (uint64_t)job->angle[n]);
    put_le(rec + EJ_R_PEAKM + 2 * n, 2, (uint64_t)job->peak_m[n]);
    rec[EJ_R_PEAKE + n] = (uint8_t)job->peak_e[n];
    put_le(rec + EJ_R_EIG + 4 * n, 4, (uint64_t)ej_sext(job->eig_sig[n], EJ_A_W));
  }
}

/* tag and code are already in place */
void ej_rec_pack_two(const struct ej_job *job, uint8_t *rec)
{
  int n;
  rec[EJ_R_STATUS] = (uint8_t)((job->flags << EJ_ST_FLAG_LSB) | (job->weak_pair << EJ_ST_WEAK_PAIR_BIT) |
                               (1 << EJ_ST_TWO_D_BIT));
  rec[EJ_R_K] = (uint8_t)job->k;
  put_le(rec + EJ_R_SAT, 4, job->sat > 0xffff ? 0xffff : job->sat);

  /* x arm */
  rec[EJ_R_SWEEPS] = (uint8_t)job->arm[0].sweeps;
  rec[EJ_R_EXP] = (uint8_t)job->arm[0].blk_exp;
  put_le(rec + EJ_R_NOISE, 4, (uint64_t)ej_sext(job->arm[0].noise, EJ_NOISE_W));

  /* y arm */
  rec[EJ_R_SWEEPS_Y] = (uint8_t)job->arm[1].sweeps;
  rec[EJ_R_EXP_Y] = (uint8_t)job->arm[1].blk_exp;
  put_le(rec + EJ_R_NOISE_Y, 4, (uint64_t)ej_sext(job->arm[1].noise, EJ_NOISE_W));

  /* esprit, the larger of the two arms */
  rec[EJ_R_SWEEPS2] = (uint8_t)(job->arm[0].sweeps2 > job->arm[1].sweeps2 ? job->arm[0].sweeps2 : job->arm[1].sweeps2);
  rec[EJ_R_QR2] = (uint8_t)(job->arm[0].qr2 > job->arm[1].qr2 ? job->arm[0].qr2 : job->arm[1].qr2);

  /* pairs */
  for (n = 0; n < EJ_K_MAX; n++) {
    put_le(rec + EJ_R_ANGLE + 2 * n, 2, (uint64_t)job->angle[n]);
    put_le(rec + EJ_R_PEAKM + 2 * n, 2, (uint64_t)job->peak_m[n]);
    rec[EJ_R_PEAKE + n] = (uint8_t)job->peak_e[n];
    put_le(rec + EJ_R_ANGLE_Y + 2 * n, 2, (uint64_t)job->angle_y[n]);
  }
}
