#include "ej_model_int.h"

static const int64_t cordic_atan[EJ_COR_STAGES] = {
  536870912, 316933406, 167458907, 85004756, 42667331, 21354465,
  10679838, 5340245, 2670163, 1335087, 667544, 333772
};

static const int64_t cordic_start[2] = {163008225, 230528443};

/* position of the leading one, v > 0 */
static int lead(int64_t value)
{
  int position = 0;
  while (value >> (position + 1))
    position++;
  return position;
}

static int64_t seed(int index)
{
  /* round(2^23 / (513 + 2i)), never a tie because the divisor is odd */
  int64_t divisor = 513 + 2 * index;
  return (((int64_t)1 << 24) / divisor + 1) >> 1;
}

static void micro_rotations(int steer_by_z, int64_t *x, int64_t *y, int64_t *z)
{
  int i;
  for (i = 0; i < EJ_COR_STAGES; i++) {
    int64_t x_shift = *x >> i;
    int64_t y_shift = *y >> i;
    int positive = steer_by_z ? (*z >= 0) : (*y < 0);
    if (positive) {
      *x -= y_shift;
      *y += x_shift;
      *z -= cordic_atan[i];
    } else {
      *x += y_shift;
      *y -= x_shift;
      *z += cordic_atan[i];
    }
  }
}

/* reciprocal seed and one newton step, returns F and G */
static void newton(int64_t x_norm, int64_t y_norm, int64_t *f, int64_t *g)
{
  int64_t r = seed((int)((x_norm >> 14) & 255));
  int64_t px = x_norm * r;
  int64_t py = y_norm * r;
  int64_t d = ((((int64_t)1 << 36) - 1) - px) >> 11;
  *f = py >> 14;
  *g = *f * d;
}

void ej_cordic(int op, int gain, int32_t x_in, int32_t y_in, int32_t z_in, int32_t *xo, int32_t *yo, int32_t *zo,
               int *shift)
{
  int64_t x = ej_sext(x_in, EJ_COR_W);
  int64_t y = ej_sext(y_in, EJ_COR_W);
  int64_t z = ej_zext(z_in, EJ_COR_W);

  *xo = 0;
  *yo = 0;
  *zo = 0;
  *shift = 0;

  if (op == EJ_COR_OP_ROTATE) {
    int64_t sign = 1;
    int64_t zr;
    int64_t x_hi;
    int64_t y_hi;

    /* fold into a half turn around zero */
    if (((z >> 23) & 1) != ((z >> 22) & 1)) {
      z ^= 0x800000;
      sign = -1;
    }
    z = ej_sext(z, EJ_COR_W) * 256;
    x = sign * cordic_start[gain & 1];
    y = 0;
    micro_rotations(1, &x, &y, &z);

    /* first-order tail */
    zr = (z * 25736) >> 17;
    x_hi = x >> 6;
    y_hi = y >> 6;
    *xo = (int32_t)((x * ((int64_t)1 << 21) - y_hi * zr + ((int64_t)1 << 26)) >> 27);
    *yo = (int32_t)((y * ((int64_t)1 << 21) + x_hi * zr + ((int64_t)1 << 26)) >> 27);
    return;
  }

  if (op != EJ_COR_OP_VECTOR && op != EJ_COR_OP_RECIP)
    return;

  /* right half plane */
  if (x < 0) {
    x = -x;
    y = -y;
  }

  if (op == EJ_COR_OP_VECTOR) {
    int p;
    int k;
    int64_t x_norm;
    int64_t y_norm;
    int64_t f;
    int64_t g;
    int64_t sum;

    if (x == 0) {
      *zo = y > 0 ? (1 << 22) : (y < 0 ? -(1 << 22) : 0);
      return;
    }
    p = lead(x | (y < 0 ? -y : y));
    x <<= 26 - p;
    y *= (int64_t)1 << (26 - p);
    z = 0;
    micro_rotations(0, &x, &y, &z);

    k = x >= ((int64_t)1 << 28) ? 0 : (x >= ((int64_t)1 << 27) ? 1 : 2);
    x_norm = (x << k) >> 6;
    y_norm = y * ((int64_t)1 << k);
    newton(x_norm, y_norm, &f, &g);
    sum = (z * 4096 + (f + (g >> 25)) * 10430 + ((int64_t)1 << 19)) >> 20;
    *zo = (int32_t)ej_sext(sum, EJ_COR_W);
    return;
  }

  /* recip */
  if (x == 0) {
    *yo = y >= 0 ? (1 << 23) - 1 : -((1 << 23) - 1);
    *shift = 31;
    return;
  }
  if (y == 0)
    return;
  {
    int px = lead(x);
    int py = lead(y < 0 ? -y : y);
    int64_t x_norm = (x << (28 - px)) >> 6;
    int64_t y_norm = (y * ((int64_t)1 << (28 - py))) >> 6;
    int64_t f;
    int64_t g;
    int64_t q;
    newton(x_norm, y_norm, &f, &g);
    q = f + ((g + ((int64_t)1 << 24)) >> 25);
    if (q > (1 << 23) - 1)
      q = (1 << 23) - 1;
    if (q < -(1 << 23))
      q = -(1 << 23);
    *yo = (int32_t)q;
    *shift = py - px;
  }
}

void ej_model_cordic(int op, int gain, int x, int y, int z, int *xo, int *yo, int *zo, int *shift)
{
  ej_cordic(op, gain, x, y, z, xo, yo, zo, shift);
}
