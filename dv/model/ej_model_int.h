#ifndef EJ_MODEL_INT_H
#define EJ_MODEL_INT_H

#include <stdint.h>

#include "ej_model.h"

/* values of rtl/include/ej_defs.vh */
#define EJ_ADDR_W 40
#define EJ_REC_BYTES 64
#define EJ_CH_MAX 32
#define EJ_RING_IDX_W 10
#define EJ_M_MIN 4
#define EJ_M_MAX 16
#define EJ_K_MAX 4
#define EJ_BIN_MAX 512
#define EJ_CAL_SETS 4
#define EJ_SWEEP_MAX 10
#define EJ_SAT_W 16
#define EJ_SNAPS_MAX 8
#define EJ_SNAP_BYTES 128
#define EJ_LY_W 6

#define EJ_SNAP_W 16
#define EJ_CAL_W 16
#define EJ_Y_W 17
#define EJ_A_W 24
#define EJ_V_W 21
#define EJ_SIN_W 18
#define EJ_OMC_W 18
#define EJ_ANG_W 24
#define EJ_ACC_W 40
#define EJ_COV_ACC_W 43
#define EJ_COV_TRACE_W 47
#define EJ_STEER_W 18
#define EJ_Q15_W 16
#define EJ_EXP_W 8
#define EJ_PEAK_W 16
#define EJ_PEAK_EXP_W 8
#define EJ_NOISE_W 24
#define EJ_THRESH_W 5
#define EJ_LOAD_W 6

#define EJ_LANES 4
#define EJ_LANE_A_W 24
#define EJ_LANE_B_W 18

#define EJ_ROT_OP_ROTATE 0
#define EJ_ROT_OP_CMUL 1
#define EJ_ROT_OP_DOT 2
#define EJ_ROT_OP_DOTACC 3

#define EJ_COR_W 24
#define EJ_COR_STAGES 12
#define EJ_RECIP_SEED_BITS 8
#define EJ_COR_OP_ROTATE 0
#define EJ_COR_OP_VECTOR 1
#define EJ_COR_OP_RECIP 2

#define EJ_CODE_OK 0
#define EJ_CODE_MALFORMED 1
#define EJ_CODE_DESC_ERROR 2
#define EJ_CODE_SNAP_ERROR 3
#define EJ_CODE_ABORTED 4
#define EJ_CODE_STORE_ERROR 5

#define EJ_FLAG_SWEEP_CAP 0
#define EJ_FLAG_FEWER_PEAKS 1
#define EJ_FLAG_ZERO_SIGNAL 2

/* values of rtl/include/ej_layout.vh, in bytes */
#define EJ_D_ADDR 0
#define EJ_D_TAG 8
#define EJ_D_L 12
#define EJ_D_M 13
#define EJ_D_K 14
#define EJ_D_CALSET 15
#define EJ_D_START 16
#define EJ_D_STEP 18
#define EJ_D_COUNT 20
#define EJ_D_NX 22
#define EJ_D_MY 23
#define EJ_D_STRIDE 24
#define EJ_D_START_Y 28
#define EJ_D_STEP_Y 30

#define EJ_R_TAG 0
#define EJ_R_STATUS 4
#define EJ_R_K 5
#define EJ_R_SWEEPS 6
#define EJ_R_EXP 7
#define EJ_R_SAT 8
#define EJ_R_NOISE 12
#define EJ_R_ANGLE 16
#define EJ_R_PEAKM 24
#define EJ_R_PEAKE 32
#define EJ_R_EIG 40
#define EJ_R_SWEEPS_Y 36
#define EJ_R_EXP_Y 37
#define EJ_R_ANGLE_Y 40
#define EJ_R_NOISE_Y 48

/* matrix store, its parity report and the values of rtl/include/ej_regmap.vh */
#define EJ_BANKS 8
#define EJ_MS_PHASE_APASS 0
#define EJ_MS_PHASE_VPASS 1
#define EJ_MS_PHASE_OFF 2
#define EJ_MS_PHASE_SPEC 3
#define EJ_MS_PHASE_ESP_SUB 4
#define EJ_MS_PHASE_ESP_PEN 5
#define EJ_MS_FIELD_A 0
#define EJ_MS_FIELD_V 1
#define EJ_INJ_A 0
#define EJ_INJ_V 1
#define EJ_STORE_FAULT_VALID 0
#define EJ_STORE_FAULT_FIELD 1
#define EJ_STORE_FAULT_BANK_LSB 2
#define EJ_STORE_FAULT_WORD_LSB 5
#define EJ_STORE_FAULT_PHASE_LSB 12

