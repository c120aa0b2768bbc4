#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ej_model_int.h"

static int checks;
static int failures;

static void check(int ok, const char *what)
{
  checks++;
  if (!ok) {
    failures++;
    printf("FAIL %s\n", what);
  }
}

static uint64_t rng_state = 0x9e3779b97f4a7c15ull;

static uint32_t rng(void)
{
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}

/* float eigenvalues of a symmetric matrix, descending */
static void float_eig(int m, const double *in, double *eig)
{
  double a[EJ_N][EJ_N];
  int i;
  int j;
  int p;
  int q;
  int sweep;

  for (i = 0; i < m; i++)
    for (j = 0; j < m; j++)
      a[i][j] = in[EJ_AT(i, j)];

  for (sweep = 0; sweep < 60; sweep++) {
    double off = 0.0;
    for (p = 0; p < m; p++)
      for (q = p + 1; q < m; q++)
        off += a[p][q] * a[p][q];
    if (off < 1e-300)
      break;
    for (p = 0; p < m; p++)
      for (q = p + 1; q < m; q++) {
        double theta;
        double t;
        double c;
        double sn;
        int k;
        if (a[p][q] == 0.0)
          continue;
        theta = (a[q][q] - a[p][p]) / (2.0 * a[p][q]);
        t = (theta >= 0 ? 1.0 : -1.0) / (fabs(theta) + sqrt(theta * theta + 1.0));
        c = 1.0 / sqrt(t * t + 1.0);
        sn = t * c;
        for (k = 0; k < m; k++) {
          double akp = a[k][p];
          double akq = a[k][q];
          a[k][p] = c * akp - sn * akq;
          a[k][q] = sn * akp + c * akq;
        }
        for (k = 0; k < m; k++) {
          double apk = a[p][k];
          double aqk = a[q][k];
          a[p][k] = c * apk - sn * aqk;
          a[q][k] = sn * apk + c * aqk;
        }
      }
  }

  for (i = 0; i < m; i++)
    eig[i] = a[i][i];
  for (i = 1; i < m; i++) {
    double value = eig[i];
    j = i - 1;
    while (j >= 0 && eig[j] < value) {
      eig[j + 1] = eig[j];
      j--;
    }
    eig[j + 1] = value;
  }
}

/* float eigenvectors in the columns of vec, eigenvalues unsorted */
static void float_eigv(int m, const double *in, double *eig, double *vec)
{
  double a[EJ_N][EJ_N];
  int i;
  int j;
  int p;
  int q;
  int sweep;

  for (i = 0; i < m; i++)
    for (j = 0; j < m; j++) {
      a[i][j] = in[EJ_AT(i, j)];
      vec[EJ_AT(i, j)] = i == j ? 1.0 : 0.0;
    }
  for (sweep = 0; sweep < 60; sweep++) {
    double off = 0.0;
    double diag = 0.0;
    for (p = 0; p < m; p++) {
      diag += a[p][p] * a[p][p];
      for (q = p + 1; q < m; q++)
        off += a[p][q] * a[p][q];
    }
    if (off <= 1e-30 * diag)
      break;
    for (p = 0; p < m; p++)
      for (q = p + 1; q < m; q++) {
        double theta;
        double t;
        double cs;
        double sn;
        int r;
        if (a[p][q] == 0.0)
          continue;
        theta = (a[q][q] - a[p][p]) / (2.0 * a[p][q]);
        t = (theta >= 0 ? 1.0 : -1.0) / (fabs(theta) + sqrt(theta * theta + 1.0));
        cs = 1.0 / sqrt(t * t + 1.0);
        sn = t * cs;
        for (r = 0; r < m; r++) {
          double arp = a[r][p];
          double arq = a[r][q];
          a[r][p] = cs * arp - sn * arq;
          a[r][q] = sn * arp + cs * arq;
        }
        for (r = 0; r < m; r++) {
          double apr = a[p][r];
          double aqr = a[q][r];
          a[p][r] = cs * apr - sn * aqr;
          a[q][r] = sn * apr + cs * aqr;
        }
        for (r = 0; r < m; r++) {
          double vrp = vec[EJ_AT(r, p)];
          double vrq = vec[EJ_AT(r, q)];
          vec[EJ_AT(r, p)] = cs * vrp - sn * vrq;
          vec[EJ_AT(r, q)] = sn * vrp + cs * vrq;
        }
      }
  }
  for (i = 0; i < m; i++)
    eig[i] = a[i][i];
}

static double gauss(void)
{
  double u1 = (rng() + 1.0) / 4294967297.0;
  double u2 = (rng() + 1.0) / 4294967297.0;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * 3.14159265358979323846 * u2);
}

static void put16(uint8_t *bytes, int value)
{
  bytes[0] = (uint8_t)(value & 0xff);
  bytes[1] = (uint8_t)((value >> 8) & 0xff);
}

static void default_cfg(int32_t *cfg)
{
  int ch;
  int set;
  memset(cfg, 0, sizeof(int32_t) * EJ_CFG_WORDS);
  cfg[EJ_CFG_THRESH] = 12;
  cfg[EJ_CFG_LOAD] = 0;
  for (ch = 0; ch < EJ_CH_MAX; ch++)
    cfg[EJ_CFG_CHMAP + ch] = ch;
  for (set = 0; set < EJ_CAL_SETS; set++)
    for (ch = 0; ch < EJ_CH_MAX; ch++)
      cfg[EJ_CFG_CAL + EJ_CH_MAX * set + ch] = 1 << 14;
}

static void make_desc(uint8_t *desc, int l, int m, int k, int start, int step, int count, uint32_t tag)
{
  int n;
  memset(desc, 0, 32);
  desc[0] = 0x40;
  desc[1] = 0x12;
  for (n = 0; n < 4; n++)
    desc[EJ_D_TAG + n] = (uint8_t)(tag >> (8 * n));
  desc[EJ_D_L] = (uint8_t)l;
  desc[EJ_D_M] = (uint8_t)m;
  desc[EJ_D_K] = (uint8_t)k;
  put16(desc + EJ_D_START, start);
  put16(desc + EJ_D_STEP, step);
  put16(desc + EJ_D_COUNT, count);
}

static int rec_code(const uint8_t *rec)
{
  return rec[EJ_R_STATUS] & 7;
}

static uint32_t rec_tag(const uint8_t *rec)
{
  return (uint32_t)rec[0] | ((uint32_t)rec[1] << 8) | ((uint32_t)rec[2] << 16) | ((uint32_t)rec[3] << 24);
}

static int desc_code(const int32_t *cfg, const uint8_t *desc)
{
  struct ej_desc parsed;
  struct ej_cfg unpacked;
  ej_cfg_unpack(cfg, &unpacked);
  ej_desc_parse(desc, &parsed);
  return ej_desc_check(&parsed, &unpacked);
}

static double wrap_turn(double lsb, double full)
{
  while (lsb > full / 2)
    lsb -= full;
  while (lsb < -full / 2)
    lsb += full;
  return lsb;
}

static int32_t rand_signed(int width)
{
  return (int32_t)ej_sext(rng(), width);
}

/* cordic against double precision */
static void test_cordic(void)
{
  const double pi = 3.14159265358979323846;
  double worst_rot[2] = {0, 0};
  double worst_vec = 0;
  double worst_recip = 0;
  int32_t xo;
  int32_t yo;
  int32_t zo;
  int shift;
  int n;
  int gain;

  for (gain = 0; gain < 2; gain++)
    for (n = 0; n < 200000; n++) {
      int32_t z = n < 16 ? (int32_t)(n << 21) : (int32_t)(rng() & 0xffffff);
      double angle = 2.0 * pi * (double)z / 16777216.0;
      double scale = (gain ? sqrt(2.0) : 1.0) * 4194304.0;
      double err_x;
      double err_y;
      ej_cordic(EJ_COR_OP_ROTATE, gain, z, 0, z, &xo, &yo, &zo, &shift);
      if (abs(xo) > 1.4143 * 4194304.0 || abs(yo) > 1.4143 * 4194304.0)
        check(0, "cordic rotate output range");
      err_x = fabs(xo - scale * cos(angle));
      err_y = fabs(yo - scale * sin(angle));
      if (err_x > worst_rot[gain])
        worst_rot[gain] = err_x;
      if (err_y > worst_rot[gain])
        worst_rot[gain] = err_y;
    }
  check(worst_rot[0] <= 1.5, "cordic rotate g=1 within 1.5 lsb");
  check(worst_rot[1] <= 1.5, "cordic rotate g=sqrt2 within 1.5 lsb");

  for (n = 0; n < 400000; n++) {
    int width = 2 + (int)(rng() % 23);
    int32_t x = rand_signed(width);
    int32_t y = rand_signed(width);
    double expect;
    double err;
    if (n < 4) {
      x = (n & 1) ? -8388608 : 8388607;
      y = (n & 2) ? -8388608 : 8388607;
    }
    if (x == 0)
      continue;
    ej_cordic(EJ_COR_OP_VECTOR, 0, x, y, 0, &xo, &yo, &zo, &shift);
    if (zo < -(1 << 22) || zo > (1 << 22) || xo != 0 || yo != 0)
      check(0, "cordic vector output range");
    expect = atan((double)y / (double)x) / (2.0 * pi) * 16777216.0;
    err = fabs(wrap_turn(zo - expect, 16777216.0));
    if (err > worst_vec)
      worst_vec = err;
  }
  check(worst_vec <= 1.0, "cordic vector within 1 lsb");

  for (n = 0; n < 400000; n++) {
    int32_t x = rand_signed(2 + (int)(rng() % 23));
    int32_t y = rand_signed(2 + (int)(rng() % 23));
    double expect;
    double got;
    if (n < 4) {
      x = (n & 1) ? -8388608 : 8388607;
      y = (n & 2) ? -8388608 : 1;
    }
    if (x == 0 || y == 0)
      continue;
    ej_cordic(EJ_COR_OP_RECIP, 0, x, y, 0, &xo, &yo, &zo, &shift);
    if (shift < -23 || shift > 23 || xo != 0 || zo != 0)
      check(0, "cordic recip exponent range");
    expect = (double)y / (double)x;
    got = ldexp((double)yo, shift - 22);
    if (fabs(got / expect - 1.0) > worst_recip)
      worst_recip = fabs(got / expect - 1.0);
    if (abs(yo) < (1 << 21) - 4 || abs(yo) > (1 << 23))
      printf("recip x %d y %d q %d e %d\n", x, y, yo, shift), check(0, "cordic recip mantissa range");
  }
  check(worst_recip <= ldexp(1.0, -17), "cordic recip within 2^-17");
  printf("cordic worst: rotate %.3f %.3f lsb, vector %.3f lsb, recip 2^%.2f\n", worst_rot[0], worst_rot[1],
         worst_vec, log2(worst_recip));

  /* special cases */
  ej_cordic(EJ_COR_OP_VECTOR, 0, 0, 5, 0, &xo, &yo, &zo, &shift);
  check(zo == (1 << 22), "vector x=0 y>0");
  ej_cordic(EJ_COR_OP_VECTOR, 0, 0, -5, 0, &xo, &yo, &zo, &shift);
  check(zo == -(1 << 22), "vector x=0 y<0");
  ej_cordic(EJ_COR_OP_VECTOR, 0, 0, 0, 0, &xo, &yo, &zo, &shift);
  check(zo == 0, "vector zero");
  ej_cordic(EJ_COR_OP_RECIP, 0, 0, 7, 0, &xo, &yo, &zo, &shift);
  check(yo == (1 << 23) - 1 && shift == 31, "recip x=0");
  ej_cordic(EJ_COR_OP_RECIP, 0, 0, -7, 0, &xo, &yo, &zo, &shift);
  check(yo == -((1 << 23) - 1) && shift == 31, "recip x=0 y<0");
  ej_cordic(EJ_COR_OP_RECIP, 0, 9, 0, 0, &xo, &yo, &zo, &shift);
  check(yo == 0 && shift == 0, "recip y=0");
  ej_cordic(3, 0, 9, 9, 9, &xo, &yo, &zo, &shift);
  check(xo == 0 && yo == 0 && zo == 0 && shift == 0, "reserved op");
  ej_cordic(EJ_COR_OP_ROTATE, 0, 0, 0, 0, &xo, &yo, &zo, &shift);
  check(yo == 0 && xo >= 4194303 && xo <= 4194305, "rotate zero angle");
}

/* lane rounding, saturation and accumulation */
static void test_lane(void)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  int sat;
  int n;

  sat = ej_lane(EJ_ROT_OP_CMUL, 1, 0, 3, 0, 1, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 2 && r1 == 0 && sat == 0, "cmul tie up");
  sat = ej_lane(EJ_ROT_OP_CMUL, 1, 0, -3, 0, 1, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == -2 && sat == 0, "cmul tie away from zero");
  sat = ej_lane(EJ_ROT_OP_CMUL, 2, 0, -5, 0, 1, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == -1, "cmul below tie");
  sat = ej_lane(EJ_ROT_OP_CMUL, 63, 0, -8388608, 0, -131072, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 0 && sat == 0, "cmul shift 63");
  sat = ej_lane(EJ_ROT_OP_CMUL, 0, 0, -8388608, -8388608, -131072, 131071, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 8388607 && r1 == 8388607 && sat == 2, "cmul saturates both");
  sat = ej_lane(EJ_ROT_OP_CMUL, 0, 1, 1048576, 0, 1, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 1048575 && sat == 1, "cmul v saturation");

  /* identity and quarter rotations */
  for (n = 0; n < 1000; n++) {
    int32_t x = rand_signed(24);
    int32_t y = rand_signed(24);
    sat = ej_lane(EJ_ROT_OP_ROTATE, 0, 0, x, y, 0, 0, 0, 0, &acc0, &acc1, &r0, &r1);
    if (r0 != x || r1 != y || sat != 0)
      check(0, "rotate identity exact");
  }
  sat = ej_lane(EJ_ROT_OP_ROTATE, 0, 0, 1000, 0, 0, 131071, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 1000 && r1 == 1000 && sat == 0, "rotate by sin only");
  sat = ej_lane(EJ_ROT_OP_ROTATE, 0, 0, 4000, 0, 262143, 0, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 2000 && r1 == 0, "rotate c' read unsigned");
  sat = ej_lane(EJ_ROT_OP_ROTATE, 0, 1, 1048575, 1048575, 0, -131072, 0, 0, &acc0, &acc1, &r0, &r1);
  check(r0 == 1048575 && r1 == 0 && sat == 1, "rotate v saturation");

  /* accumulators */
  acc0 = 12345;
  acc1 = -7;
  sat = ej_lane(EJ_ROT_OP_DOT, 0, 0, 3, 4, 5, 6, 7, 8, &acc0, &acc1, &r0, &r1);
  check(acc0 == 39 && acc1 == 53 && r0 == 0 && r1 == 0 && sat == 0, "dot");
  sat = ej_lane(EJ_ROT_OP_DOTACC, 0, 0, 3, 4, 5, 6, 7, 8, &acc0, &acc1, &r0, &r1);
  check(acc0 == 78 && acc1 == 106 && sat == 0, "dotacc");
  sat = ej_lane(EJ_ROT_OP_ROTATE, 0, 0, 3, 4, 5, 6, 7, 8, &acc0, &acc1, &r0, &r1);
  check(acc0 == 78 && acc1 == 106, "rotate keeps accumulators");
  acc0 = ((int64_t)1 << 39) - 10;
  acc1 = -((int64_t)1 << 39) + 10;
  sat = ej_lane(EJ_ROT_OP_DOTACC, 0, 0, 100, 0, 1, 0, -1, 0, &acc0, &acc1, &r0, &r1);
  check(acc0 == ((int64_t)1 << 39) - 1 && acc1 == -((int64_t)1 << 39) && sat == 2, "dotacc saturates");
}

/* random positive semidefinite A with its trace in [2^21, 2^22) */
static int make_matrix(int m, int rank, int32_t *a)
{
  double c[EJ_N * EJ_N];
  double y[EJ_N];
  double trace = 0.0;
  double scale;
  int64_t total = 0;
  int i;
  int j;
  int p;

  memset(c, 0, sizeof(c));
  for (p = 0; p < rank; p++) {
    for (i = 0; i < m; i++)
      y[i] = gauss();
    for (i = 0; i < m; i++)
      for (j = 0; j < m; j++)
        c[EJ_AT(i, j)] += y[i] * y[j];
  }
  for (i = 0; i < m; i++)
    trace += c[EJ_AT(i, i)];
  scale = (2097152.0 + (rng() % 2097000)) / trace;
  memset(a, 0, sizeof(int32_t) * EJ_N * EJ_N);
  for (i = 0; i < m; i++)
    for (j = i; j < m; j++) {
      a[EJ_AT(i, j)] = (int32_t)lround(c[EJ_AT(i, j)] * scale);
      a[EJ_AT(j, i)] = a[EJ_AT(i, j)];
    }
  for (i = 0; i < m; i++)
    total += a[EJ_AT(i, i)];
  return (int)total;
}

static int is_symmetric(int m, const int32_t *a)
{
  int i;
  int j;
  for (i = 0; i < EJ_N; i++)
    for (j = 0; j < EJ_N; j++) {
      if ((i >= m || j >= m) && a[EJ_AT(i, j)] != 0)
        return 0;
      if (a[EJ_AT(i, j)] != a[EJ_AT(j, i)])
        return 0;
    }
  return 1;
}

static int64_t diag_sum(int m, const int32_t *a)
{
  int64_t sum = 0;
  int i;
  for (i = 0; i < m; i++)
    sum += a[EJ_AT(i, i)];
  return sum;
}

/* the trace drift bound of one step, in A lsb */
static double step_drift_bound(int pairs, const int *p, const int *q, int m, const int32_t *omc, const int32_t *sine,
                               const int32_t *a)
{
  double bound = 0.0;
  int k;
  for (k = 0; k < pairs; k++) {
    int64_t cos_code = ((int64_t)1 << 19) - omc[k];
    int64_t numerator = cos_code * cos_code + 16 * (int64_t)sine[k] * sine[k] - ((int64_t)1 << 38);
    double eps = ldexp((double)numerator, -38);
    if (q[k] >= m || (omc[k] == 0 && sine[k] == 0))
      continue;
    bound += fabs(eps) * (abs(a[EJ_AT(p[k], p[k])]) + abs(a[EJ_AT(q[k], q[k])]));
    bound += 1.0 - ldexp(omc[k], -19) + ldexp(abs(sine[k]), -17) + 1.0;
  }
  return bound;
}

static double orthogonality(int m, const int32_t *v)
{
  double worst = 0.0;
  int i;
  int j;
  int r;
  for (i = 0; i < m; i++)
    for (j = 0; j < m; j++) {
      double dot = 0.0;
      for (r = 0; r < m; r++)
        dot += ldexp(v[EJ_AT(r, i)], -20) * ldexp(v[EJ_AT(r, j)], -20);
      dot -= (i == j) ? 1.0 : 0.0;
      if (fabs(dot) > worst)
        worst = fabs(dot);
    }
  return worst;
}

