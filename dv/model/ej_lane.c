#include "ej_model_int.h"

/* rnd(S, n) of the lane section */
static int64_t lane_round(int64_t sum, int shift)
{
  if (shift == 0)
    return sum;
  if (shift >= 46)
    return 0;
  return (sum + ((int64_t)1 << (shift - 1)) - (sum < 0 ? 1 : 0)) >> shift;
}

static int32_t lane_clamp(int64_t value, int vsat, int *sat)
{
  return (int32_t)ej_sat(value, vsat ? EJ_V_W : EJ_A_W, sat);
}

int ej_lane(int op, int shift, int vsat, int32_t a0_in, int32_t a1_in, int32_t b0_in, int32_t b1_in, int32_t b2_in,
            int32_t b3_in, int64_t *acc0, int64_t *acc1, int32_t *r0, int32_t *r1)
{
  int64_t a0 = ej_sext(a0_in, EJ_LANE_A_W);
  int64_t a1 = ej_sext(a1_in, EJ_LANE_A_W);
  int64_t b0 = ej_sext(b0_in, EJ_LANE_B_W);
  int64_t b1 = ej_sext(b1_in, EJ_LANE_B_W);
  int64_t b2 = ej_sext(b2_in, EJ_LANE_B_W);
  int64_t b3 = ej_sext(b3_in, EJ_LANE_B_W);
  int64_t s0;
  int64_t s1;
  int sat = 0;

  shift = (int)ej_zext(shift, 6);
  *r0 = 0;
  *r1 = 0;

  switch (op & 3) {
  case EJ_ROT_OP_ROTATE:
    b0 = ej_zext(b0_in, EJ_LANE_B_W);
    s0 = a0 * ((int64_t)1 << 19) - a0 * b0 - a1 * b1 * 4;
    s1 = a1 * ((int64_t)1 << 19) - a1 * b0 + a0 * b1 * 4;
    *r0 = lane_clamp(lane_round(s0, 19), vsat, &sat);
    *r1 = lane_clamp(lane_round(s1, 19), vsat, &sat);
    break;
  case EJ_ROT_OP_CMUL:
    s0 = a0 * b0 - a1 * b1;
    s1 = a1 * b0 + a0 * b1;
    *r0 = lane_clamp(lane_round(s0, shift), vsat, &sat);
    *r1 = lane_clamp(lane_round(s1, shift), vsat, &sat);
    break;
  case EJ_ROT_OP_DOT:
    s0 = a0 * b0 + a1 * b1;
    s1 = a0 * b2 + a1 * b3;
    *acc0 = ej_sat(s0, EJ_ACC_W, &sat);
    *acc1 = ej_sat(s1, EJ_ACC_W, &sat);
    break;
  default:
    s0 = a0 * b0 + a1 * b1;
    s1 = a0 * b2 + a1 * b3;
    *acc0 = ej_sat(ej_sext(*acc0, EJ_ACC_W) + s0, EJ_ACC_W, &sat);
    *acc1 = ej_sat(ej_sext(*acc1, EJ_ACC_W) + s1, EJ_ACC_W, &sat);
    break;
  }
  return sat;
}

void ej_model_lane(int op, int shift, int vsat, int a0, int a1, int b0, int b1, int b2, int b3, int64_t *acc0,
                   int64_t *acc1, int *r0, int *r1, int *sat)
{
  *sat = ej_lane(op, shift, vsat, a0, a1, b0, b1, b2, b3, acc0, acc1, r0, r1);
}