#define EJ_METHOD_MUSIC 0
#define EJ_METHOD_ESPRIT 1
#define EJ_ESP_QR_CAP 16
#define EJ_ESP_DEFLATE 8
#define EJ_R_SWEEPS2 38
#define EJ_R_QR2 39

#define EJ_ST_CODE_LSB 0
#define EJ_ST_FLAG_LSB 4
#define EJ_ST_WEAK_PAIR_BIT 3
#define EJ_ST_TWO_D_BIT 7
#define EJ_DESC_ERR_RING_BIT 31

/* windows of a 2-D job */
#define EJ_LAYOUT_X 0
#define EJ_LAYOUT_Y 1
#define EJ_LAYOUT_JOB 2
#define EJ_LAYOUTS 3

#define EJ_N 16
#define EJ_AT(i, j) ((i) * EJ_MODEL_STRIDE + (j))

struct ej_desc {
  uint64_t addr;
  uint32_t tag;
  int l;
  int m;
  int k;
  int calset;
  int method;
  int byte15_reserved;
  int start;
  int step;
  int count;
  int nx;
  int64_t stride;
  int my;
  int start_y;
  int step_y;
};

struct ej_cfg {
  int thresh;
  int load;
  int ly;
  int chmap[EJ_CH_MAX];
  uint32_t cal[EJ_CAL_SETS][EJ_CH_MAX];
};

/* what a 2-D record keeps of each arm */
struct ej_arm {
  int code;
  int flags;
  int blk_exp;
  int sweeps;
  int k;
  int32_t noise;
  int found;
  int32_t angle[EJ_K_MAX];
  int sweeps2;
  int qr2;
};

struct ej_job {
  struct ej_cfg cfg;
  struct ej_desc desc;
  uint32_t tag;
  int code;
  int flags;

  /* prep, one prepared snapshot per doppler cell */
  int32_t cal_re[EJ_SNAPS_MAX][EJ_CH_MAX];
  int32_t cal_im[EJ_SNAPS_MAX][EJ_CH_MAX];
  int32_t snap_re[EJ_SNAPS_MAX][EJ_CH_MAX];
  int32_t snap_im[EJ_SNAPS_MAX][EJ_CH_MAX];
  int blk_exp;
  int shift[EJ_LAYOUTS];

  /* cov */
  int trace;
  int32_t a_in[EJ_N * EJ_N];

  /* jac */
  int32_t a[EJ_N * EJ_N];
  int32_t v[EJ_N * EJ_N];
  int32_t eig[EJ_N];
  int32_t idx[EJ_N];
  int sweeps;

  /* mdl */
  int k;
  int32_t noise;
  int32_t eig_sig[EJ_K_MAX];
  int32_t idx_sig[EJ_K_MAX];

  /* spec, and in a 2-D job the pairs: u in angle, v in angle_y and the power in peak_m and peak_e */
  int found;
  int32_t angle[EJ_K_MAX];
  int32_t peak_m[EJ_K_MAX];
  int32_t peak_e[EJ_K_MAX];
  int32_t angle_y[EJ_K_MAX];
  int weak_pair;
  struct ej_arm arm[2];

  /* esprit */
  int sweeps2;
  int qr2;
  int32_t esp_ag[4 * EJ_K_MAX * EJ_K_MAX];
  uint32_t esp_trace;
  int32_t esp_v2[EJ_N * EJ_N];
  int32_t esp_idx2[EJ_N];
  int32_t esp_h[EJ_K_MAX * EJ_K_MAX];
  int esp_q;
  int32_t esp_d;
  int esp_m_sel;
  int32_t esp_nu[EJ_K_MAX];
  int esp_count;
  int64_t pair_sum[EJ_K_MAX][EJ_K_MAX];
  int64_t group_sum[EJ_K_MAX][EJ_K_MAX];

  uint32_t sat;

  /* injection taken from STORE_INJECT */
  int inject_taken;
  uint32_t store_fault;
  int store_count;
};

/* bit helpers */
int64_t ej_sext(int64_t value, int width);
int64_t ej_zext(int64_t value, int width);
int64_t ej_sat(int64_t value, int width, int *saturated);
int64_t ej_round_shift(int64_t value, int shift);