/* jacobi properties that hold whatever the hardware does */
static void test_jacobi(void)
{
  int32_t a_in[EJ_N * EJ_N];
  int32_t a[EJ_N * EJ_N];
  int32_t v[EJ_N * EJ_N];
  int32_t a_out[EJ_N * EJ_N];
  int32_t v_out[EJ_N * EJ_N];
  int32_t eig[EJ_N];
  int32_t idx[EJ_N];
  double worst_orth = 0.0;
  double worst_orth_low = 0.0;
  double worst_eig = 0.0;
  double worst_drift = 0.0;
  int capped = 0;
  int job;
  int m;

  /* every pair once per sweep, disjoint within a step */
  for (m = EJ_M_MIN; m <= EJ_M_MAX; m++) {
    int seen[EJ_N + 1][EJ_N + 1];
    int size = m + (m & 1);
    int step;
    int ok = 1;
    memset(seen, 0, sizeof(seen));
    for (step = 0; step < size - 1; step++) {
      int p[EJ_N / 2 + 1];
      int q[EJ_N / 2 + 1];
      int used[EJ_N + 1];
      int pairs = ej_jac_pairs(m, step, p, q);
      int k;
      memset(used, 0, sizeof(used));
      for (k = 0; k < pairs; k++) {
        if (p[k] >= q[k] || used[p[k]] || used[q[k]])
          ok = 0;
        used[p[k]] = used[q[k]] = 1;
        seen[p[k]][q[k]]++;
      }
    }
    for (step = 0; step < size; step++) {
      int other;
      for (other = step + 1; other < size; other++)
        if (seen[step][other] != 1)
          ok = 0;
    }
    check(ok, "ordering covers every pair once");
  }

  for (job = 0; job < 400; job++) {
    double ref[EJ_N * EJ_N];
    double ref_eig[EJ_N];
    int trace;
    int sweeps;
    int flags;
    int sweep;
    int converged = 0;
    int step_ok = 1;
    int i;
    int j;
    uint32_t sat = 0;
    int thresh = 16;
    int rank;
    int low_rank;

    m = EJ_M_MIN + job % (EJ_M_MAX - EJ_M_MIN + 1);
    low_rank = job % 4 == 0;
    rank = low_rank ? 1 + (int)(rng() % 3) : m + (int)(rng() % (m + 1));
    if (job % 7 == 0)
      thresh = 20 + job % 12;
    trace = make_matrix(m, rank, a_in);

    /* two equal eigenvalues and equal diagonal entries */
    if (job % 11 == 0) {
      memset(a_in, 0, sizeof(a_in));
      for (i = 0; i < m; i++)
        a_in[EJ_AT(i, i)] = 1 << 17;
      a_in[EJ_AT(0, 1)] = a_in[EJ_AT(1, 0)] = 1 << 15;
      trace = (int)diag_sum(m, a_in);
    }

    /* step by step, against the documented invariants */
    memset(a, 0, sizeof(a));
    memset(v, 0, sizeof(v));
    for (i = 0; i < m; i++) {
      for (j = 0; j < m; j++)
        a[EJ_AT(i, j)] = a_in[EJ_AT(i, j)];
      v[EJ_AT(i, i)] = (1 << 20) - 1;
    }
    for (sweep = 1; sweep <= EJ_SWEEP_MAX && !converged; sweep++) {
      int steps = m - 1 + (m & 1);
      int step;
      for (step = 0; step < steps; step++) {
        int p[EJ_N / 2 + 1];
        int q[EJ_N / 2 + 1];
        int32_t omc[EJ_N / 2 + 1];
        int32_t sine[EJ_N / 2 + 1];
        int pairs = ej_jac_pairs(m, step, p, q);
        int64_t before = diag_sum(m, a);
        uint32_t sat_before = sat;
        double bound;
        double drift;
        ej_jac_coeffs(m, a, pairs, p, q, omc, sine);
        bound = step_drift_bound(pairs, p, q, m, omc, sine, a);
        ej_jac_step(m, pairs, p, q, omc, sine, a, v, &sat);
        drift = fabs((double)(diag_sum(m, a) - before));
        if (sat == sat_before && drift > bound)
          step_ok = 0;
        if (bound > 0 && drift / bound > worst_drift)
          worst_drift = drift / bound;
        if (!is_symmetric(m, a))
          step_ok = 0;
      }
      converged = ej_jac_offnorm(m, a, &sat) <= ej_jac_threshold(trace, thresh);
    }
    check(step_ok, "jacobi step symmetry and trace drift");

    /* whole run */
    ej_model_jac_run(m, thresh, trace, a_in, a_out, v_out, eig, idx, &sweeps, &flags);
    check(memcmp(a, a_out, sizeof(a)) == 0 && memcmp(v, v_out, sizeof(v)) == 0, "jacobi run matches its steps");
    check(sweeps >= 1 && sweeps <= EJ_SWEEP_MAX, "jacobi sweep count");
    check(((flags & 1) != 0) == (!converged), "jacobi sweep cap flag");
    capped += flags & 1;
    for (i = 0; i < m; i++) {
      if (i > 0 && (eig[i] > eig[i - 1] || (eig[i] == eig[i - 1] && idx[i] < idx[i - 1])))
        check(0, "jacobi sort order");
      if (eig[i] != a_out[EJ_AT(idx[i], idx[i])])
        check(0, "jacobi eig matches diagonal");
    }
    for (i = m; i < EJ_N; i++)
      if (eig[i] != 0 || idx[i] != 0)
        check(0, "jacobi unused eig entries zero");

    if (low_rank && orthogonality(m, v_out) > worst_orth_low)
      worst_orth_low = orthogonality(m, v_out);
    if (!low_rank && orthogonality(m, v_out) > worst_orth)
      worst_orth = orthogonality(m, v_out);

    for (i = 0; i < EJ_N * EJ_N; i++)
      ref[i] = a_in[i];
    float_eig(m, ref, ref_eig);
    if (converged)
      for (i = 0; i < m; i++) {
        double err = fabs(eig[i] - ref_eig[i]) / fabs(ref_eig[0]);
        if (err > worst_eig)
          worst_eig = err;
      }
  }
  check(worst_orth <= ldexp(1.0, -14), "max |V^T V - I| <= 2^-14");
  check(worst_orth_low <= ldexp(1.0, -14), "max |V^T V - I| <= 2^-14 at rank 1 to 3");
  check(worst_eig <= ldexp(1.0, -13), "eigenvalues within 2^-13 of lambda max");
  printf("jacobi worst: |V^T V - I| 2^%.2f (rank 1 to 3: 2^%.2f), eigenvalue 2^%.2f of lambda max, drift %.2f of bound, %d capped\n",
         log2(worst_orth), log2(worst_orth_low), log2(worst_eig), worst_drift, capped);

  /* diagonal input runs one sweep with no rotation */
  for (m = EJ_M_MIN; m <= EJ_M_MAX; m++) {
    int sweeps;
    int flags;
    int i;
    int ok = 1;
    memset(a_in, 0, sizeof(a_in));
    for (i = 0; i < m; i++)
      a_in[EJ_AT(i, i)] = (i * 7919) % 5000 + 100;
    ej_model_jac_run(m, 16, (int)diag_sum(m, a_in), a_in, a_out, v_out, eig, idx, &sweeps, &flags);
    ok = sweeps == 1 && flags == 0 && memcmp(a_in, a_out, sizeof(a_in)) == 0;
    for (i = 0; i < m; i++)
      if (v_out[EJ_AT(i, i)] != (1 << 20) - 1)
        ok = 0;
    check(ok, "diagonal input, one sweep, v identity");
  }
}

/* float mdl on the same eigenvalue codes */
static int float_mdl(int m, int vectors, const int32_t *eig)
{
  int rank = m < vectors ? m : vectors;
  int kmax = rank - 1 < 4 ? rank - 1 : 4;
  double best = 0.0;
  int choice = 0;
  int k;
  int i;
  for (k = 0; k <= kmax; k++) {
    double sum = 0.0;
    double logs = 0.0;
    int n = rank - k;
    double value;
    for (i = k; i < rank; i++) {
      double lambda = eig[i] < 1 ? 1.0 : eig[i];
      sum += lambda;
      logs += log2(lambda);
    }
    value = vectors * n * (log2(sum / n) - logs / n) + k * (2.0 * rank - k) / 2.0 * log2(vectors);
    if (k == 0 || value < best) {
      best = value;
      choice = k;
    }
  }
  return choice;
}

struct scenario {
  int l;
  int m;
  int k;
  int sources;
  double sine[4];
  double snr_db;
  int start;
  int step;
  int count;
  int load;
};

static void make_snapshot(const struct scenario *sc, uint8_t *snap)
{
  const double pi = 3.14159265358979323846;
  double amplitude = 8000.0;
  double noise = amplitude * pow(10.0, -sc->snr_db / 20.0) / sqrt(2.0);
  double phase[4];
  int ch;
  int src;

  for (src = 0; src < sc->sources; src++)
    phase[src] = 2.0 * pi * (rng() / 4294967296.0);
  memset(snap, 0, 128);
  for (ch = 0; ch < sc->l; ch++) {
    double re = noise * gauss();
    double im = noise * gauss();
    long code_re;
    long code_im;
    for (src = 0; src < sc->sources; src++) {
      re += amplitude * cos(pi * ch * sc->sine[src] + phase[src]);
      im += amplitude * sin(pi * ch * sc->sine[src] + phase[src]);
    }
    code_re = lround(re);
    code_im = lround(im);
    code_re = code_re > 32767 ? 32767 : (code_re < -32768 ? -32768 : code_re);
    code_im = code_im > 32767 ? 32767 : (code_im < -32768 ? -32768 : code_im);
    put16(snap + 4 * ch, (int)code_re);
    put16(snap + 4 * ch + 2, (int)code_im);
  }
}

static int16_t rec16(const uint8_t *rec, int offset)
{
  return (int16_t)(rec[offset] | (rec[offset + 1] << 8));
}

/* float64 unitary music with the same grid and refinement */
static int float_music(const uint8_t *snap, int l, int m, int k, int start, int step, int count, double *angle)
{
  const double pi = 3.14159265358979323846;
  double c[EJ_N * EJ_N];
  double vec[EJ_N * EJ_N];
  double eig[EJ_N];
  int order[EJ_N];
  double depth[EJ_BIN_MAX];
  int bins[EJ_K_MAX];
  double best[EJ_K_MAX];
  int found = 0;
  int p;
  int i;
  int j;
  int b;

  memset(c, 0, sizeof(c));
  for (p = 0; p + m <= l; p++) {
    double y_re[EJ_N];
    double y_im[EJ_N];
    for (i = 0; i < m / 2; i++) {
      int lo = p + i;
      int hi = p + m - 1 - i;
      double lo_re = rec16(snap, 4 * lo);
      double lo_im = rec16(snap, 4 * lo + 2);
      double hi_re = rec16(snap, 4 * hi);
      double hi_im = rec16(snap, 4 * hi + 2);
      y_re[2 * i] = lo_re + hi_re;
      y_im[2 * i] = lo_im + hi_im;
      y_re[2 * i + 1] = lo_im - hi_im;
      y_im[2 * i + 1] = hi_re - lo_re;
    }
    if (m & 1) {
      y_re[m - 1] = sqrt(2.0) * rec16(snap, 4 * (p + m / 2));
      y_im[m - 1] = sqrt(2.0) * rec16(snap, 4 * (p + m / 2) + 2);
    }
    for (i = 0; i < m; i++)
      for (j = 0; j < m; j++)
        c[EJ_AT(i, j)] += y_re[i] * y_re[j] + y_im[i] * y_im[j];
  }
  float_eigv(m, c, eig, vec);
  for (i = 0; i < m; i++) {
    order[i] = i;
    for (j = i; j > 0 && eig[order[j]] > eig[order[j - 1]]; j--) {
      int swap = order[j];
      order[j] = order[j - 1];
      order[j - 1] = swap;
    }
  }

  for (b = 0; b < count; b++) {
    double u = (double)(int16_t)(start + b * step) / 32768.0;
    double steer[EJ_N];
    double total = m;
    for (i = 0; i < m / 2; i++) {
      double phase = pi * (i - (m - 1) / 2.0) * u;
      steer[2 * i] = sqrt(2.0) * cos(phase);
      steer[2 * i + 1] = sqrt(2.0) * sin(phase);
    }
    if (m & 1)
      steer[m - 1] = 1.0;
    for (j = 0; j < k; j++) {
      double dot = 0.0;
      for (i = 0; i < m; i++)
        dot += vec[EJ_AT(i, order[j])] * steer[i];
      total -= dot * dot;
    }
    depth[b] = total < 0 ? 0 : total;
  }

  for (b = 0; b < count; b++) {
    int slot;
    if (b > 0 && !(depth[b] < depth[b - 1]))
      continue;
    if (b < count - 1 && !(depth[b] <= depth[b + 1]))
      continue;
    slot = found < k ? found : k;
    while (slot > 0 && best[slot - 1] > depth[b]) {
      if (slot < k) {
        best[slot] = best[slot - 1];
        bins[slot] = bins[slot - 1];
      }
      slot--;
    }
    if (slot < k) {
      best[slot] = depth[b];
      bins[slot] = b;
    }
    if (found < k)
      found++;
  }
  for (j = 0; j < found; j++) {
    int bin = bins[j];
    double delta = 0.0;
    if (bin > 0 && bin < count - 1) {
      double num = depth[bin - 1] - depth[bin + 1];
      double den = depth[bin - 1] - 2.0 * depth[bin] + depth[bin + 1];
      delta = den > 0 ? num / (2.0 * den) : 0.0;
      delta = delta > 0.5 ? 0.5 : (delta < -0.5 ? -0.5 : delta);
    }
    angle[j] = ((double)(int16_t)(start + bin * step) + delta * step) / 32768.0;
  }
  return found;
}

struct job_view {
  uint8_t rec[64];
  int32_t snap_prep[EJ_MODEL_PREP_WORDS];
  int32_t a_in[EJ_N * EJ_N];
  int32_t a_out[EJ_N * EJ_N];
  int32_t v_out[EJ_N * EJ_N];
  int32_t eig[EJ_N];
  int32_t idx[EJ_N];
  int trace;
  int blk_exp;
  int sweeps;
};

static void run_job(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, struct job_view *view)
{
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, view->rec);
  ej_model_job_trace(view->snap_prep, view->a_in, view->a_out, view->v_out, view->eig, view->idx, &view->trace,
                     &view->blk_exp, &view->sweeps);
}

/* consistency of one computed job, whatever its data */
static void check_job(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, const struct job_view *view)
{
  int m = desc[EJ_D_M];
  int l = desc[EJ_D_L];
  int nx = desc[EJ_D_NX];
  int k = view->rec[EJ_R_K];
  int zero = (view->rec[EJ_R_STATUS] >> (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL)) & 1;
  int32_t snap_prep[EJ_MODEL_PREP_WORDS];
  int32_t a_in[EJ_N * EJ_N];
  int32_t eig_out[4];
  int32_t eigidx[4];
  int32_t angle[4];
  int32_t peakm[4];
  int32_t peake[4];
  int trace;
  int blk_exp;
  int flags;
  int back_k;
  int noise;
  int back_flags;
  int largest = 0;
  int ok = 1;
  int i;

  check((view->rec[EJ_R_STATUS] & 0x8f) == 0, "job status ok");
  check(is_symmetric(m, view->a_in) && is_symmetric(m, view->a_out), "job a symmetric");
  check(view->trace == (int)diag_sum(m, view->a_in), "job trace field");
  for (i = 0; i < EJ_MODEL_PREP_WORDS; i++) {
    int magnitude = view->snap_prep[i] < 0 ? -view->snap_prep[i] : view->snap_prep[i];
    if (magnitude > largest)
      largest = magnitude;
    if ((i % 64 >= 2 * l || i / 64 > nx) && view->snap_prep[i] != 0)
      ok = 0;
  }
  check(ok, "prepared channels above l and snapshots above nx are zero");
  if (zero) {
    check(largest == 0 && view->trace == 0 && view->blk_exp == 0 && view->sweeps == 0 && k == 0,
          "zero signal fields");
  } else {
    check(largest >= (1 << 14) && largest <= (1 << 15), "prepared snapshot normalized");
    check(view->trace >= (1 << 21) - m && view->trace < (1 << 22) + m, "trace scaled into a quarter to a half");
    check(view->sweeps >= 1 && view->sweeps <= EJ_SWEEP_MAX, "sweeps in range");
  }
  check((int8_t)view->rec[EJ_R_EXP] == view->blk_exp && view->rec[EJ_R_SWEEPS] == view->sweeps,
        "record exponent and sweeps");

  /* the unit entry points agree with the job */
  ej_model_prep_cov(cfg, desc, snap, snap_prep, a_in, &trace, &blk_exp, &flags);
  check(memcmp(snap_prep, view->snap_prep, sizeof(snap_prep)) == 0 && memcmp(a_in, view->a_in, sizeof(a_in)) == 0 &&
          trace == view->trace && blk_exp == view->blk_exp && flags == (zero << EJ_FLAG_ZERO_SIGNAL),
        "prep_cov entry point matches the job");
  ej_model_back_nx(m, l, nx, desc[EJ_D_K], zero << EJ_FLAG_ZERO_SIGNAL, rec16(desc, EJ_D_START), rec16(desc, EJ_D_STEP),
                rec16(desc, EJ_D_COUNT), view->eig, view->idx, view->v_out, &back_k, &noise, eig_out, eigidx, angle,
                peakm, peake, &back_flags);
  ok = back_k == k && noise == (int32_t)(view->rec[12] | (view->rec[13] << 8) | (view->rec[14] << 16) |
                                         ((uint32_t)view->rec[15] << 24));
  for (i = 0; i < 4; i++) {
    ok = ok && angle[i] == rec16(view->rec, EJ_R_ANGLE + 2 * i);
    ok = ok && peakm[i] == (uint16_t)rec16(view->rec, EJ_R_PEAKM + 2 * i);
    ok = ok && peake[i] == (int8_t)view->rec[EJ_R_PEAKE + i];
    ok = ok && (i < k || (angle[i] == 0 && peakm[i] == 0 && peake[i] == 0 && eig_out[i] == 0));
    if (i < k)
      ok = ok && eig_out[i] == view->eig[i];
  }
  ok = ok && ((back_flags | (view->sweeps == EJ_SWEEP_MAX && (view->rec[EJ_R_STATUS] & 0x10) ? 0x1 : 0)) << 4) ==
                 (view->rec[EJ_R_STATUS] & 0x70);
  check(ok, "back entry point matches the record");
  for (i = 56; i < 64; i++)
    check(view->rec[i] == 0 && view->rec[36 + (i - 56) % 4] == 0, "record reserved bytes zero");
}

static int peak_present(const uint8_t *rec, int n)
{
  return n < rec[EJ_R_K] && (rec[EJ_R_PEAKM + 2 * n] | rec[EJ_R_PEAKM + 2 * n + 1]) != 0;
}

static double angle_error(const uint8_t *rec, const struct scenario *sc, int *found_all)
{
  double worst = 0.0;
  int src;
  int n;
  *found_all = 1;
  for (src = 0; src < sc->sources; src++) {
    double best = 10.0;
    for (n = 0; n < rec[EJ_R_K]; n++) {
      double got = rec16(rec, EJ_R_ANGLE + 2 * n) / 32768.0;
      if (fabs(got - sc->sine[src]) < best)
        best = fabs(got - sc->sine[src]);
    }
    if (best > 0.02)
      *found_all = 0;
    if (best > worst)
      worst = best;
  }
  return worst;
}

/* whole jobs on generated scenarios */
static void test_jobs(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  struct job_view view;
  double worst = 0.0;
  int resolved = 0;
  int trials = 0;
  int counted = 0;
  int auto_right = 0;
  int float_agree = 0;
  int job;
  int ch;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;

  for (job = 0; job < 300; job++) {
    struct scenario sc;
    int found_all;
    double err;
    memset(&sc, 0, sizeof(sc));
    sc.m = 4 + job % 13;
    sc.l = sc.m + (int)(rng() % (33 - sc.m));
    sc.sources = 1 + (int)(rng() % (sc.m - 1 < 2 ? sc.m - 1 : 2));
    sc.k = job % 3 == 0 ? 0 : sc.sources;
    sc.sine[0] = -0.6 + 1.2 * (rng() / 4294967296.0);
    sc.sine[1] = sc.sine[0] + (sc.sine[0] > 0 ? -0.35 : 0.35);
    sc.snr_db = 25.0;
    sc.count = 256;
    sc.step = 256;
    sc.start = -32768;
    cfg[EJ_CFG_LOAD] = job % 5 == 0 ? 8 : 0;
    make_snapshot(&sc, snap);
    make_desc(desc, sc.l, sc.m, sc.k, sc.start, sc.step, sc.count, 0x1000 + job);
    desc[EJ_D_CALSET] = (uint8_t)(job % 4);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    if (sc.l - sc.m + 1 >= 3 && sc.m >= 6) {
      err = angle_error(view.rec, &sc, &found_all);
      trials++;
      resolved += found_all;
      if (found_all && err > worst)
        worst = err;
      if (sc.k == 0) {
        counted++;
        auto_right += view.rec[EJ_R_K] == sc.sources;
        float_agree += view.rec[EJ_R_K] == float_mdl(sc.m, 2 * (sc.l - sc.m + 1), view.eig);
      }
    }
  }
  check(resolved >= trials * 95 / 100, "sources found at 25 dB");
  printf("jobs: %d of %d resolved, worst angle error %.5f, mdl right in %d of %d, as float mdl in %d\n", resolved,
         trials, worst, auto_right, counted, float_agree);

  /* corner cases */
  {
    struct scenario sc;
    int load;
    memset(&sc, 0, sizeof(sc));
    sc.l = 16;
    sc.m = 16;
    sc.sources = 2;
    sc.sine[0] = 0.1;
    sc.sine[1] = -0.3;
    sc.snr_db = 20.0;
    make_snapshot(&sc, snap);
    make_desc(desc, 16, 16, 0, -32768, 256, 256, 7);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    check(view.rec[EJ_R_K] <= 1, "m equal l limits the estimate");

    memset(snap, 0, sizeof(snap));
    for (load = 0; load < 3; load++) {
      cfg[EJ_CFG_LOAD] = load * 2;
      make_desc(desc, 20, 9, 2, -32768, 256, 256, 8);
      run_job(cfg, desc, snap, &view);
      check_job(cfg, desc, snap, &view);
      check(view.rec[EJ_R_STATUS] == (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL)) && view.rec[EJ_R_K] == 0,
            "all-zero snapshot gives zero signal");
    }

    for (load = 0; load < 3; load++) {
      int value;
      cfg[EJ_CFG_LOAD] = load == 2 ? 4 : load;
      for (value = 0; value < 2; value++) {
        for (ch = 0; ch < 64; ch++)
          put16(snap + 2 * ch, value ? 32767 : -32768);
        make_desc(desc, 32, 16, 0, -32768, 256, 256, 9);
        run_job(cfg, desc, snap, &view);
        check_job(cfg, desc, snap, &view);
        check(view.snap_prep[0] == (value ? 32767 : -32768) && view.snap_prep[63] == view.snap_prep[0],
              "full-scale input prepared");
      }
    }
    cfg[EJ_CFG_LOAD] = 0;

    /* full circle, a single bin, minima at the edges */
    sc.l = 24;
    sc.m = 8;
    sc.sources = 1;
    sc.sine[0] = 0.999;
    sc.snr_db = 30.0;
    make_snapshot(&sc, snap);
    make_desc(desc, 24, 8, 1, -32768, 128, 512, 10);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    check(fabs(rec16(view.rec, EJ_R_ANGLE) / 32768.0 - 0.999) < 0.003 ||
            fabs(rec16(view.rec, EJ_R_ANGLE) / 32768.0 + 1.001) < 0.003,
          "full circle wraps");
    make_desc(desc, 24, 8, 1, -32768, 64, 512, 11);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    make_desc(desc, 24, 8, 2, 1000, 0, 1, 12);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    check((view.rec[EJ_R_STATUS] >> 4) & (1 << EJ_FLAG_FEWER_PEAKS) && rec16(view.rec, EJ_R_ANGLE) == 1000 &&
            rec16(view.rec, EJ_R_ANGLE + 2) == 0,
          "single bin is one minimum");
  }
}

/* two sources 0.1 apart at 20 dB, l = 32, m = 16, against float music */
static void test_resolution(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  struct job_view view;
  double square_model = 0.0;
  double square_float = 0.0;
  int found_model = 0;
  int found_float = 0;
  int both = 0;
  int trial;
  int trials = 500;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;
  for (trial = 0; trial < trials; trial++) {
    struct scenario sc;
    double angle[EJ_K_MAX];
    double got[EJ_K_MAX];
    double err_model[2];
    double err_float[2];
    int ok_model = 1;
    int ok_float = 1;
    int found;
    int src;
    int n;

    memset(&sc, 0, sizeof(sc));
    sc.l = 32;
    sc.m = 16;
    sc.sources = 2;
    sc.sine[0] = -0.8 + 1.5 * (rng() / 4294967296.0);
    sc.sine[1] = sc.sine[0] + 0.1;
    sc.snr_db = 20.0;
    make_snapshot(&sc, snap);
    make_desc(desc, 32, 16, 2, -32768, 256, 256, (uint32_t)trial);
    run_job(cfg, desc, snap, &view);
    for (n = 0; n < 2; n++)
      got[n] = rec16(view.rec, EJ_R_ANGLE + 2 * n) / 32768.0;
    found = float_music(snap, 32, 16, 2, -32768, 256, 256, angle);

    for (src = 0; src < 2; src++) {
      err_model[src] = 10.0;
      err_float[src] = 10.0;
      for (n = 0; n < 2; n++) {
        if (peak_present(view.rec, n) && fabs(got[n] - sc.sine[src]) < fabs(err_model[src]))
          err_model[src] = got[n] - sc.sine[src];
        if (n < found && fabs(angle[n] - sc.sine[src]) < fabs(err_float[src]))
          err_float[src] = angle[n] - sc.sine[src];
      }
      ok_model = ok_model && fabs(err_model[src]) < 0.05;
      ok_float = ok_float && fabs(err_float[src]) < 0.05;
    }
    found_model += ok_model;
    found_float += ok_float;
    if (ok_model && ok_float) {
      both++;
      for (src = 0; src < 2; src++) {
        square_model += err_model[src] * err_model[src];
        square_float += err_float[src] * err_float[src];
      }
    }
  }
  printf("resolution: model found both in %d of %d, float in %d, rms %.5f against %.5f (ratio %.3f)\n",
         found_model, trials, found_float, sqrt(square_model / (2 * both)), sqrt(square_float / (2 * both)),
         sqrt(square_model / square_float));
  check(found_model >= trials * 9 / 10, "resolution, both sources found in 90 percent");
  check(square_model <= 1.25 * 1.25 * square_float, "resolution, rms error within 1.25 of float music");
}