/* descriptor and record */
void ej_desc_parse(const uint8_t *bytes, struct ej_desc *desc);
int ej_desc_channels(const struct ej_desc *desc, const struct ej_cfg *cfg);
int ej_desc_check(const struct ej_desc *desc, const struct ej_cfg *cfg);
void ej_cfg_unpack(const int32_t *words, struct ej_cfg *cfg);
void ej_rec_pack(const struct ej_job *job, uint8_t *rec);

/* shared units */
void ej_cordic(int op, int gain, int32_t x, int32_t y, int32_t z, int32_t *xo, int32_t *yo, int32_t *zo, int *shift);
int ej_lane(int op, int shift, int vsat, int32_t a0, int32_t a1, int32_t b0, int32_t b1, int32_t b2, int32_t b3,
            int64_t *acc0, int64_t *acc1, int32_t *r0, int32_t *r1);

/* phases */
void ej_prep(struct ej_job *job, const uint8_t *snap);
int ej_prep_layout(const struct ej_job *job, int layout, int *channels);
void ej_prep_fill(struct ej_job *job, const int *channels, int count, int shift);
void ej_prep_two(struct ej_job *job, const uint8_t *snap);
void ej_cov(struct ej_job *job);
int ej_jac_pairs(int m, int step, int *p, int *q);
void ej_jac_coeffs(int m, const int32_t *a, int pairs, const int *p, const int *q, int32_t *omc, int32_t *sine);
void ej_jac_step(int m, int pairs, const int *p, const int *q, const int32_t *omc, const int32_t *sine, int32_t *a,
                 int32_t *v, uint32_t *sat);
uint64_t ej_jac_offnorm(int m, const int32_t *a, uint32_t *sat);
uint64_t ej_jac_threshold(int trace, int e);
void ej_jac_sort(int m, const int32_t *a, int32_t *eig, int32_t *idx);
void ej_jac(int m, int thresh, int trace, const int32_t *a_in, int32_t *a, int32_t *v, int32_t *eig, int32_t *idx,
            int *sweeps, int *flags, uint32_t *sat);
int32_t ej_mdl_lg(int64_t value);
int ej_mdl_vectors(int m, int l, int nx);
void ej_mdl(struct ej_job *job);
void ej_spec(struct ej_job *job);
uint32_t ej_store_fault_word(int field, int row, int col, int phase);
void ej_store_inject(struct ej_job *job, int inject);
int ej_store_read_phase(int m, int sweeps, int signal, int read);
int ej_store_read_phase_esp(int row, int col, int m, int sweeps, int k, int passes, int sweeps2, int read);

/* esprit stages; ag is 8 x 8 at row stride 8, h is 4 x 4 at row stride 4 */
void ej_esp_invariance(int m, const int64_t *e, int64_t *cx, int64_t *cy);
void ej_esp_tls(int m, int k, const int32_t *eigidx, const int32_t *v, int32_t *ag, uint32_t *trace, int32_t *angle1,
                int *sat);
void ej_esp_pen(int k, const int32_t *idx2, const int32_t *v2, int32_t *h, int *q, int32_t *d, int *m_sel, int *sat);
void ej_esp_qr(int k, const int32_t *h, int32_t *nu, int *count, int *steps, int *cap, int *fewer, int *sat);
void ej_esp_ang(int k, int m_sel, int q, int32_t d, const int32_t *nu, int count, int32_t *angle, int *nang);
int32_t ej_esp_pencil_constant(int k, int m, int which);
void ej_esp(struct ej_job *job);

void ej_two(struct ej_job *job, struct ej_job *arms, const uint8_t *snap);
void ej_two_inject(struct ej_job *job, struct ej_job *arms, int inject);
void ej_pair_map(int f_long, int f_short, int l_long, int l_short, const int64_t pair_sum[EJ_K_MAX][EJ_K_MAX],
                 const int64_t group_sum[EJ_K_MAX][EJ_K_MAX], int *best);
void ej_pair(struct ej_job *job);
void ej_rec_pack_two(const struct ej_job *job, uint8_t *rec);

void ej_job_run(struct ej_job *job, struct ej_job *arms, const int32_t *cfg, const uint8_t *desc, const uint8_t *snap,
                int ring, int index, int desc_err, int snap_err);

#endif