/* descriptor limits */
static void test_desc(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  uint8_t rec[64];
  int n;

  default_cfg(cfg);
  memset(snap, 0, sizeof(snap));

  make_desc(desc, 16, 8, 2, -16384, 64, 256, 0x1234);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc nominal");

  make_desc(desc, 16, 3, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc m 3");
  make_desc(desc, 16, 4, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc m 4");
  make_desc(desc, 32, 16, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc m 16");
  make_desc(desc, 32, 17, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc m 17");

  make_desc(desc, 7, 8, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc l below m");
  make_desc(desc, 8, 8, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc l equal m");
  make_desc(desc, 33, 8, 0, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc l 33");

  make_desc(desc, 8, 4, 3, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc k m-1");
  make_desc(desc, 8, 4, 4, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc k m");
  make_desc(desc, 16, 8, 4, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc k 4");
  make_desc(desc, 16, 8, 5, 0, 64, 256, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc k 5");

  make_desc(desc, 16, 8, 0, 0, 64, 0, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc count 0");
  make_desc(desc, 16, 8, 0, 0, 1, 1, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc count 1");
  make_desc(desc, 16, 8, 0, 0, 64, 512, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc count 512");
  make_desc(desc, 16, 8, 0, 0, 64, 513, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc count 513");

  /* span just below and at 2 */
  make_desc(desc, 16, 8, 0, -32768, 128, 512, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc span 511 x 128");
  make_desc(desc, 16, 8, 0, -32768, 129, 509, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc span 508 x 129");
  make_desc(desc, 16, 8, 0, -32768, 129, 510, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc span 509 x 129");
  make_desc(desc, 16, 8, 0, -32768, 32768, 3, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc span 2 x 1.0");

  for (n = EJ_D_MY; n < 32; n++) {
    if (n >= EJ_D_STRIDE && n < EJ_D_START_Y)
      continue;
    make_desc(desc, 16, 8, 0, 0, 64, 256, 1);
    desc[n] = 0x80;
    check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc reserved byte");
  }

  make_desc(desc, 16, 8, 0, 0, 64, 256, 1);
  desc[0] = 0x48;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc address alignment");

  make_desc(desc, 16, 8, 0, 0, 64, 256, 1);
  desc[4] = 0xff;
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc address bit 39");
  desc[5] = 0x01;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc address bit 40");
  desc[5] = 0x00;
  desc[7] = 0x80;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc address bit 63");

  make_desc(desc, 16, 8, 0, 0, 64, 256, 1);
  desc[EJ_D_CALSET] = 3;
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc calset 3");
  desc[EJ_D_CALSET] = 4;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc calset 4");

  /* step is unsigned */
  make_desc(desc, 16, 8, 0, 0, 65535, 2, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc step 65535 two bins");
  make_desc(desc, 16, 8, 0, 0, 65535, 3, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc step 65535 three bins");
  make_desc(desc, 16, 8, 0, 0, 32767, 3, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc span just below 2");

  /* channel map against L */
  make_desc(desc, 16, 8, 0, 0, 64, 256, 1);
  cfg[EJ_CFG_CHMAP + 3] = 15;
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc map l-1");
  cfg[EJ_CFG_CHMAP + 3] = 16;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "desc map l");
  cfg[EJ_CFG_CHMAP + 3] = 3;
  cfg[EJ_CFG_CHMAP + 20] = 31;
  check(desc_code(cfg, desc) == EJ_CODE_OK, "desc map beyond l ignored");
  default_cfg(cfg);

  /* error records */
  make_desc(desc, 16, 8, 0, 0, 64, 256, 0xcafe0001);
  ej_model_job(cfg, desc, snap, 1, 37, 1, 0, rec);
  check(rec_code(rec) == EJ_CODE_DESC_ERROR, "desc error code");
  check(rec_tag(rec) == (0x80000000u | 37), "desc error tag");
  ej_model_job(cfg, desc, snap, 0, 5, 0, 1, rec);
  check(rec_code(rec) == EJ_CODE_SNAP_ERROR, "snap error code");
  check(rec_tag(rec) == 0xcafe0001u, "snap error tag");
  desc[EJ_D_M] = 2;
  ej_model_job(cfg, desc, snap, 0, 5, 0, 1, rec);
  check(rec_code(rec) == EJ_CODE_MALFORMED, "malformed wins over snapshot error");
  check(rec[EJ_R_STATUS] == EJ_CODE_MALFORMED, "error record flags zero");
  for (n = 5; n < 64; n++)
    check(rec[n] == 0, "error record fields zero");
  ej_model_job(cfg, desc, snap, 0, 0x7ff, 1, 0, rec);
  check(rec_tag(rec) == 0x3ff, "desc error index is ten bits");
}

/* parity injection at the job level, and no change to a job without one */
static void store_job(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int desc_err, int snap_err,
                      int inject, uint8_t *rec, int *taken, uint32_t *fault, int *count)
{
  ej_model_job_inject(cfg, desc, snap, 1, 9, desc_err, snap_err, inject, rec, taken, fault, count);
}

static int bare_store_error(const uint8_t *rec, uint32_t tag)
{
  int n;
  if (rec_tag(rec) != tag || rec[EJ_R_STATUS] != EJ_CODE_STORE_ERROR)
    return 0;
  for (n = 5; n < 64; n++)
    if (rec[n] != 0)
      return 0;
  return 1;
}

static void test_store(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  uint8_t plain[64];
  uint8_t rec[64];
  uint32_t fault_a = (1u << EJ_STORE_FAULT_VALID) | (EJ_MS_PHASE_APASS << EJ_STORE_FAULT_PHASE_LSB);
  uint32_t fault_v =
      (1u << EJ_STORE_FAULT_VALID) | (1u << EJ_STORE_FAULT_FIELD) | (EJ_MS_PHASE_VPASS << EJ_STORE_FAULT_PHASE_LSB);
  uint32_t fault;
  int count;
  int taken;
  int m;
  int n;
  int inject;
  int ok;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;

  /* fault register fields of the interface */
  check(ej_store_fault_word(EJ_MS_FIELD_A, 0, 0, EJ_MS_PHASE_APASS) == 0x0001, "store fault a at row 0");
  check(ej_store_fault_word(EJ_MS_FIELD_V, 0, 0, EJ_MS_PHASE_VPASS) == 0x1003, "store fault v at row 0");
  check(ej_store_fault_word(EJ_MS_FIELD_V, 15, 15, EJ_MS_PHASE_SPEC) == 0x33fb, "store fault v at (15, 15)");
  check(ej_store_fault_word(EJ_MS_FIELD_A, 5, 9, EJ_MS_PHASE_OFF) == 0x2179, "store fault a at (5, 9)");

  /* M = 4 in two sweeps: read 0 the first A pass, A and V reads in three steps, an off-norm read after each sweep,
     and read 15 the spectrum's */
  check(ej_store_read_phase(4, 2, 1, 7) == EJ_MS_PHASE_OFF && ej_store_read_phase(4, 2, 1, 8) == EJ_MS_PHASE_APASS &&
            ej_store_read_phase(4, 2, 1, 13) == EJ_MS_PHASE_VPASS &&
            ej_store_read_phase(4, 2, 1, 15) == EJ_MS_PHASE_SPEC && ej_store_read_phase(4, 2, 0, 15) < 0,
        "store read schedule at m = 4");
  check(ej_store_read_phase(5, 1, 0, 10) == EJ_MS_PHASE_VPASS && ej_store_read_phase(5, 1, 0, 11) == EJ_MS_PHASE_OFF,
        "store read schedule at m = 5");

  /* a corrupted A is reported by the next read of its word, V only by a V pass or the spectrum */
  check(ej_model_store_flip(EJ_MS_FIELD_A, 0, 0, 4, 2, 1, 2, &n) == 0x1001 && n == 2, "a flip found by a v read");
  check(ej_model_store_flip(EJ_MS_FIELD_A, 0, 0, 4, 2, 1, 3, &n) == 0x0001 && n == 3, "a flip found by an a read");
  check(ej_model_store_flip(EJ_MS_FIELD_V, 0, 0, 4, 2, 1, 7, &n) == 0x1003 && n == 9, "v flip past the norm pass");
  check(ej_model_store_flip(EJ_MS_FIELD_A, 3, 2, 4, 2, 1, 15, &n) == 0x30d5 && n == 15, "a flip found by the spectrum");
  check(ej_model_store_flip(EJ_MS_FIELD_A, 3, 2, 4, 2, 0, 15, &n) == 0 && n == -1, "a flip after the last read");
  check(ej_model_store_flip(EJ_MS_FIELD_V, 3, 2, 4, 2, 1, 16, &n) == 0 && n == -1, "v flip after the spectrum");
  check(ej_model_store_flip(EJ_MS_FIELD_A, 1, 4, 4, 2, 1, 0, &n) == 0 && n == -1, "flip beyond m");

  /* a misread fails A's check at an odd address distance, and V's when the two V values differ in parity */
  check(ej_model_store_misread(0, 0, 2, 4, 2, 1, 2, 0) == 0x1001, "misread in the v pass reported as a");
  check(ej_model_store_misread(0, 0, 7, 4, 2, 1, 15, 1) == 0x3001, "misread in the spectrum reported as a");
  check(ej_model_store_misread(0, 0, 3, 4, 2, 1, 2, 1) == 0x1003, "even misread with v parity changed");
  check(ej_model_store_misread(0, 0, 3, 4, 2, 1, 3, 1) == 0, "even misread in an a pass");
  check(ej_model_store_misread(0, 0, 1, 4, 2, 1, 0, 0) == 0x0001, "misread in the first a pass");

  for (m = EJ_M_MIN; m <= EJ_M_MAX; m++) {
    struct scenario sc;
    int reads = m <= 8 ? m : 2 * m;
    memset(&sc, 0, sizeof(sc));
    sc.m = m;
    sc.l = m + (int)(rng() % (33 - m));
    sc.sources = 1;
    sc.sine[0] = -0.5 + (rng() / 4294967296.0);
    sc.snr_db = 20.0;
    make_snapshot(&sc, snap);
    make_desc(desc, sc.l, m, m > 4 ? 2 : 1, -32768, 256, 256, 0x5100 + (uint32_t)m);
    ej_model_job(cfg, desc, snap, 1, 9, 0, 0, plain);
    check(rec_code(plain) == EJ_CODE_OK, "store job computed");

    store_job(cfg, desc, snap, 0, 0, 0, rec, &taken, &fault, &count);
    check(memcmp(rec, plain, 64) == 0 && !taken && fault == 0 && count == 0, "no injection, record unchanged");

    for (inject = 1; inject <= 3; inject++) {
      store_job(cfg, desc, snap, 0, 0, inject, rec, &taken, &fault, &count);
      check(taken && bare_store_error(rec, 0x5100 + (uint32_t)m), "injected job ends store error");
      check(fault == (inject & 1 ? fault_a : fault_v), "injected fault report, a before v");
      check(count == reads, "count of one pass over every row");
    }

    /* the model keeps no state from an injected job */
    ej_model_job(cfg, desc, snap, 1, 9, 0, 0, rec);
    check(memcmp(rec, plain, 64) == 0, "record after an injected job unchanged");

    /* jobs that are not computed leave the injection pending */
    store_job(cfg, desc, snap, 0, 1, 3, rec, &taken, &fault, &count);
    check(!taken && rec_code(rec) == EJ_CODE_SNAP_ERROR && fault == 0 && count == 0, "snapshot error not taken");
    store_job(cfg, desc, snap, 1, 0, 3, rec, &taken, &fault, &count);
    check(!taken && rec_code(rec) == EJ_CODE_DESC_ERROR && rec_tag(rec) == 0x80000009u && fault == 0 && count == 0,
          "descriptor error not taken");
    desc[EJ_D_K] = 5;
    ej_model_job(cfg, desc, snap, 1, 9, 0, 0, plain);
    store_job(cfg, desc, snap, 0, 0, 3, rec, &taken, &fault, &count);
    check(!taken && rec_code(rec) == EJ_CODE_MALFORMED && memcmp(rec, plain, 64) == 0 && fault == 0 && count == 0,
          "malformed not taken");
  }

  /* a zero-signal job takes the injection and keeps its record */
  memset(snap, 0, sizeof(snap));
  make_desc(desc, 20, 12, 2, -32768, 256, 256, 0x5200);
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, plain);
  for (inject = 1; inject <= 3; inject++) {
    store_job(cfg, desc, snap, 0, 0, inject, rec, &taken, &fault, &count);
    ok = taken && memcmp(rec, plain, 64) == 0 && fault == 0 && count == 0;
    ok = ok && rec[EJ_R_STATUS] == (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL));
    check(ok, "zero-signal job takes the injection with its normal record");
  }

  /* random jobs without an injection match the plain model byte for byte */
  ok = 1;
  for (n = 0; n < 200; n++) {
    int ch;
    m = EJ_M_MIN + (int)(rng() % (EJ_M_MAX - EJ_M_MIN + 1));
    for (ch = 0; ch < 64; ch++)
      put16(snap + 2 * ch, (int)(int16_t)rng() >> (rng() % 8));
    make_desc(desc, m + (int)(rng() % (33 - m)), m, (int)(rng() % 3), (int)(int16_t)rng(), 64, 512, rng());
    cfg[EJ_CFG_LOAD] = (int)(rng() % 9);
    ej_model_job(cfg, desc, snap, 0, n, 0, 0, plain);
    store_job(cfg, desc, snap, 0, 0, 0, rec, &taken, &fault, &count);
    ok = ok && memcmp(rec, plain, 64) == 0 && !taken && fault == 0 && count == 0;
  }
  check(ok, "random jobs without an injection unchanged");
}

/* doppler-neighbour descriptors */
static void put32(uint8_t *bytes, int64_t value)
{
  int n;
  for (n = 0; n < 4; n++)
    bytes[n] = (uint8_t)(((uint64_t)value >> (8 * n)) & 0xff);
}

static void put_addr(uint8_t *desc, uint64_t addr)
{
  int n;
  for (n = 0; n < 8; n++)
    desc[EJ_D_ADDR + n] = (uint8_t)(addr >> (8 * n));
}

static int nx_code(const int32_t *cfg, int l, uint64_t addr, int nx, int64_t stride)
{
  uint8_t desc[32];
  make_desc(desc, l, 8, 2, 0, 64, 256, 1);
  put_addr(desc, addr);
  desc[EJ_D_NX] = (uint8_t)nx;
  put32(desc + EJ_D_STRIDE, stride);
  return desc_code(cfg, desc);
}

static void test_desc_doppler(void)
{
  const uint64_t top = (1ull << 40) - 1;
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  int nx;
  int bit;

  default_cfg(cfg);
  memset(snap, 0, sizeof(snap));

  /* extra cells */
  for (nx = 0; nx <= 7; nx++)
    check(nx_code(cfg, 16, 0x1240, nx, 128) == EJ_CODE_OK, "desc nx 0 to 7");
  check(nx_code(cfg, 16, 0x1240, 8, 128) == EJ_CODE_MALFORMED, "desc nx 8");
  check(nx_code(cfg, 16, 0x1240, 255, 128) == EJ_CODE_MALFORMED, "desc nx 255");

  /* stride low bits, with and without extra cells */
  for (bit = 0; bit < 4; bit++) {
    check(nx_code(cfg, 16, 0x1240, 0, 128 + (1 << bit)) == EJ_CODE_MALFORMED, "desc stride low bit, nx 0");
    check(nx_code(cfg, 16, 0x1240, 3, 128 + (1 << bit)) == EJ_CODE_MALFORMED, "desc stride low bit, nx 3");
    check(nx_code(cfg, 16, 0x1240, 0, -(1 << bit)) == EJ_CODE_MALFORMED, "desc negative stride low bit");
  }
  check(nx_code(cfg, 16, 0x1240, 0, 16) == EJ_CODE_OK, "desc stride 16, nx 0");
  check(nx_code(cfg, 16, 0x1240, 0, -16) == EJ_CODE_OK, "desc stride -16, nx 0");
  check(nx_code(cfg, 16, 0x1240, 0, INT32_MIN) == EJ_CODE_OK, "desc stride -2^31, nx 0");
  check(nx_code(cfg, 16, 0x1240, 0, INT32_MAX - 15) == EJ_CODE_OK, "desc stride 2^31 - 16, nx 0");
  check(nx_code(cfg, 16, 0x1240, 1, 16) == EJ_CODE_OK, "desc stride 16 overlaps, nx 1");

  /* zero stride */
  check(nx_code(cfg, 16, 0x1240, 0, 0) == EJ_CODE_OK, "desc stride 0, nx 0");
  check(nx_code(cfg, 16, 0x1240, 1, 0) == EJ_CODE_MALFORMED, "desc stride 0, nx 1");
  check(nx_code(cfg, 16, 0x1240, 7, 0) == EJ_CODE_MALFORMED, "desc stride 0, nx 7");

  /* first byte of the last snapshot at 0 and below */
  check(nx_code(cfg, 16, 0x1240, 7, -0x1240 / 7 / 16 * 16) == EJ_CODE_OK, "desc negative stride above 0");
  check(nx_code(cfg, 16, 0x1240, 4, -0x490) == EJ_CODE_OK, "desc last snapshot at 0");
  check(nx_code(cfg, 16, 0x1240, 4, -0x4a0) == EJ_CODE_MALFORMED, "desc last snapshot below 0");
  check(nx_code(cfg, 16, 0, 1, -16) == EJ_CODE_MALFORMED, "desc snapshot 1 at -16");
  check(nx_code(cfg, 16, 0, 0, -16) == EJ_CODE_OK, "desc address 0, nx 0, negative stride");
  check(nx_code(cfg, 16, 0x80000000ull, 1, INT32_MIN) == EJ_CODE_OK, "desc stride -2^31 to 0");
  check(nx_code(cfg, 16, 0x7ffffff0ull, 1, INT32_MIN) == EJ_CODE_MALFORMED, "desc stride -2^31 below 0");

  /* last byte of the last snapshot at 2^40 - 1 and above, l = 16 is 64 bytes */
  check(nx_code(cfg, 16, top + 1 - 64, 0, 0) == EJ_CODE_OK, "desc one snapshot ends at the top");
  check(nx_code(cfg, 16, top + 1 - 48, 0, 0) == EJ_CODE_MALFORMED, "desc one snapshot runs past the top");
  check(nx_code(cfg, 17, top + 1 - 64, 0, 0) == EJ_CODE_MALFORMED, "desc one channel past the top");
  check(nx_code(cfg, 16, top + 1 - 64 - 7 * 0x7ffffff0ull, 7, INT32_MAX - 15) == EJ_CODE_OK,
        "desc largest stride ends at the top");
  check(nx_code(cfg, 16, top + 1 - 48 - 7 * 0x7ffffff0ull, 7, INT32_MAX - 15) == EJ_CODE_MALFORMED,
        "desc largest stride runs past the top");
  check(nx_code(cfg, 16, top + 1 - 64 - 0x1000, 2, 0x800) == EJ_CODE_OK, "desc snapshot 2 ends at the top");
  check(nx_code(cfg, 16, top + 1 - 64 - 0x1000, 2, 0x810) == EJ_CODE_MALFORMED, "desc snapshot 2 past the top");
  check(nx_code(cfg, 16, top + 1 - 64, 3, -0x1000) == EJ_CODE_OK, "desc snapshot 0 at the top, stride down");
  check(nx_code(cfg, 32, 0x7ffffff0ull * 7, 7, INT32_MIN + 16) == EJ_CODE_OK, "desc largest negative span");

  /* a malformed job reads no snapshot, so a snapshot error does not show */
  make_desc(desc, 16, 8, 0, 0, 64, 256, 0xd0d0);
  desc[EJ_D_NX] = 2;
  ej_model_job(cfg, desc, snap, 0, 5, 0, 1, rec);
  check(rec_code(rec) == EJ_CODE_MALFORMED && rec_tag(rec) == 0xd0d0, "zero stride wins over snapshot error");
  put32(desc + EJ_D_STRIDE, 256);
  ej_model_job(cfg, desc, snap, 0, 5, 0, 1, rec);
  check(rec_code(rec) == EJ_CODE_SNAP_ERROR, "snapshot error of a job of three snapshots");
}

/* brute-force preparation and covariance, written from the arithmetic rules alone */
struct ref_cov {
  int64_t c[EJ_N][EJ_N];
  int64_t trace;
  int64_t loaded;
  int32_t x[EJ_SNAPS_MAX][EJ_CH_MAX][2];
  int32_t a[EJ_N][EJ_N];
  int trace_field;
  int exp_field;
  int zero;
};

static int64_t ref_rnd(int64_t value, int shift)
{
  int64_t half;
  if (shift == 0)
    return value;
  half = (int64_t)1 << (shift - 1);
  return value >= 0 ? (value + half) / ((int64_t)1 << shift) : -((-value + half) / ((int64_t)1 << shift));
}

static int ref_get(const uint8_t *snap, int cell, int ch, int part)
{
  const uint8_t *bytes = snap + 128 * cell + 4 * ch + 2 * part;
  return (int16_t)(bytes[0] | (bytes[1] << 8));
}

static void ref_finish(struct ref_cov *ref, int m, int load, int s)
{
  int64_t delta = load == 0 ? 0 : (ref->trace + ((int64_t)1 << (load - 1))) / ((int64_t)1 << load);
  int e;
  int j;
  int k;
  ref->loaded = ref->trace + m * delta;
  memset(ref->a, 0, sizeof(ref->a));
  ref->trace_field = 0;
  ref->exp_field = 0;
  ref->zero = ref->loaded == 0;
  if (ref->zero)
    return;
  for (e = 0; ((int64_t)1 << (e + 1)) <= ref->loaded; e++)
    ;
  for (j = 0; j < m; j++) {
    for (k = 0; k < m; k++)
      ref->a[j][k] = (int32_t)ref_rnd(ref->c[j][k] + (j == k ? delta : 0), e - 21);
    ref->trace_field += ref->a[j][j];
  }
  ref->exp_field = 2 * s + 12 + e - 21;
}

static int ref_prep_cov(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, struct ref_cov *ref)
{
  int l = desc[EJ_D_L];
  int m = desc[EJ_D_M];
  int nx = desc[EJ_D_NX];
  int set = desc[EJ_D_CALSET];
  int64_t z[EJ_SNAPS_MAX][EJ_CH_MAX][2];
  int64_t any = 0;
  int width = 0;
  int s;
  int n;
  int ch;
  int p;
  int i;
  int j;
  int k;

  memset(ref, 0, sizeof(*ref));
  for (n = 0; n <= nx; n++) {
    for (ch = 0; ch < l; ch++) {
      int source = cfg[EJ_CFG_CHMAP + ch];
      int32_t gain = cfg[EJ_CFG_CAL + 32 * set + ch];
      int64_t g_re = (int16_t)(gain & 0xffff);
      int64_t g_im = (int16_t)((uint32_t)gain >> 16);
      int64_t x_re = ref_get(snap, n, source, 0);
      int64_t x_im = ref_get(snap, n, source, 1);
      z[n][ch][0] = ref_rnd(x_re * g_re - x_im * g_im, 9);
      z[n][ch][1] = ref_rnd(x_re * g_im + x_im * g_re, 9);
      for (i = 0; i < 2; i++)
        any |= z[n][ch][i] >= 0 ? z[n][ch][i] : -z[n][ch][i] - 1;
    }
  }
  while (any >> width)
    width++;
  s = width - 15;

  for (n = 0; n <= nx; n++)
    for (ch = 0; ch < l; ch++)
      for (i = 0; i < 2; i++) {
        int64_t v = s >= 0 ? ref_rnd(z[n][ch][i], s) : z[n][ch][i] * ((int64_t)1 << -s);
        ref->x[n][ch][i] = (int32_t)(v > 32767 ? 32767 : v);
      }

  for (n = 0; n <= nx; n++) {
    for (p = 0; p + m <= l; p++) {
      int64_t y[EJ_N][2];
      for (i = 0; i < m / 2; i++) {
        const int32_t *lo = ref->x[n][p + i];
        const int32_t *hi = ref->x[n][p + m - 1 - i];
        y[2 * i][0] = lo[0] + hi[0];
        y[2 * i][1] = lo[1] + hi[1];
        y[2 * i + 1][0] = lo[1] - hi[1];
        y[2 * i + 1][1] = hi[0] - lo[0];
      }
      if (m & 1) {
        y[m - 1][0] = ref_rnd(92682LL * ref->x[n][p + m / 2][0], 16);
        y[m - 1][1] = ref_rnd(92682LL * ref->x[n][p + m / 2][1], 16);
      }
      for (j = 0; j < m; j++)
        for (k = 0; k < m; k++)
          ref->c[j][k] += y[j][0] * y[k][0] + y[j][1] * y[k][1];
    }
  }
  for (j = 0; j < m; j++)
    ref->trace += ref->c[j][j];
  ref_finish(ref, m, cfg[EJ_CFG_LOAD], s);
  return s;
}

/* the model's covariance and prepared snapshots against the brute-force one */
static int matches_ref(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, const struct ref_cov *ref)
{
  int32_t snap_prep[EJ_MODEL_PREP_WORDS];
  int32_t a_in[EJ_N * EJ_N];
  int trace;
  int blk_exp;
  int flags;
  int m = desc[EJ_D_M];
  int ok;
  int n;
  int ch;
  int j;
  int k;

  ej_model_prep_cov(cfg, desc, snap, snap_prep, a_in, &trace, &blk_exp, &flags);
  ok = trace == ref->trace_field && blk_exp == ref->exp_field && flags == (ref->zero << EJ_FLAG_ZERO_SIGNAL);
  for (n = 0; n < EJ_SNAPS_MAX; n++)
    for (ch = 0; ch < EJ_CH_MAX; ch++)
      ok = ok && snap_prep[64 * n + 2 * ch] == ref->x[n][ch][0] && snap_prep[64 * n + 2 * ch + 1] == ref->x[n][ch][1];
  for (j = 0; j < EJ_N; j++)
    for (k = 0; k < EJ_N; k++)
      ok = ok && a_in[EJ_AT(j, k)] == (j < m && k < m ? ref->a[j][k] : 0);
  return ok;
}

static void random_cell(uint8_t *cell, int scale)
{
  int ch;
  for (ch = 0; ch < 64; ch++)
    put16(cell + 2 * ch, (int)(int16_t)rng() >> scale);
}

static void nx_desc(uint8_t *desc, int l, int m, int k, int nx, int64_t stride, uint32_t tag)
{
  make_desc(desc, l, m, k, -32640, 255, 256, tag);
  put_addr(desc, 1ull << 36);
  desc[EJ_D_NX] = (uint8_t)nx;
  put32(desc + EJ_D_STRIDE, stride);
}

/* several snapshots summed into one covariance */
static void test_doppler(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t plain[64];
  struct job_view view;
  struct job_view one;
  struct ref_cov ref;
  int nx;
  int n;
  int ok;
  int job;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;

  /* copies of one snapshot scale C and T before the rounding */
  for (job = 0; job < 120; job++) {
    struct scenario sc;
    struct ref_cov single;
    int load = job % 4 == 0 ? (int)(rng() % 9) : 0;
    int64_t stride = 16 * (int64_t)((int)(rng() % 513) - 256);
    int shift;
    int j;
    int k;
    memset(&sc, 0, sizeof(sc));
    sc.m = 4 + job % 13;
    sc.l = sc.m + (int)(rng() % (33 - sc.m));
    sc.sources = 1 + (int)(rng() % (sc.m - 1 < 3 ? sc.m - 1 : 3));
    for (j = 0; j < sc.sources; j++)
      sc.sine[j] = -0.9 + 1.8 * (rng() / 4294967296.0);
    sc.snr_db = 10.0 + 20.0 * (rng() / 4294967296.0);
    nx = 1 + job % 7;
    if (stride == 0)
      stride = 16;
    cfg[EJ_CFG_LOAD] = load;
    memset(snap, 0, sizeof(snap));
    make_snapshot(&sc, snap);
    for (n = 1; n <= nx; n++)
      memcpy(snap + 128 * n, snap, 128);

    nx_desc(desc, sc.l, sc.m, sc.sources, 0, 0, 0x6000 + (uint32_t)job);
    run_job(cfg, desc, snap, &one);
    shift = ref_prep_cov(cfg, desc, snap, &single);
    nx_desc(desc, sc.l, sc.m, sc.sources, nx, stride, 0x6000 + (uint32_t)job);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);

    for (j = 0; j < EJ_N; j++)
      for (k = 0; k < EJ_N; k++)
        single.c[j][k] *= nx + 1;
    single.trace *= nx + 1;
    ref_finish(&single, sc.m, load, shift);
    ok = view.trace == single.trace_field && view.blk_exp == single.exp_field;
    for (j = 0; j < sc.m; j++)
      for (k = 0; k < sc.m; k++)
        ok = ok && view.a_in[EJ_AT(j, k)] == single.a[j][k];
    for (n = 0; n <= nx; n++)
      ok = ok && memcmp(view.snap_prep + 64 * n, one.snap_prep, 64 * sizeof(int32_t)) == 0;
    check(ok, "copies of one snapshot give its covariance scaled before the rounding");

    if (load == 0 && (nx == 1 || nx == 3 || nx == 7)) {
      int log2n = nx == 1 ? 1 : (nx == 3 ? 2 : 3);
      ok = memcmp(view.a_in, one.a_in, sizeof(one.a_in)) == 0 && view.trace == one.trace &&
           view.blk_exp == one.blk_exp + log2n;
      check(ok, "two, four or eight copies keep the codes and raise the exponent");
    }

    /* the stride only places the snapshots */
    nx_desc(desc, sc.l, sc.m, sc.sources, nx, -stride, 0x6000 + (uint32_t)job);
    ej_model_job(cfg, desc, snap, 0, 0, 0, 0, plain);
    check(memcmp(plain, view.rec, 64) == 0, "stride sign does not change the record");
  }
  cfg[EJ_CFG_LOAD] = 0;

  /* sums of independent snapshots against the brute-force covariance */
  ok = 1;
  for (job = 0; job < 400; job++) {
    int m = EJ_M_MIN + (int)(rng() % (EJ_M_MAX - EJ_M_MIN + 1));
    int l = m + (int)(rng() % (33 - m));
    int ch;
    nx = job < 100 ? 1 : (int)(rng() % 8);
    cfg[EJ_CFG_LOAD] = (int)(rng() % 4 == 0 ? rng() % 64 : 0);
    for (ch = 0; ch < EJ_CH_MAX; ch++)
      cfg[EJ_CFG_CHMAP + ch] = rng() % 4 == 0 ? (int)(rng() % (uint32_t)l) : ch;
    for (n = 0; n < 4 * EJ_CH_MAX; n++)
      cfg[EJ_CFG_CAL + n] = rng() % 2 ? (1 << 14) : (int32_t)rng();
    memset(snap, 0, sizeof(snap));
    for (n = 0; n < EJ_SNAPS_MAX; n++)
      random_cell(snap + 128 * n, (int)(rng() % 16));
    nx_desc(desc, l, m, (int)(rng() % 3), nx, 16 * (1 + (int64_t)(rng() % 300)), 0x6100 + (uint32_t)job);
    desc[EJ_D_CALSET] = (uint8_t)(rng() % 4);
    ref_prep_cov(cfg, desc, snap, &ref);
    ok = ok && matches_ref(cfg, desc, snap, &ref);
    run_job(cfg, desc, snap, &view);
    if (job % 8 == 0)
      check_job(cfg, desc, snap, &view);
  }
  check(ok, "summed covariance equals the brute-force int64 sum");
  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;

  /* a quiet snapshot takes the exponent of a loud one */
  memset(snap, 0, sizeof(snap));
  for (n = 0; n < 64; n++) {
    put16(snap + 2 * n, (int)(int16_t)rng() >> 8);
    put16(snap + 128 + 2 * n, (int)(int16_t)rng() >> 1);
  }
  nx_desc(desc, 32, 16, 2, 1, -4096, 0x6200);
  run_job(cfg, desc, snap, &view);
  check_job(cfg, desc, snap, &view);
  ref_prep_cov(cfg, desc, snap, &ref);
  check(matches_ref(cfg, desc, snap, &ref), "quiet and loud snapshot against the brute-force sum");
  ok = 1;
  for (n = 0; n < 64; n++)
    ok = ok && view.snap_prep[n] < (1 << 8) && view.snap_prep[n] >= -(1 << 8);
  check(ok, "quiet snapshot shifted by the loud one's exponent");

  /* zero signal needs every snapshot zero */
  memset(snap, 0, sizeof(snap));
  nx_desc(desc, 20, 9, 0, 7, 128, 0x6300);
  for (n = 0; n < 3; n++) {
    cfg[EJ_CFG_LOAD] = 2 * n;
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    check(view.rec[EJ_R_STATUS] == (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL)) && view.rec[EJ_R_K] == 0,
          "eight zero snapshots give zero signal");
  }
  put16(snap + 7 * 128 + 4 * 19, 1);
  run_job(cfg, desc, snap, &view);
  check_job(cfg, desc, snap, &view);
  ref_prep_cov(cfg, desc, snap, &ref);
  check(matches_ref(cfg, desc, snap, &ref) && view.rec[EJ_R_STATUS] == 0 && view.blk_exp == 2 &&
          view.snap_prep[7 * 64 + 38] == 1 << 14,
        "one LSB in the last channel of the last snapshot is a signal");
  put16(snap + 7 * 128 + 4 * 19, 0);
  put16(snap + 7 * 128 + 4 * 20, 1);
  run_job(cfg, desc, snap, &view);
  check(view.rec[EJ_R_STATUS] == (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL)), "channel l of a snapshot is not read");
  cfg[EJ_CFG_LOAD] = 0;

  /* full scale over eight snapshots at the widest sums */
  for (n = 0; n < 6; n++) {
    int value = n % 2 ? 32767 : -32768;
    int load = (int[]){0, 1, 4}[n / 2];
    int ch;
    cfg[EJ_CFG_LOAD] = load;
    for (ch = 0; ch < 512; ch++)
      put16(snap + 2 * ch, value);
    nx_desc(desc, 32, 16, 0, 7, 128, 0x6400 + (uint32_t)n);
    run_job(cfg, desc, snap, &view);
    check_job(cfg, desc, snap, &view);
    ref_prep_cov(cfg, desc, snap, &ref);
    check(matches_ref(cfg, desc, snap, &ref), "full scale, eight snapshots, against the brute-force sum");
    check(ref.trace < ((int64_t)1 << 44) && ref.loaded < ((int64_t)1 << 47) && view.blk_exp <= 53,
          "full scale sums inside 43 and 47 bits");
  }
  cfg[EJ_CFG_LOAD] = 0;

  /* mdl counts 2 (l - m + 1) (nx + 1) observations */
  check(ej_mdl_vectors(16, 16, 0) == 2 && ej_mdl_vectors(16, 32, 7) == 272 && ej_mdl_vectors(4, 32, 7) == 464,
        "mdl observation count");
  {
    int right = 0;
    int agree = 0;
    int trials = 0;
    for (job = 0; job < 60; job++) {
      struct scenario sc;
      memset(&sc, 0, sizeof(sc));
      sc.m = 16;
      sc.l = job % 2 ? 16 : 20;
      sc.sources = 1 + job % 3;
      sc.sine[0] = -0.7 + 0.4 * (rng() / 4294967296.0);
      sc.sine[1] = sc.sine[0] + 0.45;
      sc.sine[2] = sc.sine[1] + 0.45;
      sc.snr_db = 20.0;
      nx = 3 + job % 5;
      memset(snap, 0, sizeof(snap));
      for (n = 0; n <= nx; n++)
        make_snapshot(&sc, snap + 128 * n);
      nx_desc(desc, sc.l, sc.m, 0, nx, 256, 0x6500 + (uint32_t)job);
      run_job(cfg, desc, snap, &view);
      check_job(cfg, desc, snap, &view);
      trials++;
      right += view.rec[EJ_R_K] == sc.sources;
      agree += view.rec[EJ_R_K] == float_mdl(16, 2 * (sc.l - 16 + 1) * (nx + 1), view.eig);
    }
    printf("doppler mdl: right in %d of %d, as float mdl in %d\n", right, trials, agree);
    check(agree >= trials * 9 / 10, "mdl with several snapshots agrees with float mdl");
    check(right >= trials * 8 / 10, "mdl with several snapshots finds the sources where one snapshot cannot");
  }
}

/* 2-D jobs */
static void two_desc(uint8_t *desc, int l, int m, int my, int k, int start_y, int step_y, uint32_t tag)
{
  make_desc(desc, l, m, k, -16384, 128, 256, tag);
  desc[EJ_D_MY] = (uint8_t)my;
  put16(desc + EJ_D_START_Y, start_y);
  put16(desc + EJ_D_STEP_Y, step_y);
}

static int two_code(int32_t *cfg, int ly, const uint8_t *desc)
{
  cfg[EJ_CFG_Y_ARM] = ly;
  return desc_code(cfg, desc);
}

static void test_desc_two(void)
{
  const uint64_t top = ((uint64_t)1 << EJ_ADDR_W) - 1;
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  uint8_t rec_ly[64];
  int n;

  default_cfg(cfg);
  two_desc(desc, 16, 12, 12, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D nominal");

  /* subarray of the y arm */
  two_desc(desc, 16, 12, 3, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D my 3");
  two_desc(desc, 16, 12, 4, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D my 4");
  two_desc(desc, 16, 12, 16, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D my 16");
  two_desc(desc, 16, 12, 17, 2, -16384, 128, 1);
  check(two_code(cfg, 17, desc) == EJ_CODE_MALFORMED, "2-D my 17");
  two_desc(desc, 16, 12, 255, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D my 255");

  /* arm length from Y_ARM */
  two_desc(desc, 16, 12, 12, 2, -16384, 128, 1);
  check(two_code(cfg, 11, desc) == EJ_CODE_MALFORMED, "2-D ly below my");
  check(two_code(cfg, 12, desc) == EJ_CODE_OK, "2-D ly equal my");
  for (n = 0; n < 4; n++) {
    two_desc(desc, 16, 12, 4, 2, -16384, 128, 1);
    check(two_code(cfg, n, desc) == EJ_CODE_MALFORMED, "2-D ly 0 to 3");
  }
  two_desc(desc, 17, 12, 12, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D 32 channels");
  two_desc(desc, 18, 12, 12, 2, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D 33 channels");
  two_desc(desc, 4, 4, 16, 2, -16384, 128, 1);
  check(two_code(cfg, 29, desc) == EJ_CODE_OK, "2-D l 4 and ly 29");
  two_desc(desc, 5, 4, 16, 2, -16384, 128, 1);
  check(two_code(cfg, 29, desc) == EJ_CODE_MALFORMED, "2-D l 5 and ly 29");
  two_desc(desc, 32, 16, 4, 2, -16384, 128, 1);
  check(two_code(cfg, 4, desc) == EJ_CODE_MALFORMED, "2-D l 32 leaves no room for the y arm");

  /* source count against both arms */
  two_desc(desc, 16, 12, 4, 3, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D k my-1");
  two_desc(desc, 16, 12, 4, 4, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D k my");
  two_desc(desc, 16, 4, 12, 4, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D k m");
  two_desc(desc, 16, 12, 5, 4, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D k 4");
  two_desc(desc, 16, 12, 12, 5, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D k 5");

  /* y grid span */
  two_desc(desc, 16, 12, 12, 2, -32768, 128, 1);
  put16(desc + EJ_D_COUNT, 512);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D y span 511 x 128");
  put16(desc + EJ_D_STEP_Y, 129);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D y span 511 x 129");
  two_desc(desc, 16, 12, 12, 2, 0, 32767, 1);
  put16(desc + EJ_D_COUNT, 3);
  put16(desc + EJ_D_STEP, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D y span just below 2");
  put16(desc + EJ_D_STEP_Y, 32768);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D y span 2");
  put16(desc + EJ_D_STEP_Y, 65535);
  put16(desc + EJ_D_COUNT, 2);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D y step 65535 two bins");
  put16(desc + EJ_D_COUNT, 1);
  put16(desc + EJ_D_STEP, 65535);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D one bin, any steps");
  two_desc(desc, 16, 12, 12, 2, 0, 0, 1);
  put16(desc + EJ_D_STEP, 32768);
  put16(desc + EJ_D_COUNT, 3);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D x span still checked");

  /* the 1-D checks still apply */
  two_desc(desc, 16, 3, 12, 0, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D m 3");
  two_desc(desc, 11, 12, 12, 0, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D l below m");
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  desc[EJ_D_CALSET] = 4;
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D calset 4");
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  put16(desc + EJ_D_COUNT, 0);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D count 0");
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  desc[EJ_D_NX] = 1;
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D zero stride");

  /* channel map over all 31 channels */
  cfg[EJ_CFG_CHMAP + 30] = 30;
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D map c-1");
  cfg[EJ_CFG_CHMAP + 30] = 31;
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D map c at the last channel");
  cfg[EJ_CFG_CHMAP + 30] = 30;
  cfg[EJ_CFG_CHMAP + 0] = 31;
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D map c at the corner");
  cfg[EJ_CFG_CHMAP + 0] = 0;
  cfg[EJ_CFG_CHMAP + 20] = 25;
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D map y arm beyond l");
  cfg[EJ_CFG_CHMAP + 31] = 0;
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D map beyond c ignored");
  default_cfg(cfg);
  cfg[EJ_CFG_CHMAP + 20] = 31;
  make_desc(desc, 16, 12, 2, -16384, 128, 256, 1);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "1-D map beyond l ignored with ly set");
  default_cfg(cfg);

  /* reach with the 2-D length, 31 channels are 124 bytes */
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  put32(desc + EJ_D_ADDR, (int64_t)((top + 1 - 128) & 0xffffffffu));
  desc[EJ_D_ADDR + 4] = (uint8_t)((top + 1 - 128) >> 32);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D snapshot ends 4 bytes below the top");
  two_desc(desc, 17, 12, 12, 0, -16384, 128, 1);
  put32(desc + EJ_D_ADDR, (int64_t)((top + 1 - 128) & 0xffffffffu));
  desc[EJ_D_ADDR + 4] = (uint8_t)((top + 1 - 128) >> 32);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D 32 channels end at the top");
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  put32(desc + EJ_D_ADDR, (int64_t)((top + 1 - 64) & 0xffffffffu));
  desc[EJ_D_ADDR + 4] = (uint8_t)((top + 1 - 64) >> 32);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D snapshot past the top at 2^40 - 64");
  desc[EJ_D_MY] = 0;
  put32(desc + EJ_D_START_Y, 0);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "1-D snapshot of 16 channels at 2^40 - 64");
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  put32(desc + EJ_D_ADDR, (int64_t)((top + 1 - 128 - 0x2000) & 0xffffffffu));
  desc[EJ_D_ADDR + 4] = (uint8_t)((top + 1 - 128 - 0x2000) >> 32);
  desc[EJ_D_NX] = 2;
  put32(desc + EJ_D_STRIDE, 0x1000);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D last snapshot below the top");
  put32(desc + EJ_D_STRIDE, 0x1030);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D last snapshot past the top");
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 1);
  put32(desc + EJ_D_ADDR, 0x2000);
  desc[EJ_D_NX] = 2;
  put32(desc + EJ_D_STRIDE, -0x1000);
  check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D last snapshot at 0");
  put32(desc + EJ_D_STRIDE, -0x1010);
  check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "2-D last snapshot below 0");

  /* bytes 28 to 31 belong to the y arm */
  for (n = EJ_D_START_Y; n < 32; n++) {
    make_desc(desc, 16, 12, 2, -16384, 128, 256, 1);
    desc[n] = 1;
    check(two_code(cfg, 16, desc) == EJ_CODE_MALFORMED, "1-D with a y grid byte");
    desc[EJ_D_MY] = 12;
    check(two_code(cfg, 16, desc) == EJ_CODE_OK, "2-D with a y grid byte");
  }

  /* a release 1.1 descriptor does not read Y_ARM */
  memset(snap, 0, sizeof(snap));
  for (n = 0; n < 128; n++)
    snap[n] = (uint8_t)(n * 37 + 11);
  make_desc(desc, 16, 8, 0, -16384, 128, 256, 0x11);
  cfg[EJ_CFG_Y_ARM] = 0;
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
  cfg[EJ_CFG_Y_ARM] = 29;
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec_ly);
  check(memcmp(rec, rec_ly, 64) == 0 && rec_code(rec) == EJ_CODE_OK && !(rec[EJ_R_STATUS] & 0x88),
        "1-D record whatever Y_ARM holds");

  /* a malformed 2-D job holds only the tag and the code */
  two_desc(desc, 16, 12, 12, 0, -16384, 128, 0xbeef);
  cfg[EJ_CFG_Y_ARM] = 11;
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
  for (n = 5; n < 64 && rec[n] == 0; n++)
    ;
  check(rec_tag(rec) == 0xbeef && rec[EJ_R_STATUS] == EJ_CODE_MALFORMED && n == 64, "2-D malformed record");
  cfg[EJ_CFG_Y_ARM] = 16;
  ej_model_job(cfg, desc, snap, 0, 0, 0, 1, rec);
  check(rec[EJ_R_STATUS] == EJ_CODE_SNAP_ERROR, "2-D snapshot error record");
}

/* sources at (u, v): x element i is channel i and y element j is channel l - 1 + j */
static void make_snapshot_two(int l, int ly, int sources, const double *u, const double *v, const double *gain,
                              const double *phase_in, double snr_db, uint8_t *snap)
{
  const double pi = 3.14159265358979323846;
  double amplitude = 6000.0;
  double noise = amplitude * pow(10.0, -snr_db / 20.0) / sqrt(2.0);
  double phase[4];
  int ch;
  int src;

  for (src = 0; src < sources; src++)
    phase[src] = phase_in ? phase_in[src] : 2.0 * pi * (rng() / 4294967296.0);
  memset(snap, 0, 128);
  for (ch = 0; ch < l + ly - 1; ch++) {
    double re = noise * gauss();
    double im = noise * gauss();
    long code_re;
    long code_im;
    for (src = 0; src < sources; src++) {
      double path = ch < l ? ch * u[src] : (ch - l + 1) * v[src];
      re += gain[src] * amplitude * cos(pi * path + phase[src]);
      im += gain[src] * amplitude * sin(pi * path + phase[src]);
    }
    code_re = lround(re);
    code_im = lround(im);
    code_re = code_re > 32767 ? 32767 : (code_re < -32768 ? -32768 : code_re);
    code_im = code_im > 32767 ? 32767 : (code_im < -32768 ? -32768 : code_im);
    put16(snap + 4 * ch, (int)code_re);
    put16(snap + 4 * ch + 2, (int)code_im);
  }
}

struct arm_view {
  int32_t snap_prep[EJ_MODEL_PREP_WORDS];
  int32_t a_in[EJ_N * EJ_N];
  int32_t a_out[EJ_N * EJ_N];
  int32_t v_out[EJ_N * EJ_N];
  int32_t eig[EJ_N];
  int32_t idx[EJ_N];
  int trace;
  int blk_exp;
  int sweeps;
};

static void arm_trace(int arm, struct arm_view *view)
{
  ej_model_job_trace_arm(arm, view->snap_prep, view->a_in, view->a_out, view->v_out, view->eig, view->idx,
                         &view->trace, &view->blk_exp, &view->sweeps);
}

static int same_arm(const struct arm_view *a, const struct arm_view *b)
{
  return memcmp(a->snap_prep, b->snap_prep, sizeof(a->snap_prep)) == 0 &&
         memcmp(a->a_in, b->a_in, sizeof(a->a_in)) == 0 && memcmp(a->a_out, b->a_out, sizeof(a->a_out)) == 0 &&
         memcmp(a->v_out, b->v_out, sizeof(a->v_out)) == 0 && memcmp(a->eig, b->eig, sizeof(a->eig)) == 0 &&
         memcmp(a->idx, b->idx, sizeof(a->idx)) == 0 && a->trace == b->trace && a->blk_exp == b->blk_exp &&
         a->sweeps == b->sweeps;
}

static uint32_t rec32(const uint8_t *rec, int offset)
{
  return (uint32_t)rec[offset] | ((uint32_t)rec[offset + 1] << 8) | ((uint32_t)rec[offset + 2] << 16) |
         ((uint32_t)rec[offset + 3] << 24);
}

/* the 1-D jobs of the two arms, with the y arm's map entries and gains moved to channels 0 .. ly - 1 */
struct arm_jobs {
  uint8_t rec[2][64];
  struct arm_view view[2];
};

static void run_arms_1d(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, struct arm_jobs *out)
{
  static uint8_t snap_arm[EJ_MODEL_SNAP_BYTES];
  int32_t cfg_arm[EJ_CFG_WORDS];
  uint8_t desc_arm[32];
  int l = desc[EJ_D_L];
  int ly = cfg[EJ_CFG_Y_ARM];
  int arm;

  for (arm = 0; arm < 2; arm++) {
    int count = arm ? ly : l;
    int set;
    int n;
    int j;

    memcpy(cfg_arm, cfg, sizeof(cfg_arm));
    memset(snap_arm, 0, sizeof(snap_arm));
    for (j = 0; j < count; j++) {
      int channel = (arm && j > 0) ? l - 1 + j : j;
      cfg_arm[EJ_CFG_CHMAP + j] = j;
      for (set = 0; set < EJ_CAL_SETS; set++)
        cfg_arm[EJ_CFG_CAL + EJ_CH_MAX * set + j] = cfg[EJ_CFG_CAL + EJ_CH_MAX * set + channel];
      for (n = 0; n < EJ_SNAPS_MAX; n++)
        memcpy(snap_arm + 128 * n + 4 * j, snap + 128 * n + 4 * cfg[EJ_CFG_CHMAP + channel], 4);
    }
    memcpy(desc_arm, desc, 32);
    desc_arm[EJ_D_MY] = 0;
    memset(desc_arm + EJ_D_START_Y, 0, 4);
    if (arm) {
      desc_arm[EJ_D_L] = (uint8_t)ly;
      desc_arm[EJ_D_M] = desc[EJ_D_MY];
      memcpy(desc_arm + EJ_D_START, desc + EJ_D_START_Y, 4);
    }
    /* a 2-D arm takes K as a limit, a 1-D job as an override */
    desc_arm[EJ_D_K] = 0;
    ej_model_job(cfg_arm, desc_arm, snap_arm, 0, 0, 0, 0, out->rec[arm]);
    if (desc[EJ_D_K] != 0 && out->rec[arm][EJ_R_K] > desc[EJ_D_K]) {
      desc_arm[EJ_D_K] = desc[EJ_D_K];
      ej_model_job(cfg_arm, desc_arm, snap_arm, 0, 0, 0, 0, out->rec[arm]);
    }
    arm_trace(arm, &out->view[arm]);
  }
}

static int rec_has_angle(const uint8_t *rec, int16_t angle)
{
  int n;
  for (n = 0; n < rec[EJ_R_K]; n++)
    if (rec16(rec, EJ_R_ANGLE + 2 * n) == angle && (rec16(rec, EJ_R_PEAKM + 2 * n) != 0))
      return 1;
  return 0;
}

/* each arm of a 2-D job is the 1-D job of its channels, bit for bit */
static int check_two_arms(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, uint8_t *rec)
{
  struct arm_jobs arms;
  struct arm_view view[2];
  int status;
  int k;
  int n;
  int ok = 1;

  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
  arm_trace(0, &view[0]);
  arm_trace(1, &view[1]);
  run_arms_1d(cfg, desc, snap, &arms);
  status = rec[EJ_R_STATUS];
  k = rec[EJ_R_K];

  if ((status & 0x87) != 0x80)
    return 0;
  ok &= same_arm(&view[0], &arms.view[0]);
  ok &= rec[EJ_R_SWEEPS] == arms.rec[0][EJ_R_SWEEPS] && rec[EJ_R_EXP] == arms.rec[0][EJ_R_EXP] &&
        rec32(rec, EJ_R_NOISE) == rec32(arms.rec[0], EJ_R_NOISE);
  if (arms.rec[0][EJ_R_STATUS] & (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL))) {
    for (n = 36; n < 64; n++)
      ok &= rec[n] == 0;
    return ok && k == 0 && (status & 0x70) == (arms.rec[0][EJ_R_STATUS] & 0x70);
  }
  ok &= same_arm(&view[1], &arms.view[1]);
  ok &= rec[EJ_R_SWEEPS_Y] == arms.rec[1][EJ_R_SWEEPS] && (int8_t)rec[EJ_R_EXP_Y] == (int8_t)arms.rec[1][EJ_R_EXP] &&
        rec32(rec, EJ_R_NOISE_Y) == rec32(arms.rec[1], EJ_R_NOISE);
  ok &= rec32(rec, EJ_R_SAT) >= rec32(arms.rec[0], EJ_R_SAT) + rec32(arms.rec[1], EJ_R_SAT) ||
        rec32(rec, EJ_R_SAT) == 0xffff;
  ok &= (status & 0x70 & ~(1 << (EJ_ST_FLAG_LSB + EJ_FLAG_FEWER_PEAKS))) ==
        ((arms.rec[0][EJ_R_STATUS] | arms.rec[1][EJ_R_STATUS]) & 0x70 &
         ~(1 << (EJ_ST_FLAG_LSB + EJ_FLAG_FEWER_PEAKS)));
  for (n = 0; n < k; n++)
    ok &= rec_has_angle(arms.rec[0], rec16(rec, EJ_R_ANGLE + 2 * n)) &&
          rec_has_angle(arms.rec[1], rec16(rec, EJ_R_ANGLE_Y + 2 * n));
  for (n = k; n < EJ_K_MAX; n++)
    ok &= rec16(rec, EJ_R_ANGLE + 2 * n) == 0 && rec16(rec, EJ_R_PEAKM + 2 * n) == 0 &&
          rec[EJ_R_PEAKE + n] == 0 && rec16(rec, EJ_R_ANGLE_Y + 2 * n) == 0;
  ok &= rec[38] == 0 && rec[39] == 0;
  for (n = 52; n < 64; n++)
    ok &= rec[n] == 0;
  return ok;
}

static void test_two_arms(void)
{
  static const int shapes[][4] = {
    {16, 12, 16, 12}, {17, 12, 16, 12}, {18, 8, 15, 8}, {19, 16, 14, 14}, {4, 4, 29, 16},
    {32, 16, 1, 4}, {20, 9, 13, 7}, {12, 5, 21, 16}, {8, 8, 8, 8}, {23, 11, 10, 10},
  };
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  struct arm_jobs arms;
  int shape;
  int trial;
  int n;

  for (shape = 0; shape < (int)(sizeof(shapes) / sizeof(shapes[0])); shape++) {
    int l = shapes[shape][0];
    int m = shapes[shape][1];
    int ly = shapes[shape][2];
    int my = shapes[shape][3];
    if (ly < my)
      continue;
    for (trial = 0; trial < 6; trial++) {
      double u[4];
      double v[4];
      double gain[4] = {1.0, 0.8, 0.6, 0.5};
      int sources = 1 + trial % 3;
      int nx = trial % 4;
      int src;
      int ch;

      default_cfg(cfg);
      cfg[EJ_CFG_Y_ARM] = ly;
      cfg[EJ_CFG_LOAD] = trial % 2 ? 0 : 8;
      if (trial >= 3) {
        for (ch = 0; ch < EJ_CH_MAX; ch++) {
          cfg[EJ_CFG_CHMAP + ch] = (l + ly - 2 - ch) >= 0 ? l + ly - 2 - ch : ch;
          cfg[EJ_CFG_CAL + EJ_CH_MAX * 1 + ch] = (int32_t)((rng() % 2000 + 15000) | ((rng() % 4000) << 16));
        }
      }
      for (src = 0; src < sources; src++) {
        u[src] = -0.8 + 1.6 * (rng() / 4294967296.0);
        v[src] = -0.8 + 1.6 * (rng() / 4294967296.0);
      }
      memset(snap, 0, sizeof(snap));
      for (n = 0; n <= nx; n++)
        make_snapshot_two(l, ly, sources, u, v, gain, NULL, 25.0, snap + 128 * n);
      if (trial >= 3) {
        /* the map reverses the channels, so reverse the snapshot to keep the geometry */
        uint8_t copy[EJ_MODEL_SNAP_BYTES];
        memcpy(copy, snap, sizeof(copy));
        for (n = 0; n <= nx; n++)
          for (ch = 0; ch < l + ly - 1; ch++)
            memcpy(snap + 128 * n + 4 * (l + ly - 2 - ch), copy + 128 * n + 4 * ch, 4);
      }
      two_desc(desc, l, m, my, trial == 5 ? 1 : 0, -32768 + 64, 128, 0x2d00 + (uint32_t)trial);
      put16(desc + EJ_D_START, -32768 + 128);
      put16(desc + EJ_D_COUNT, 511);
      desc[EJ_D_NX] = (uint8_t)nx;
      put32(desc + EJ_D_STRIDE, 128);
      desc[EJ_D_CALSET] = trial >= 3 ? 1 : 0;
      check(desc_code(cfg, desc) == EJ_CODE_OK, "2-D arm job valid");
      check(check_two_arms(cfg, desc, snap, rec), "2-D arms equal the 1-D jobs of their channels");
    }
  }

  /* a weak x arm keeps its own exponent: channels 16 to 30 at -32768, the x arm zero but channel 8 at 1 */
  default_cfg(cfg);
  cfg[EJ_CFG_Y_ARM] = 16;
  memset(snap, 0, sizeof(snap));
  for (n = 16; n < 31; n++) {
    put16(snap + 4 * n, -32768);
    put16(snap + 4 * n + 2, -32768);
  }
  put16(snap + 4 * 8, 1);
  two_desc(desc, 16, 12, 12, 0, -32768, 128, 0x2d10);
  put16(desc + EJ_D_START, -32768);
  put16(desc + EJ_D_COUNT, 512);
  check(check_two_arms(cfg, desc, snap, rec), "2-D weak x arm against the 1-D jobs");
  run_arms_1d(cfg, desc, snap, &arms);
  check((int8_t)rec[EJ_R_EXP] == (int8_t)arms.rec[0][EJ_R_EXP] && (int8_t)rec[EJ_R_EXP_Y] - (int8_t)rec[EJ_R_EXP] >= 30 &&
        !(rec[EJ_R_STATUS] & (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL))), "2-D weak x arm has its own exponent");

  /* every input at -32768 */
  for (n = 0; n < 256; n++)
    put16(snap + 2 * n, -32768);
  check(check_two_arms(cfg, desc, snap, rec), "2-D every input at -32768");

  /* no signal on the x arm ends the job with arm 0 */
  memset(snap, 0, sizeof(snap));
  for (n = 16; n < 31; n++)
    put16(snap + 4 * n, 3000 - 100 * n);
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
  check(rec[EJ_R_STATUS] == ((1 << EJ_ST_TWO_D_BIT) | (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL))) &&
        rec_tag(rec) == 0x2d10, "2-D zero x arm status");
  for (n = 5; n < 64 && rec[n] == 0; n++)
    ;
  check(n == 64, "2-D zero x arm leaves every field zero");

  /* no signal on the y arm: both arms' fields and no pair */
  memset(snap, 0, sizeof(snap));
  for (n = 1; n < 16; n++)
    put16(snap + 4 * n, 3000 - 100 * n);
  check(check_two_arms(cfg, desc, snap, rec), "2-D zero y arm against the 1-D jobs");
  check((rec[EJ_R_STATUS] & 0x4f) == 0x40 && rec[EJ_R_K] == 0 && rec[EJ_R_SWEEPS] != 0 && rec[EJ_R_SWEEPS_Y] == 0 &&
        rec[EJ_R_EXP_Y] == 0 && rec32(rec, EJ_R_NOISE_Y) == 0, "2-D zero y arm record");
}

/* mdl takes a non-zero KREQ of a 2-D arm as a limit */
static void test_two_mdl(void)
{
  static struct ej_job job;
  int kreq;
  int n;

  for (kreq = 0; kreq <= 3; kreq++) {
    int k_1d;
    int k_est;
    memset(&job, 0, sizeof(job));
    job.desc.m = 8;
    job.desc.l = 16;
    for (n = 0; n < 8; n++)
      job.eig[n] = n < 2 ? 2000000 : 1000 + n;
    job.desc.k = 0;
    ej_mdl(&job);
    k_est = job.k;
    job.desc.k = kreq;
    ej_mdl(&job);
    k_1d = job.k;
    job.desc.my = 4;
    ej_mdl(&job);
    check(k_est == 2 && k_1d == (kreq ? kreq : 2), "1-D mdl estimate and override");
    check(job.k == (kreq && kreq < k_est ? kreq : k_est), "2-D mdl limit");
  }
}

/* the injection is taken by arm 0 of a 2-D job */
static void test_two_store(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t plain[64];
  uint8_t rec[64];
  uint32_t fault_a = (1u << EJ_STORE_FAULT_VALID) | (EJ_MS_PHASE_APASS << EJ_STORE_FAULT_PHASE_LSB);
  uint32_t fault_v =
      (1u << EJ_STORE_FAULT_VALID) | (1u << EJ_STORE_FAULT_FIELD) | (EJ_MS_PHASE_VPASS << EJ_STORE_FAULT_PHASE_LSB);
  uint32_t fault;
  double u = 0.2;
  double v = -0.3;
  double gain = 1.0;
  int taken;
  int count;
  int n;

  default_cfg(cfg);
  cfg[EJ_CFG_Y_ARM] = 16;
  memset(snap, 0, sizeof(snap));
  make_snapshot_two(16, 16, 1, &u, &v, &gain, NULL, 30.0, snap);

  /* arm 0 of m = 6 fails, whatever my is */
  two_desc(desc, 16, 6, 12, 0, -16384, 128, 0x5700);
  store_job(cfg, desc, snap, 0, 0, 0, plain, &taken, &fault, &count);
  check(taken == 0 && fault == 0 && count == 0 && (plain[EJ_R_STATUS] & 0x87) == 0x80, "2-D without injection");
  store_job(cfg, desc, snap, 0, 0, 1 << EJ_INJ_A, rec, &taken, &fault, &count);
  check(taken == 1 && fault == fault_a && count == 6 && bare_store_error(rec, 0x5700), "2-D injection of A");
  store_job(cfg, desc, snap, 0, 0, 1 << EJ_INJ_V, rec, &taken, &fault, &count);
  check(taken == 1 && fault == fault_v && count == 6 && bare_store_error(rec, 0x5700), "2-D injection of V");
  store_job(cfg, desc, snap, 0, 0, 3, rec, &taken, &fault, &count);
  check(taken == 1 && fault == fault_a && count == 6 && bare_store_error(rec, 0x5700), "2-D injection of both");
  two_desc(desc, 16, 12, 6, 0, -16384, 128, 0x5701);
  store_job(cfg, desc, snap, 0, 0, 1 << EJ_INJ_A, rec, &taken, &fault, &count);
  check(taken == 1 && fault == fault_a && count == 24 && bare_store_error(rec, 0x5701), "2-D injection counts arm 0");

  /* jobs that are not computed leave it pending */
  store_job(cfg, desc, snap, 0, 1, 1 << EJ_INJ_A, rec, &taken, &fault, &count);
  check(taken == 0 && fault == 0 && rec[EJ_R_STATUS] == EJ_CODE_SNAP_ERROR, "2-D snapshot error leaves it pending");
  cfg[EJ_CFG_Y_ARM] = 5;
  store_job(cfg, desc, snap, 0, 0, 1 << EJ_INJ_A, rec, &taken, &fault, &count);
  check(taken == 0 && fault == 0 && rec[EJ_R_STATUS] == EJ_CODE_MALFORMED, "2-D malformed leaves it pending");
  cfg[EJ_CFG_Y_ARM] = 16;

  /* a zero x arm takes it and checks no word, a zero y arm does not save the job */
  memset(snap, 0, sizeof(snap));
  for (n = 16; n < 31; n++)
    put16(snap + 4 * n, 1000 + n);
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, plain);
  store_job(cfg, desc, snap, 0, 0, 1 << EJ_INJ_A, rec, &taken, &fault, &count);
  check(taken == 1 && fault == 0 && count == 0 && memcmp(rec, plain, 64) == 0 &&
        (rec[EJ_R_STATUS] & (1 << (EJ_ST_FLAG_LSB + EJ_FLAG_ZERO_SIGNAL))), "2-D zero x arm takes the injection");
  memset(snap, 0, sizeof(snap));
  for (n = 1; n < 16; n++)
    put16(snap + 4 * n, 1000 + n);
  store_job(cfg, desc, snap, 0, 0, 1 << EJ_INJ_V, rec, &taken, &fault, &count);
  check(taken == 1 && fault == fault_v && count == 24 && bare_store_error(rec, 0x5701),
        "2-D zero y arm, the x arm finds the error");
}

/* map search against a plain enumeration: the highest score, then the smallest map */
static void brute_map(int f_long, int f_short, int l_long, int l_short, int64_t pair_sum[EJ_K_MAX][EJ_K_MAX],
                      int64_t group_sum[EJ_K_MAX][EJ_K_MAX], int *best)
{
  int64_t best_score = INT64_MIN;
  int map[EJ_K_MAX] = {0, 0, 0, 0};
  int more = 1;
  int i;
  int j;

  while (more) {
    int onto = 1;
    for (j = 0; j < f_short; j++) {
      int hit = 0;
      for (i = 0; i < f_long; i++)
        hit |= map[i] == j;
      onto &= hit;
    }
    if (onto) {
      int64_t score = 0;
      int earlier = 0;
      for (i = 0; i < f_long; i++) {
        score += (int64_t)l_long * pair_sum[i][map[i]];
        for (j = i + 1; j < f_long; j++)
          if (map[i] == map[j])
            score -= (int64_t)l_short * group_sum[i][j];
      }
      for (i = 0; i < f_long && map[i] == best[i]; i++)
        ;
      earlier = i < f_long && map[i] < best[i];
      if (score > best_score || (score == best_score && earlier)) {
        best_score = score;
        memcpy(best, map, sizeof(map));
      }
    }
    for (i = f_long - 1; i >= 0; i--) {
      if (++map[i] < f_short)
        break;
      map[i] = 0;
    }
    more = i >= 0;
  }
}

static int map_is(const int *map, int a, int b, int c, int d, int count)
{
  int want[4];
  int i;
  want[0] = a;
  want[1] = b;
  want[2] = c;
  want[3] = d;
  for (i = 0; i < count; i++)
    if (map[i] != want[i])
      return 0;
  return 1;
}

static void test_pair_map(void)
{
  static const int firsts[][6] = {
    {1, 1, 0, 0, 0, 0}, {2, 2, 0, 1, 0, 0}, {3, 3, 0, 1, 2, 0}, {4, 4, 0, 1, 2, 3}, {2, 1, 0, 0, 0, 0},
    {3, 2, 0, 0, 1, 0}, {4, 3, 0, 0, 1, 2}, {4, 2, 0, 0, 0, 1}, {3, 1, 0, 0, 0, 0}, {4, 1, 0, 0, 0, 0},
  };
  int64_t pair_sum[EJ_K_MAX][EJ_K_MAX];
  int64_t group_sum[EJ_K_MAX][EJ_K_MAX];
  int best[EJ_K_MAX];
  int want[EJ_K_MAX];
  int trial;
  int i;
  int j;
  int same = 0;

  /* every score equal: the first onto map */
  memset(group_sum, 0, sizeof(group_sum));
  for (trial = 0; trial < (int)(sizeof(firsts) / sizeof(firsts[0])); trial++) {
    for (i = 0; i < EJ_K_MAX; i++)
      for (j = 0; j < EJ_K_MAX; j++)
        pair_sum[i][j] = 7;
    ej_pair_map(firsts[trial][0], firsts[trial][1], 16, 16, pair_sum, group_sum, best);
    if (firsts[trial][0] == firsts[trial][1]) {
      check(map_is(best, firsts[trial][2], firsts[trial][3], firsts[trial][4], firsts[trial][5], firsts[trial][0]),
            "pair map tie goes to the first permutation");
    } else {
      /* G is zero, so a map that sends more angles to one short-arm angle scores the same */
      check(map_is(best, firsts[trial][2], firsts[trial][3], firsts[trial][4], firsts[trial][5], firsts[trial][0]),
            "pair map tie goes to the first onto map");
    }
  }

  /* two best permutations: the earlier stays, a later one wins only when greater */
  memset(pair_sum, 0, sizeof(pair_sum));
  pair_sum[0][0] = pair_sum[0][1] = pair_sum[1][0] = pair_sum[1][1] = pair_sum[2][2] = 1;
  ej_pair_map(3, 3, 16, 16, pair_sum, group_sum, best);
  check(map_is(best, 0, 1, 2, 0, 3), "pair map equal best keeps the earlier");
  pair_sum[0][0] = 0;
  pair_sum[1][1] = 0;
  ej_pair_map(3, 3, 16, 16, pair_sum, group_sum, best);
  check(map_is(best, 1, 0, 2, 0, 3), "pair map later greater wins");
  pair_sum[2][2] = -5;
  pair_sum[2][0] = 3;
  ej_pair_map(3, 3, 16, 16, pair_sum, group_sum, best);
  check(map_is(best, 1, 2, 0, 0, 3), "pair map negative sums");

  /* G takes away what two long-arm angles share */
  memset(pair_sum, 0, sizeof(pair_sum));
  pair_sum[0][0] = 10;
  pair_sum[1][0] = 10;
  pair_sum[2][1] = 10;
  ej_pair_map(3, 2, 16, 16, pair_sum, group_sum, best);
  check(map_is(best, 0, 0, 1, 0, 3), "pair map without G");
  group_sum[0][1] = 25;
  ej_pair_map(3, 2, 16, 16, pair_sum, group_sum, best);
  check(map_is(best, 0, 1, 1, 0, 3), "pair map with G, the first of two equal maps");

  /* the arm lengths weigh P against G */
  memset(pair_sum, 0, sizeof(pair_sum));
  memset(group_sum, 0, sizeof(group_sum));
  pair_sum[0][0] = 10;
  pair_sum[1][0] = 10;
  pair_sum[1][1] = 4;
  pair_sum[2][1] = 10;
  group_sum[0][1] = 20;
  ej_pair_map(3, 2, 16, 4, pair_sum, group_sum, best);
  check(map_is(best, 0, 0, 1, 0, 3), "pair map long arm of 16 against 4");
  ej_pair_map(3, 2, 4, 16, pair_sum, group_sum, best);
  check(map_is(best, 0, 1, 1, 0, 3), "pair map long arm of 4 against 16");

  /* against the plain enumeration, with small values so that ties are common */
  for (trial = 0; trial < 4000; trial++) {
    int f_short = 1 + (int)(rng() % 4);
    int f_long = f_short + (int)(rng() % (5 - f_short));
    int l_long = 4 + (int)(rng() % 26);
    int l_short = 4 + (int)(rng() % 26);
    int spread = trial % 2 ? 3 : 1 << 20;
    for (i = 0; i < EJ_K_MAX; i++)
      for (j = 0; j < EJ_K_MAX; j++) {
        pair_sum[i][j] = (int64_t)(rng() % (2 * spread + 1)) - spread;
        group_sum[i][j] = (int64_t)(rng() % (2 * spread + 1)) - spread;
      }
    if (trial % 4 == 1)
      l_short = l_long;
    for (i = 0; i < EJ_K_MAX; i++)
      want[i] = EJ_K_MAX;
    brute_map(f_long, f_short, l_long, l_short, pair_sum, group_sum, want);
    ej_pair_map(f_long, f_short, l_long, l_short, pair_sum, group_sum, best);
    same += map_is(best, want[0], want[1], want[2], want[3], f_long);
  }
  check(same == 4000, "pair map against the plain enumeration");
}

/* pairs of a record against the true (u, v), each source once */
static int pairs_match(const uint8_t *rec, int sources, const double *u, const double *v, double tolerance)
{
  int taken = 0;
  int q;
  int src;

  if (rec[EJ_R_K] != sources)
    return 0;
  for (q = 0; q < sources; q++) {
    double ru = rec16(rec, EJ_R_ANGLE + 2 * q) / 32768.0;
    double rv = rec16(rec, EJ_R_ANGLE_Y + 2 * q) / 32768.0;
    for (src = 0; src < sources; src++)
      if (!(taken & (1 << src)) && fabs(ru - u[src]) < tolerance && fabs(rv - v[src]) < tolerance)
        break;
    if (src == sources)
      return 0;
    taken |= 1 << src;
  }
  return 1;
}

static double pair_power(const uint8_t *rec, int q)
{
  return (uint16_t)rec16(rec, EJ_R_PEAKM + 2 * q) * ldexp(1.0, (int8_t)rec[EJ_R_PEAKE + q] - 15);
}

static int powers_ordered(const uint8_t *rec)
{
  int q;
  for (q = 1; q < rec[EJ_R_K]; q++)
    if (pair_power(rec, q) > pair_power(rec, q - 1))
      return 0;
  for (q = 0; q < rec[EJ_R_K]; q++)
    if (!(rec[EJ_R_PEAKM + 2 * q + 1] & 0x80))
      return 0;
  return 1;
}

static struct ej_job pair_job;
static struct ej_job pair_arms[2];

/* the same pairing in float64 from the raw samples and the arms' angle codes, compared as a set of pairs */
static int float_pairs_agree(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, const struct ej_job *job)
{
  const double pi = 3.14159265358979323846;
  double beam_re[2][EJ_K_MAX];
  double beam_im[2][EJ_K_MAX];
  double pair_sum[EJ_K_MAX][EJ_K_MAX];
  double group_sum[EJ_K_MAX][EJ_K_MAX];
  double best_score = 0.0;
  int best[EJ_K_MAX];
  int found[2];
  int length[2];
  int l = desc[EJ_D_L];
  int nx = desc[EJ_D_NX];
  int long_arm;
  int f_long;
  int f_short;
  int candidates = 1;
  int candidate;
  int first = 1;
  int arm;
  int n;
  int i;
  int j;
  int q;

  found[0] = job->arm[0].found;
  found[1] = job->arm[1].found;
  length[0] = l;
  length[1] = cfg[EJ_CFG_Y_ARM];
  if (found[0] == 0 || found[1] == 0)
    return job->k == 0;
  long_arm = found[0] >= found[1] ? 0 : 1;
  f_long = found[long_arm];
  f_short = found[1 - long_arm];

  memset(pair_sum, 0, sizeof(pair_sum));
  memset(group_sum, 0, sizeof(group_sum));
  for (n = 0; n <= nx; n++) {
    for (arm = 0; arm < 2; arm++)
      for (i = 0; i < found[arm]; i++) {
        double sine = job->arm[arm].angle[i] / 32768.0;
        int e;
        beam_re[arm][i] = 0.0;
        beam_im[arm][i] = 0.0;
        for (e = 0; e < length[arm]; e++) {
          int ch = (arm == 0 || e == 0) ? e : l - 1 + e;
          int source = cfg[EJ_CFG_CHMAP + ch];
          uint32_t word = (uint32_t)cfg[EJ_CFG_CAL + EJ_CH_MAX * desc[EJ_D_CALSET] + ch];
          double gain_re = (int16_t)(word & 0xffff);
          double gain_im = (int16_t)(word >> 16);
          double raw_re = ref_get(snap, n, source, 0);
          double raw_im = ref_get(snap, n, source, 1);
          double x_re = raw_re * gain_re - raw_im * gain_im;
          double x_im = raw_re * gain_im + raw_im * gain_re;
          double c = cos(pi * e * sine);
          double s = sin(pi * e * sine);
          beam_re[arm][i] += c * x_re + s * x_im;
          beam_im[arm][i] += c * x_im - s * x_re;
        }
      }
    for (i = 0; i < found[0]; i++)
      for (j = 0; j < found[1]; j++)
        pair_sum[i][j] += beam_re[0][i] * beam_re[1][j] + beam_im[0][i] * beam_im[1][j];
    for (i = 0; i < f_long; i++)
      for (j = i + 1; j < f_long; j++)
        group_sum[i][j] += beam_re[long_arm][i] * beam_re[long_arm][j] + beam_im[long_arm][i] * beam_im[long_arm][j];
  }

  for (i = 0; i < f_long; i++)
    candidates *= f_short;
  for (candidate = 0; candidate < candidates; candidate++) {
    int map[EJ_K_MAX];
    int used = 0;
    int digits = candidate;
    double score = 0.0;
    for (i = f_long - 1; i >= 0; i--) {
      map[i] = digits % f_short;
      digits /= f_short;
      used |= 1 << map[i];
    }
    if (used != (1 << f_short) - 1)
      continue;
    for (i = 0; i < f_long; i++) {
      score += length[long_arm] * (long_arm ? pair_sum[map[i]][i] : pair_sum[i][map[i]]);
      for (j = i + 1; j < f_long; j++)
        if (map[i] == map[j])
          score -= length[1 - long_arm] * group_sum[i][j];
    }
    if (first || score > best_score) {
      first = 0;
      best_score = score;
      memcpy(best, map, sizeof(map));
    }
  }

  if (job->k != f_long)
    return 0;
  for (i = 0; i < f_long; i++) {
    int32_t u = job->arm[0].angle[long_arm ? best[i] : i];
    int32_t v = job->arm[1].angle[long_arm ? i : best[i]];
    for (q = 0; q < f_long && !(job->angle[q] == u && job->angle_y[q] == v); q++)
      ;
    if (q == f_long)
      return 0;
  }
  return 1;
}

/* the unit entry points of an arm's back end and of pairing give the job's own results */
static int entry_points_agree(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap)
{
  struct arm_view view;
  uint8_t rec[64];
  int32_t eig_out[4];
  int32_t eigidx[4];
  int32_t angle[4];
  int32_t angle_y[4];
  int32_t peakm[4];
  int32_t peake[4];
  int64_t pair_sum[16];
  int64_t group_sum[16];
  int k;
  int noise;
  int flags;
  int found;
  int weak;
  int ok = 1;
  int arm;
  int n;

  ej_job_run(&pair_job, pair_arms, cfg, desc, snap, 0, 0, 0, 0);
  ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
  for (arm = 0; arm < 2; arm++) {
    const struct ej_job *own = &pair_arms[arm];
    if (pair_job.arm[0].flags & (1 << EJ_FLAG_ZERO_SIGNAL))
      break;
    arm_trace(arm, &view);
    ej_model_back_arm(own->desc.m, own->desc.l, own->desc.nx, own->desc.k, arm ? desc[EJ_D_M] : desc[EJ_D_MY],
                      own->flags & (1 << EJ_FLAG_ZERO_SIGNAL), own->desc.start, own->desc.step, own->desc.count,
                      view.eig, view.idx, view.v_out, &k, &noise, eig_out, eigidx, angle, peakm, peake, &flags,
                      &found);
    ok &= k == own->k && noise == own->noise && found == own->found &&
          (flags & 0x2) == (own->flags & 0x2) && memcmp(angle, own->angle, sizeof(angle)) == 0;
  }
  if (pair_job.arm[0].found && pair_job.arm[1].found && !(pair_job.flags & (1 << EJ_FLAG_ZERO_SIGNAL))) {
    arm_trace(2, &view);
    ej_model_pair(desc[EJ_D_L], cfg[EJ_CFG_Y_ARM], desc[EJ_D_NX], 2 * pair_job.shift[EJ_LAYOUT_JOB] + 12,
                  pair_job.arm[0].found, pair_job.arm[0].angle, pair_job.arm[1].found, pair_job.arm[1].angle,
                  view.snap_prep, &k, angle, angle_y, peakm, peake, &weak, pair_sum, group_sum);
    ok &= k == rec[EJ_R_K] && weak == ((rec[EJ_R_STATUS] >> EJ_ST_WEAK_PAIR_BIT) & 1);
    for (n = 0; n < EJ_K_MAX; n++)
      ok &= angle[n] == rec16(rec, EJ_R_ANGLE + 2 * n) && angle_y[n] == rec16(rec, EJ_R_ANGLE_Y + 2 * n) &&
            peakm[n] == (uint16_t)rec16(rec, EJ_R_PEAKM + 2 * n) && peake[n] == (int8_t)rec[EJ_R_PEAKE + n];
    for (n = 0; n < 16; n++)
      ok &= pair_sum[n] == pair_job.pair_sum[n / 4][n % 4] && group_sum[n] == pair_job.group_sum[n / 4][n % 4];
  }
  return ok;
}

static void test_pair_jobs(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  double gain[4] = {1.0, 1.0, 1.0, 1.0};
  int right = 0;
  int right_three = 0;
  int three_arms = 0;
  int agree = 0;
  int shapes[3] = {0, 0, 0};
  int onto_four_three = 0;
  int trial;
  int n;

  default_cfg(cfg);
  cfg[EJ_CFG_Y_ARM] = 16;

  /* two and three sources at known (u, v) */
  for (trial = 0; trial < 60; trial++) {
    double u[4];
    double v[4];
    int sources = 2 + trial % 2;
    int nx = trial % 3 == 0 ? 0 : 3;
    int src;
    int other;
    for (src = 0; src < sources; src++) {
      int apart;
      do {
        u[src] = -0.7 + 1.4 * (rng() / 4294967296.0);
        v[src] = -0.7 + 1.4 * (rng() / 4294967296.0);
        apart = 1;
        for (other = 0; other < src; other++)
          apart &= fabs(u[src] - u[other]) > 0.3 && fabs(v[src] - v[other]) > 0.3;
      } while (!apart);
    }
    memset(snap, 0, sizeof(snap));
    for (n = 0; n <= nx; n++)
      make_snapshot_two(16, 16, sources, u, v, gain, NULL, 30.0, snap + 128 * n);
    two_desc(desc, 16, 12, 12, sources, -32768, 128, 0x9a00 + (uint32_t)trial);
    put16(desc + EJ_D_START, -32768);
    put16(desc + EJ_D_COUNT, 512);
    desc[EJ_D_NX] = (uint8_t)nx;
    put32(desc + EJ_D_STRIDE, 128);
    check(check_two_arms(cfg, desc, snap, rec), "2-D pairing job against the 1-D arms");
    check(powers_ordered(rec) && !(rec[EJ_R_STATUS] & (1 << EJ_ST_WEAK_PAIR_BIT)), "pair powers ordered, none weak");
    right += pairs_match(rec, sources, u, v, 0.02);
  }
  printf("pairing: %d of 60 jobs of two or three sources paired right\n", right);
  check(right == 60, "pairs of two and three sources at 30 dB");

  /* any shape, count and calibration against the float64 pairing */
  agree = 0;
  for (trial = 0; trial < 300; trial++) {
    double u[4];
    double v[4];
    double amplitude[4];
    int l = 4 + (int)(rng() % 22);
    int ly = 4 + (int)(rng() % (30 - l));
    int m = 4 + (int)(rng() % (l - 3 < 13 ? l - 3 : 13));
    int my = 4 + (int)(rng() % (ly - 3 < 13 ? ly - 3 : 13));
    int sources = 1 + (int)(rng() % 4);
    int nx = (int)(rng() % 8);
    int kmax = m - 1 < my - 1 ? m - 1 : my - 1;
    int ch;
    int src;
    if (l + ly - 1 > 32)
      ly = 33 - l;
    if (my > ly)
      my = ly;
    kmax = m - 1 < my - 1 ? m - 1 : my - 1;
    kmax = kmax < 4 ? kmax : 4;
    default_cfg(cfg);
    cfg[EJ_CFG_Y_ARM] = ly;
    for (ch = 0; ch < EJ_CH_MAX; ch++)
      cfg[EJ_CFG_CAL + EJ_CH_MAX * 2 + ch] =
          (int32_t)((uint32_t)(14000 + rng() % 4000) | ((uint32_t)(rng() % 6000 - 3000) << 16));
    for (src = 0; src < sources; src++) {
      u[src] = -0.9 + 1.8 * (rng() / 4294967296.0);
      v[src] = -0.9 + 1.8 * (rng() / 4294967296.0);
      amplitude[src] = 0.3 + 0.7 * (rng() / 4294967296.0);
    }
    memset(snap, 0, sizeof(snap));
    for (n = 0; n <= nx; n++)
      make_snapshot_two(l, ly, sources, u, v, amplitude, NULL, 10.0 + (trial % 4) * 8.0, snap + 128 * n);
    two_desc(desc, l, m, my, (int)(rng() % (kmax + 1)), -32768 + 32, 128, 0x9f00 + (uint32_t)trial);
    put16(desc + EJ_D_START, -32768 + 64);
    put16(desc + EJ_D_COUNT, 512);
    desc[EJ_D_NX] = (uint8_t)nx;
    put32(desc + EJ_D_STRIDE, 128);
    desc[EJ_D_CALSET] = trial % 2 ? 2 : 0;
    check(desc_code(cfg, desc) == EJ_CODE_OK, "random 2-D job valid");
    check(entry_points_agree(cfg, desc, snap), "back-end and pairing entry points agree with the job");
    ej_job_run(&pair_job, pair_arms, cfg, desc, snap, 0, 0, 0, 0);
    agree += float_pairs_agree(cfg, desc, snap, &pair_job);
    shapes[pair_job.arm[0].found > pair_job.arm[1].found ? 0 : (pair_job.arm[0].found < pair_job.arm[1].found ? 1 : 2)]++;
    onto_four_three += (pair_job.arm[0].found == 4 && pair_job.arm[1].found == 3) ||
                       (pair_job.arm[0].found == 3 && pair_job.arm[1].found == 4);
  }
  printf("pairing: float pairing agrees in %d of 300 random 2-D jobs (fx > fy %d, fx < fy %d, equal %d, "
         "4 onto 3 %d)\n", agree, shapes[0], shapes[1], shapes[2], onto_four_three);
  check(agree >= 294, "pairing of random 2-D jobs against a float64 pairing of the same angles");
  default_cfg(cfg);
  cfg[EJ_CFG_Y_ARM] = 16;

  /* one source: the pair power is about L LY N |a|^2 */
  {
    double u = 0.25;
    double v = -0.4;
    double power;
    memset(snap, 0, sizeof(snap));
    for (n = 0; n < 4; n++)
      make_snapshot_two(16, 16, 1, &u, &v, gain, NULL, 40.0, snap + 128 * n);
    two_desc(desc, 16, 12, 12, 0, -32768, 128, 0x9b00);
    put16(desc + EJ_D_START, -32768);
    put16(desc + EJ_D_COUNT, 512);
    desc[EJ_D_NX] = 3;
    put32(desc + EJ_D_STRIDE, 128);
    ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
    power = pair_power(rec, 0) / (16.0 * 16.0 * 4.0 * 6000.0 * 6000.0);
    check(pairs_match(rec, 1, &u, &v, 0.01) && power > 0.9 && power < 1.1, "pair power of one source");
  }

  /* three equal sources on two v, one snapshot, at random phases */
  agree = 0;
  for (trial = 0; trial < 100; trial++) {
    double u[3] = {0.0, 0.3, -0.3};
    double v[3] = {0.0, 0.0, 0.3};
    int arms_right;
    memset(snap, 0, sizeof(snap));
    make_snapshot_two(16, 16, 3, u, v, gain, NULL, 30.0, snap);
    two_desc(desc, 16, 12, 12, 3, -32768, 128, 0x9c00 + (uint32_t)trial);
    put16(desc + EJ_D_START, -32768);
    put16(desc + EJ_D_COUNT, 512);
    ej_job_run(&pair_job, pair_arms, cfg, desc, snap, 0, 0, 0, 0);
    ej_rec_pack(&pair_job, rec);
    arms_right = pair_job.arm[0].found == 3 && pair_job.arm[1].found == 2;
    three_arms += arms_right;
    right_three += arms_right && pairs_match(rec, 3, u, v, 0.03);
    agree += float_pairs_agree(cfg, desc, snap, &pair_job);
  }
  printf("pairing: three sources on two v, arms right in %d of 100, then paired right in %d, float pairing agrees "
         "in %d of 100\n", three_arms, right_three, agree);
  check(agree >= 98, "pairing against a float64 pairing of the same angles");
  /* two sources at one u, K as a limit */
  for (trial = 0; trial < 2; trial++) {
    double u[2] = {0.1, 0.1};
    double v[2] = {-0.2, 0.25};
    memset(snap, 0, sizeof(snap));
    for (n = 0; n < 4; n++) {
      double phase[2];
      phase[0] = 0.7 * n;
      phase[1] = 2.1 + 1.3 * n;
      make_snapshot_two(16, 16, 2, u, v, gain, phase, 30.0, snap + 128 * n);
    }
    two_desc(desc, 16, 12, 12, trial ? 2 : 0, -32768, 128, 0x9d00);
    put16(desc + EJ_D_START, -32768);
    put16(desc + EJ_D_COUNT, 512);
    desc[EJ_D_NX] = 3;
    put32(desc + EJ_D_STRIDE, 128);
    check(check_two_arms(cfg, desc, snap, rec), "2-D one u against the 1-D arms");
    check(pairs_match(rec, 2, u, v, 0.02), "two sources at one u give two pairs of that u");
    ej_job_run(&pair_job, pair_arms, cfg, desc, snap, 0, 0, 0, 0);
    check(pair_job.arm[0].k == 1 && pair_job.arm[1].k == 2, "the x arm estimates one source under a limit of two");
  }

  /* a second source of opposite phase at the same v makes the y beam weak and one pair power negative */
  {
    double u[2] = {-0.3, 0.3};
    double v[2] = {0.2, 0.2};
    double weak_gain[2] = {1.0, -0.9};
    double phase[2] = {0.5, 0.5};
    memset(snap, 0, sizeof(snap));
    for (n = 0; n < 4; n++)
      make_snapshot_two(16, 16, 2, u, v, weak_gain, phase, 35.0, snap + 128 * n);
    two_desc(desc, 16, 8, 8, 0, -32768, 128, 0x9e00);
    put16(desc + EJ_D_START, -32768);
    put16(desc + EJ_D_COUNT, 512);
    desc[EJ_D_NX] = 3;
    put32(desc + EJ_D_STRIDE, 128);
    check(check_two_arms(cfg, desc, snap, rec), "2-D weak pair against the 1-D arms");
    check(rec[EJ_R_K] == 2 && (rec[EJ_R_STATUS] & (1 << EJ_ST_WEAK_PAIR_BIT)) && rec16(rec, EJ_R_PEAKM + 2) == 0 &&
          rec[EJ_R_PEAKE + 1] == 0 && rec16(rec, EJ_R_PEAKM) != 0, "weak pair flagged, last, with zero power");
  }
}

/* full-scale windows on the longest arms, where the pairing bounds are tightest */
static void test_pair_bounds(void)
{
  static const int shapes[][4] = {{4, 4, 29, 16}, {29, 16, 4, 4}, {16, 12, 17, 16}, {17, 16, 16, 16}, {8, 8, 25, 5}};
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  int shape;
  int trial;
  int paired = 0;
  int n;

  for (shape = 0; shape < 5; shape++)
    for (trial = 0; trial < 12; trial++) {
      int l = shapes[shape][0];
      int ly = shapes[shape][2];
      default_cfg(cfg);
      cfg[EJ_CFG_Y_ARM] = ly;
      for (n = 0; n < 512; n++) {
        int value;
        switch (trial % 4) {
        case 0:
          value = -32768;
          break;
        case 1:
          value = (n & 2) ? 32767 : -32768;
          break;
        case 2:
          value = (rng() & 1) ? 32767 : -32768;
          break;
        default:
          value = (int)(rng() % 65536) - 32768;
          break;
        }
        put16(snap + 2 * n, value);
      }
      if (trial >= 8)
        for (n = 0; n < EJ_CH_MAX; n++)
          cfg[EJ_CFG_CAL + n] = (int32_t)((uint32_t)32767 | ((uint32_t)32767 << 16));
      two_desc(desc, l, shapes[shape][1], shapes[shape][3], 0, -32768, 128, 0xb000 + (uint32_t)trial);
      put16(desc + EJ_D_START, -32768);
      put16(desc + EJ_D_COUNT, 512);
      desc[EJ_D_NX] = 7;
      put32(desc + EJ_D_STRIDE, 128);
      check(entry_points_agree(cfg, desc, snap), "full-scale 2-D job");
      paired += pair_job.k > 0;
      if (trial % 4 == 0)
        check(pair_job.k == 1 && pair_job.angle[0] == 0 && pair_job.angle_y[0] == 0,
              "every input at -32768 pairs (0, 0) at full scale");
    }
  printf("pairing: %d of 60 full-scale jobs paired\n", paired);
}

/* invariance table on exact steering vectors, in double */
static void float_invariance(int m, double root2, const double *e, double *cx, double *cy)
{
  int pairs = (m & 1) ? (m - 3) / 2 : m / 2 - 1;
  int i;
  for (i = 0; i < pairs; i++) {
    cx[2 * i] = e[2 * i] + e[2 * i + 2];
    cy[2 * i] = e[2 * i + 3] - e[2 * i + 1];
    cx[2 * i + 1] = e[2 * i + 1] + e[2 * i + 3];
    cy[2 * i + 1] = e[2 * i] - e[2 * i + 2];
  }
  if (!(m & 1)) {
    cx[m - 2] = root2 * e[m - 2];
    cy[m - 2] = -root2 * e[m - 1];
  } else {
    cx[m - 3] = e[m - 3] + root2 * e[m - 1];
    cy[m - 3] = -e[m - 2];
    cx[m - 2] = e[m - 2];
    cy[m - 2] = e[m - 3] - root2 * e[m - 1];
  }
}

/* d(u) in the element order and scaling of the unitary transform, phase centred so that it is real */
static double steering_real(int m, double u, double *d)
{
  const double pi = 3.14159265358979323846;
  double worst_imag = 0.0;
  int i;
  for (i = 0; i < m / 2; i++) {
    double lo = pi * u * (i - (m - 1) / 2.0);
    double hi = pi * u * (m - 1 - i - (m - 1) / 2.0);
    double imag0 = sin(lo) + sin(hi);
    double imag1 = cos(hi) - cos(lo);
    d[2 * i] = cos(lo) + cos(hi);
    d[2 * i + 1] = sin(lo) - sin(hi);
    if (fabs(imag0) > worst_imag)
      worst_imag = fabs(imag0);
    if (fabs(imag1) > worst_imag)
      worst_imag = fabs(imag1);
  }
  if (m & 1)
    d[m - 1] = sqrt(2.0);
  return worst_imag;
}

static void test_esp_invariance(void)
{
  const double pi = 3.14159265358979323846;
  double worst = 0.0;
  double worst_imag = 0.0;
  int exact = 1;
  int m;

  for (m = EJ_M_MIN; m <= EJ_M_MAX; m++) {
    int n;
    for (n = 0; n <= 64; n++) {
      double u = -1.0 + n / 32.0;
      double d[EJ_N];
      double cx[EJ_N];
      double cy[EJ_N];
      double imag = steering_real(m, u, d);
      int r;
      if (imag > worst_imag)
        worst_imag = imag;
      float_invariance(m, sqrt(2.0), d, cx, cy);
      for (r = 0; r < m - 1; r++) {
        double miss = fabs(sin(pi * u / 2) * cx[r] - cos(pi * u / 2) * cy[r]);
        if (miss > worst)
          worst = miss;
      }
    }

    /* the integer products of the model, with the sqrt 2 constant of cov */
    for (n = 0; n < 20; n++) {
      int64_t e[EJ_N];
      int64_t cx[EJ_N];
      int64_t cy[EJ_N];
      double de[EJ_N];
      double dx[EJ_N];
      double dy[EJ_N];
      int r;
      for (r = 0; r < m; r++) {
        e[r] = rand_signed(EJ_V_W);
        de[r] = (double)e[r];
      }
      ej_esp_invariance(m, e, cx, cy);
      float_invariance(m, 92682.0 / 65536.0, de, dx, dy);
      for (r = 0; r < m - 1; r++)
        if (fabs(cx[r] - dx[r]) > 0.5 || fabs(cy[r] - dy[r]) > 0.5)
          exact = 0;
    }
  }
  printf("esprit invariance: worst residual %.2e, worst imaginary part %.2e over m 4 to 16\n", worst, worst_imag);
  check(worst < 1e-12 && worst_imag < 1e-12, "esprit invariance identity at every m");
  check(exact, "esprit invariance products within half an lsb of the table");
}

/* pencil constants against cos and sin */
static void test_esp_constants(void)
{
  const double pi = 3.14159265358979323846;
  int ok = 1;
  int k;
  int m;
  for (k = 2; k <= EJ_K_MAX; k++)
    for (m = 0; m <= k; m++) {
      double phi = m * pi / (k + 1);
      if (phi > pi / 2 + 1e-9)
        phi -= pi;
      ok = ok && ej_esp_pencil_constant(k, m, 0) == lround(65536.0 * cos(phi));
      ok = ok && ej_esp_pencil_constant(k, m, 1) == lround(65536.0 * sin(phi));
      ok = ok && ej_esp_pencil_constant(k, m, 2) == lround(16777216.0 * phi / (2.0 * pi));
    }
  check(ok, "esprit pencil constants");
}

static void make_esp_desc(uint8_t *desc, int l, int m, int k, uint32_t tag)
{
  make_desc(desc, l, m, k, 0, 0, 0, tag);
  desc[EJ_D_CALSET] = EJ_METHOD_ESPRIT << 4;
}

static int esp_flag(const uint8_t *rec, int flag)
{
  return (rec[EJ_R_STATUS] >> (EJ_ST_FLAG_LSB + flag)) & 1;
}

/* worst error of the sources to their nearest angle among the first count */
static double esp_error(const uint8_t *rec, int count, const struct scenario *sc)
{
  double worst = 0.0;
  int src;
  int n;
  for (src = 0; src < sc->sources; src++) {
    double best = 10.0;
    for (n = 0; n < count; n++) {
      double got = rec16(rec, EJ_R_ANGLE + 2 * n) / 32768.0;
      double miss = fabs(got - sc->sine[src]);
      if (miss > 1.0)
        miss = 2.0 - miss;
      if (miss < best)
        best = miss;
    }
    if (best > worst)
      worst = best;
  }
  return worst;
}

static int esp_ascending(const uint8_t *rec, int count)
{
  int n;
  for (n = 1; n < count; n++)
    if (rec16(rec, EJ_R_ANGLE + 2 * n) < rec16(rec, EJ_R_ANGLE + 2 * n - 2))
      return 0;
  for (n = count; n < EJ_K_MAX; n++)
    if (rec16(rec, EJ_R_ANGLE + 2 * n) != 0)
      return 0;
  return 1;
}

/* the stage entry points, chained by hand, give the job's values */
static int esp_stages_agree(const struct job_view *view, int m, int thresh)
{
  int32_t ag[64];
  int32_t job_ag[64];
  int32_t a_in[EJ_N * EJ_N];
  int32_t a_out[EJ_N * EJ_N];
  int32_t v2[EJ_N * EJ_N];
  int32_t job_v2[EJ_N * EJ_N];
  int32_t eig2[EJ_N];
  int32_t idx2[EJ_N];
  int32_t job_idx2[EJ_N];
  int32_t h[16];
  int32_t job_h[16];
  int32_t nu[4];
  int32_t job_nu[4];
  int32_t angle[4];
  int32_t angle1;
  int32_t d;
  int32_t job_d;
  uint32_t trace;
  uint32_t job_trace;
  int k = view->rec[EJ_R_K];
  int sweeps2;
  int job_sweeps2;
  int flags;
  int sat;
  int q;
  int job_q;
  int m_sel;
  int job_m_sel;
  int count;
  int job_count;
  int steps;
  int job_steps;
  int cap;
  int fewer;
  int nang;
  int saturated = 0;
  int ok;
  int i;
  int j;

  ej_model_job_esp(0, job_ag, &job_trace, job_v2, job_idx2, &job_sweeps2, job_h, &job_q, &job_d, &job_m_sel, job_nu,
                   &job_count, &job_steps);
  ej_esp_tls(m, k, view->idx, view->v_out, ag, &trace, &angle1, &sat);
  saturated += sat;
  ok = memcmp(ag, job_ag, sizeof(ag)) == 0 && trace == job_trace;
  if (k < 2)
    return ok && angle1 == rec16(view->rec, EJ_R_ANGLE) && saturated == 0;

  memset(a_in, 0, sizeof(a_in));
  for (i = 0; i < 2 * k; i++)
    for (j = 0; j < 2 * k; j++)
      a_in[EJ_AT(i, j)] = ag[8 * i + j];
  ej_model_jac_run(2 * k, thresh, (int)trace, a_in, a_out, v2, eig2, idx2, &sweeps2, &flags);
  ok = ok && memcmp(v2, job_v2, sizeof(v2)) == 0 && memcmp(idx2, job_idx2, sizeof(idx2)) == 0 &&
       sweeps2 == job_sweeps2 && sweeps2 == view->rec[EJ_R_SWEEPS2];
  ej_esp_pen(k, idx2, v2, h, &q, &d, &m_sel, &sat);
  saturated += sat;
  ok = ok && memcmp(h, job_h, sizeof(h)) == 0 && q == job_q && d == job_d && m_sel == job_m_sel;
  ej_esp_qr(k, h, nu, &count, &steps, &cap, &fewer, &sat);
  saturated += sat;
  ok = ok && memcmp(nu, job_nu, sizeof(nu)) == 0 && count == job_count && steps == view->rec[EJ_R_QR2];
  ej_esp_ang(k, m_sel, q, d, nu, count, angle, &nang);
  for (i = 0; i < 4; i++)
    ok = ok && angle[i] == rec16(view->rec, EJ_R_ANGLE + 2 * i);
  return ok && saturated == 0;
}

static void test_esp_jobs(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  struct job_view view;
  double worst = 0.0;
  double square = 0.0;
  int found = 0;
  int trials = 100;
  int trial;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;
  for (trial = 0; trial < trials; trial++) {
    struct scenario sc;
    double error;
    memset(&sc, 0, sizeof(sc));
    sc.l = 32;
    sc.m = 16;
    sc.sources = 2;
    sc.sine[0] = -0.8 + 1.5 * (rng() / 4294967296.0);
    sc.sine[1] = sc.sine[0] + 0.1;
    sc.snr_db = 20.0;
    make_snapshot(&sc, snap);
    make_esp_desc(desc, 32, 16, 2, (uint32_t)trial);
    run_job(cfg, desc, snap, &view);
    check(rec_code(view.rec) == EJ_CODE_OK && view.rec[EJ_R_K] == 2, "esprit resolution job ok");
    check(esp_ascending(view.rec, 2), "esprit angles ascending");
    if (trial < 20)
      check(esp_stages_agree(&view, 16, 16), "esprit stage entry points agree with the job");
    check(view.rec[EJ_R_PEAKM] == 0 && view.rec[EJ_R_PEAKE] == 0 && view.rec[36] == 0 && view.rec[37] == 0,
          "esprit record peaks and reserved bytes zero");
    error = esp_error(view.rec, esp_flag(view.rec, EJ_FLAG_FEWER_PEAKS) ? 1 : 2, &sc);
    if (error < 0.05 && !esp_flag(view.rec, EJ_FLAG_FEWER_PEAKS))
      found++;
    if (error > worst)
      worst = error;
    square += error * error;
  }
  printf("esprit resolution: both found in %d of %d, worst error %.5f, rms of worst %.5f\n", found, trials, worst,
         sqrt(square / trials));
  check(found >= trials * 9 / 10, "esprit resolution, both found in 90 percent");
}

static double esp_job(const int32_t *cfg, int l, int m, int k, int sources, const double *sine, double snr_db,
                      uint8_t *rec)
{
  static struct job_view view;
  struct scenario sc;
  uint8_t desc[32];
  uint8_t snap[128];
  int n;

  memset(&sc, 0, sizeof(sc));
  sc.l = l;
  sc.m = m;
  sc.sources = sources;
  for (n = 0; n < sources; n++)
    sc.sine[n] = sine[n];
  sc.snr_db = snr_db;
  make_snapshot(&sc, snap);
  make_esp_desc(desc, l, m, k, 0xe500 + (uint32_t)k);
  run_job(cfg, desc, snap, &view);
  memcpy(rec, view.rec, sizeof(view.rec));
  if (rec_code(rec) == EJ_CODE_OK && !esp_flag(rec, EJ_FLAG_ZERO_SIGNAL))
    check(esp_stages_agree(&view, m, cfg[EJ_CFG_THRESH]), "esprit stage entry points agree with the job");
  return esp_error(rec, esp_flag(rec, EJ_FLAG_FEWER_PEAKS) ? k - 1 : k, &sc);
}

/* model orders 1 to 4 and a source at end-fire */
static void test_esp_orders(void)
{
  static const double one[1] = {0.37};
  static const double three[3] = {-0.5, 0.1, 0.6};
  static const double four[4] = {-0.7, -0.2, 0.3, 0.75};
  static const double edges[4] = {1.0, 1.0 - 1.0 / 32768.0, -1.0, 0.999};
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t rec[64];
  double worst[5] = {0.0, 0.0, 0.0, 0.0, 0.0};
  double worst_edge = 0.0;
  int steps_most = 0;
  int ok = 1;
  int trial;
  int k;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;
  for (trial = 0; trial < 20; trial++) {
    double error;
    error = esp_job(cfg, 32, 16, 1, 1, one, 20.0, rec);
    ok = ok && rec_code(rec) == EJ_CODE_OK && rec[EJ_R_SWEEPS2] == 0 && rec[EJ_R_QR2] == 0;
    worst[1] = error > worst[1] ? error : worst[1];
    error = esp_job(cfg, 32, 16, 3, 3, three, 20.0, rec);
    ok = ok && rec_code(rec) == EJ_CODE_OK && esp_ascending(rec, 3) && rec[EJ_R_SWEEPS2] >= 1;
    worst[3] = error > worst[3] ? error : worst[3];
    steps_most = rec[EJ_R_QR2] > steps_most ? rec[EJ_R_QR2] : steps_most;
    error = esp_job(cfg, 32, 16, 4, 4, four, 20.0, rec);
    ok = ok && rec_code(rec) == EJ_CODE_OK && esp_ascending(rec, 4) && rec[EJ_R_SWEEPS2] >= 1;
    worst[4] = error > worst[4] ? error : worst[4];
    steps_most = rec[EJ_R_QR2] > steps_most ? rec[EJ_R_QR2] : steps_most;
  }
  printf("esprit orders: worst error k 1 %.5f, k 3 %.5f, k 4 %.5f, most qr steps %d\n", worst[1], worst[3], worst[4],
         steps_most);
  check(ok, "esprit jobs of k 1, 3 and 4 computed");
  check(worst[1] < 0.01 && worst[3] < 0.02 && worst[4] < 0.02, "esprit k 1, 3 and 4 within tolerance");

  /* end-fire beside 0.3, with k above the source count too */
  for (k = 2; k <= EJ_K_MAX; k++)
    for (trial = 0; trial < 4; trial++) {
      double sine[2];
      double error;
      sine[0] = edges[trial];
      sine[1] = 0.3;
      error = esp_job(cfg, 32, 16, k, 2, sine, 20.0, rec);
      ok = ok && rec_code(rec) == EJ_CODE_OK;
      worst_edge = error > worst_edge ? error : worst_edge;
    }
  printf("esprit end-fire: worst error %.5f with k 2 to 4\n", worst_edge);
  check(ok && worst_edge < 0.02, "esprit source at end-fire beside 0.3");
}

/* the plain shift only swaps [[0, b], [c, 0]] */
static void test_esp_equal_pair(void)
{
  static const double pair[2] = {-0.2, 0.2};
  int32_t cfg[EJ_CFG_WORDS];
  int32_t h[16];
  int32_t nu[4];
  uint8_t rec[64];
  double root;
  double worst = 0.0;
  int count;
  int steps;
  int cap;
  int fewer;
  int sat;
  int most = 0;
  int capped = 0;
  int trial;

  memset(h, 0, sizeof(h));
  h[1] = (int32_t)lround(0.3127 * (1 << 19));
  h[4] = (int32_t)lround(0.2759 * (1 << 19));
  ej_esp_qr(2, h, nu, &count, &steps, &cap, &fewer, &sat);
  root = sqrt((double)h[1] * h[4]);
  printf("esprit swap matrix: %d qr steps, eigenvalues %d %d against +-%.0f\n", steps, nu[0], nu[1], root);
  check(count == 2 && !cap && !fewer && sat == 0, "esprit swap matrix converges");
  check(fabs(fabs((double)nu[0]) - root) < 64 && fabs(fabs((double)nu[1]) - root) < 64 &&
          ((nu[0] < 0) != (nu[1] < 0)),
        "esprit swap matrix eigenvalues");

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;
  for (trial = 0; trial < 20; trial++) {
    double error = esp_job(cfg, 32, 16, 2, 2, pair, 200.0, rec);
    worst = error > worst ? error : worst;
    most = rec[EJ_R_QR2] > most ? rec[EJ_R_QR2] : most;
    capped += esp_flag(rec, EJ_FLAG_SWEEP_CAP) || esp_flag(rec, EJ_FLAG_FEWER_PEAKS);
  }
  printf("esprit equal pair at +-0.2 without noise: worst error %.5f, most qr steps %d, %d capped\n", worst, most,
         capped);
  check(capped == 0 && worst < 0.002, "esprit equal pair at +-0.2 converges");
}

/* angles with d = 0 and with d = nu = 0 */
static void test_esp_zero_d(void)
{
  const double pi = 3.14159265358979323846;
  int ok = 1;
  int k;
  int m;

  for (k = 2; k <= EJ_K_MAX; k++)
    for (m = 0; m <= k; m++) {
      int32_t phi = ej_esp_pencil_constant(k, m, 2);
      double turn = ej_esp_pencil_constant(k, m, 2) / 4194304.0;
      int32_t nu[4] = {5000, -5000, 0, 0};
      int32_t angle[4];
      int32_t want[3];
      int nang;
      int n;
      int q;
      want[0] = (int32_t)ej_sext(ej_round_shift((1 << 22) + (int64_t)phi, 7), 16);
      want[1] = (int32_t)ej_sext(ej_round_shift(-(1 << 22) + (int64_t)phi, 7), 16);
      want[2] = (int32_t)ej_sext(ej_round_shift(phi, 7), 16);
      for (q = -2; q <= 3; q += 5) {
        ej_esp_ang(k, m, q, 0, nu, 3, angle, &nang);
        for (n = 0; n < 3; n++) {
          int hit = 0;
          int slot;
          double expect = n == 0 ? 1.0 + turn : (n == 1 ? -1.0 + turn : turn);
          double got = want[n] / 32768.0;
          for (slot = 0; slot < 3; slot++)
            hit |= angle[slot] == want[n];
          ok = ok && hit && nang == 3 && angle[3] == 0;
          ok = ok && fabs(wrap_turn(got - expect, 2.0)) < 1.0 / 32768.0;
        }
      }
    }
  (void)pi;
  check(ok, "esprit angles for d = 0 and d = nu = 0");
}

/* method field of byte 15 and the grid fields */
static void test_esp_desc(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  int bit;

  default_cfg(cfg);
  make_esp_desc(desc, 32, 16, 2, 1);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "esprit descriptor with a zero grid");
  put16(desc + EJ_D_COUNT, 600);
  put16(desc + EJ_D_STEP, 0xffff);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "esprit descriptor with an out-of-range grid");
  desc[EJ_D_CALSET] = (EJ_METHOD_ESPRIT << 4) | 3;
  check(desc_code(cfg, desc) == EJ_CODE_OK, "esprit descriptor with calset 3");
  desc[EJ_D_CALSET] = 2 << 4;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "method 2 malformed");
  desc[EJ_D_CALSET] = 3 << 4;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "method 3 malformed");
  for (bit = 2; bit < 8; bit++) {
    if (bit == 4 || bit == 5)
      continue;
    desc[EJ_D_CALSET] = (uint8_t)((EJ_METHOD_ESPRIT << 4) | (1 << bit));
    check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "reserved bit of byte 15 malformed");
  }
  make_esp_desc(desc, 32, 16, 2, 1);
  desc[EJ_D_START_Y] = 1;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "esprit 1-D descriptor with byte 28 set");
  make_desc(desc, 32, 16, 2, 0, 0, 0, 1);
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "music descriptor with a zero count");
  two_desc(desc, 16, 12, 12, 2, 0, 0xffff, 2);
  cfg[EJ_CFG_Y_ARM] = 16;
  check(desc_code(cfg, desc) == EJ_CODE_MALFORMED, "music 2-D descriptor with a wide y grid");
  desc[EJ_D_CALSET] = EJ_METHOD_ESPRIT << 4;
  put16(desc + EJ_D_COUNT, 0);
  check(desc_code(cfg, desc) == EJ_CODE_OK, "esprit 2-D descriptor with any grid");
}

/* a 2-D job pairs the esprit angles of both arms */
static void test_esp_two(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  double gain[4] = {1.0, 1.0, 1.0, 1.0};
  double u[2] = {-0.35, 0.25};
  double v[2] = {0.4, -0.3};
  int right = 0;
  int trial;

  default_cfg(cfg);
  cfg[EJ_CFG_Y_ARM] = 16;
  for (trial = 0; trial < 10; trial++) {
    int n;
    memset(snap, 0, sizeof(snap));
    for (n = 0; n < 4; n++)
      make_snapshot_two(16, 16, 2, u, v, gain, NULL, 30.0, snap + 128 * n);
    two_desc(desc, 16, 12, 12, 2, 0, 0, 0xe200 + (uint32_t)trial);
    desc[EJ_D_CALSET] = EJ_METHOD_ESPRIT << 4;
    desc[EJ_D_NX] = 3;
    put32(desc + EJ_D_STRIDE, 128);
    put16(desc + EJ_D_COUNT, 0);
    ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
    check(rec_code(rec) == EJ_CODE_OK && (rec[EJ_R_STATUS] >> EJ_ST_TWO_D_BIT) == 1, "esprit 2-D job ok");
    check(rec[EJ_R_SWEEPS2] >= 1 && rec[EJ_R_SWEEPS2] <= EJ_SWEEP_MAX, "esprit 2-D sweeps of the second solve");
    right += pairs_match(rec, 2, u, v, 0.02);
  }
  printf("esprit 2-D: %d of 10 jobs paired right\n", right);
  check(right == 10, "esprit 2-D pairs");
}

/* store reads of an esprit job and a pending injection */
static void test_esp_store(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  uint8_t rec[64];
  struct scenario sc;
  uint32_t fault;
  int first_reads = 1 + 3 * 31;
  int second_reads = 1 + 2 * 7;
  int taken;
  int count;
  int read;

  /* m 16, 3 sweeps, k 2, 2 accumulation passes, 2 sweeps of the second solve */
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 0, 0, 16, 3, 2, 2, 2, first_reads - 1, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_V, 0, 0, EJ_MS_PHASE_ESP_SUB) && read == first_reads,
        "esprit flip of v after the off-norm pass found by the accumulation pass");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_A, 3, 1, 16, 3, 2, 2, 2, first_reads + 2, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_A, 3, 1, EJ_MS_PHASE_APASS) && read == first_reads + 2,
        "esprit flip of a in the block found by the second solve");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 3, 1, 16, 3, 2, 2, 2, first_reads + 2, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_V, 3, 1, EJ_MS_PHASE_VPASS) && read == first_reads + 4,
        "esprit flip of v in the block found by the v pass of the second solve");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 3, 1, 16, 3, 2, 2, 2, first_reads + 2 + second_reads, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_V, 3, 1, EJ_MS_PHASE_ESP_PEN) && read == first_reads + 2 + second_reads,
        "esprit flip after the second solve found by the pencil pass");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 3, 1, 16, 3, 2, 2, 2, first_reads + 6 + second_reads, &read);
  check(fault == 0 && read == -1, "esprit flip after the last pencil pass never found");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_A, 5, 9, 16, 3, 2, 2, 2, first_reads + 2, &read);
  check(fault == 0 && read == -1, "esprit flip outside the block after the accumulation passes never found");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 1, 1, 16, 3, 1, 1, 0, first_reads, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_V, 1, 1, EJ_MS_PHASE_ESP_SUB) && read == first_reads,
        "esprit k 1 flip found by the accumulation pass");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 1, 1, 16, 3, 1, 1, 0, first_reads + 1, &read);
  check(fault == 0 && read == -1, "esprit k 1 has no read after the accumulation pass");

  /* m 4 with k 3: rows 4 and 5 are read only by the second solve and the pencil passes */
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_A, 5, 4, 4, 2, 3, 3, 1, 0, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_A, 5, 4, EJ_MS_PHASE_APASS) && read == 0,
        "esprit m 4 k 3 element beyond m read first by the second solve");
  fault = ej_model_store_flip_esp(EJ_MS_FIELD_V, 5, 4, 4, 2, 3, 3, 1, 1 + 11, &read);
  check(fault == ej_store_fault_word(EJ_MS_FIELD_V, 5, 4, EJ_MS_PHASE_ESP_PEN) && read == 12,
        "esprit m 4 k 3 element beyond m read by the pencil pass");
  check(ej_model_store_misread_esp(2, 3, 2 * 2 ^ 1, 16, 3, 2, 2, 2, first_reads, 0) ==
          ej_store_fault_word(EJ_MS_FIELD_A, 2, 3, EJ_MS_PHASE_ESP_SUB),
        "esprit misread in the accumulation pass");

  /* the injection is found by the first pass of the m x m solve, as for music */
  default_cfg(cfg);
  memset(&sc, 0, sizeof(sc));
  sc.l = 16;
  sc.m = 8;
  sc.sources = 2;
  sc.sine[0] = -0.3;
  sc.sine[1] = 0.4;
  sc.snr_db = 20.0;
  make_snapshot(&sc, snap);
  make_esp_desc(desc, 16, 8, 2, 0xe5e5);
  ej_model_job_inject(cfg, desc, snap, 0, 0, 0, 0, 1 << EJ_INJ_A, rec, &taken, &fault, &count);
  check(taken && fault == ej_store_fault_word(EJ_MS_FIELD_A, 0, 0, EJ_MS_PHASE_APASS) && count == 8 &&
          rec_code(rec) == EJ_CODE_STORE_ERROR && rec[EJ_R_SWEEPS2] == 0 && rec[EJ_R_QR2] == 0,
        "esprit job with a pending a injection");
  ej_model_job_inject(cfg, desc, snap, 0, 0, 0, 0, 1 << EJ_INJ_V, rec, &taken, &fault, &count);
  check(taken && fault == ej_store_fault_word(EJ_MS_FIELD_V, 0, 0, EJ_MS_PHASE_VPASS) && count == 8 &&
          rec_code(rec) == EJ_CODE_STORE_ERROR,
        "esprit job with a pending v injection");
}

/* every m and order, 2k above m included */
static void test_esp_sizes(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t rec[64];
  double worst = 0.0;
  int worst_m = 0;
  int worst_k = 0;
  int most_steps = 0;
  int most_sweeps = 0;
  int capped = 0;
  int bad = 0;
  int m;
  int k;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;
  for (m = EJ_M_MIN; m <= EJ_M_MAX; m++)
    for (k = 1; k <= (m - 1 < EJ_K_MAX ? m - 1 : EJ_K_MAX); k++) {
      double sine[EJ_K_MAX];
      double error;
      int n;
      for (n = 0; n < k; n++)
        sine[n] = -0.75 + 1.5 * (n + 0.5) / k + 0.01 * m;
      error = esp_job(cfg, 32, m, k, k, sine, 40.0, rec);
      bad += rec_code(rec) != EJ_CODE_OK || rec[EJ_R_K] != k || !esp_ascending(rec, k);
      capped += esp_flag(rec, EJ_FLAG_SWEEP_CAP) || esp_flag(rec, EJ_FLAG_FEWER_PEAKS);
      most_steps = rec[EJ_R_QR2] > most_steps ? rec[EJ_R_QR2] : most_steps;
      most_sweeps = rec[EJ_R_SWEEPS2] > most_sweeps ? rec[EJ_R_SWEEPS2] : most_sweeps;
      if (error > worst) {
        worst = error;
        worst_m = m;
        worst_k = k;
      }
    }
  printf("esprit sizes: m 4 to 16, k 1 to 4 at 40 dB, worst error %.5f at m %d k %d, most sweeps %d, most qr "
         "steps %d, %d capped or short\n",
         worst, worst_m, worst_k, most_sweeps, most_steps, capped);
  check(bad == 0 && capped == 0, "esprit jobs at every m and order");
  check(worst < 0.02, "esprit angles at every m and order");
}

/* qr steps of the resolution case at 20 dB, and at 40 dB with eight snapshots */
static void test_esp_steps(void)
{
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  int histogram[2][EJ_ESP_QR_CAP + 1];
  int run;
  int trial;

  default_cfg(cfg);
  cfg[EJ_CFG_THRESH] = 16;
  memset(histogram, 0, sizeof(histogram));
  for (run = 0; run < 2; run++) {
    int nx = run ? 7 : 0;
    int most = 0;
    int capped = 0;
    int found = 0;
    for (trial = 0; trial < 200; trial++) {
      struct scenario sc;
      int n;
      memset(&sc, 0, sizeof(sc));
      sc.l = 32;
      sc.m = 16;
      sc.sources = 2;
      sc.sine[0] = -0.8 + 1.5 * (rng() / 4294967296.0);
      sc.sine[1] = sc.sine[0] + 0.1;
      sc.snr_db = run ? 40.0 : 20.0;
      memset(snap, 0, sizeof(snap));
      for (n = 0; n <= nx; n++)
        make_snapshot(&sc, snap + 128 * n);
      make_esp_desc(desc, 32, 16, 2, 0xe700 + (uint32_t)trial);
      desc[EJ_D_NX] = (uint8_t)nx;
      put32(desc + EJ_D_STRIDE, 128);
      ej_model_job(cfg, desc, snap, 0, 0, 0, 0, rec);
      histogram[run][rec[EJ_R_QR2]]++;
      most = rec[EJ_R_QR2] > most ? rec[EJ_R_QR2] : most;
      capped += rec[EJ_R_QR2] == EJ_ESP_QR_CAP;
      found += !esp_flag(rec, EJ_FLAG_FEWER_PEAKS) && esp_error(rec, 2, &sc) < 0.05;
    }
    printf("esprit qr steps at %s: most %d, %d of 200 at the cap, both found in %d, steps", run ? "40 dB, nx 7" : "20 dB",
           most, capped, found);
    for (trial = 0; trial <= EJ_ESP_QR_CAP; trial++)
      if (histogram[run][trial])
        printf(" %d:%d", trial, histogram[run][trial]);
    printf("\n");
    check(capped == 0, "esprit resolution case below the qr cap");
  }
}

int main(void)
{
  test_desc();
  test_lane();
  test_cordic();
  test_jacobi();
  test_jobs();
  test_resolution();
  test_store();
  test_desc_doppler();
  test_doppler();
  test_desc_two();
  test_two_arms();
  test_two_mdl();
  test_two_store();
  test_pair_map();
  test_pair_jobs();
  test_pair_bounds();
  test_esp_invariance();
  test_esp_constants();
  test_esp_jobs();
  test_esp_orders();
  test_esp_sizes();
  test_esp_steps();
  test_esp_equal_pair();
  test_esp_zero_d();
  test_esp_desc();
  test_esp_two();
  test_esp_store();
  (void)rng;
  printf("%d checks, %d failures\n", checks, failures);
  return failures ? 1 : 0;
}
