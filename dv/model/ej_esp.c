#include <string.h>

#include "ej_model_int.h"

#define EJ_SQRT2_Q16 92682
#define EJ_T_MAX ((1 << 17) - 1)

/* pencil rotations of K = 2, 3 and 4 */
static const int32_t pencil_cos[3][EJ_K_MAX + 1] = {
  {65536, 32768, 32768, 0, 0},
  {65536, 46341, 0, 46341, 0},
  {65536, 53020, 20252, 20252, 53020},
};
static const int32_t pencil_sin[3][EJ_K_MAX + 1] = {
  {0, 56756, -56756, 0, 0},
  {0, 46341, 65536, -46341, 0},
  {0, 38521, 62328, -62328, -38521},
};
static const int32_t pencil_phi[3][EJ_K_MAX + 1] = {
  {0, 2796203, -2796203, 0, 0},
  {0, 2097152, 4194304, -2097152, 0},
  {0, 1677722, 3355443, -3355443, -1677722},
};

struct esp_givens {
  int active;
  int turn;
  int32_t omc;
  int32_t sine;
};

static int lead(int64_t value)
{
  int position = 0;
  while (value >> (position + 1))
    position++;
  return position;
}

static int64_t magnitude(int64_t value)
{
  return value < 0 ? -value : value;
}

static int64_t reduce_b(int64_t value)
{
  return ej_round_shift(value, 5);
}

static int64_t reduce_t(int64_t value)
{
  int64_t t = ej_round_shift(value, 4);
  if (t > EJ_T_MAX)
    return EJ_T_MAX;
  if (t < -EJ_T_MAX)
    return -EJ_T_MAX;
  return t;
}

/* acc0 of one fresh dot request, b2 and b3 zero */
static int64_t pair_dot(int64_t x0, int64_t b0, int64_t x1, int64_t b1, int *sat)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  *sat += ej_lane(EJ_ROT_OP_DOT, 0, 0, (int32_t)x0, (int32_t)x1, (int32_t)b0, (int32_t)b1, 0, 0, &acc0, &acc1, &r0,
                  &r1);
  return acc0;
}

/* P(x0, y0; x1, y1; ...) of the pencil passes */
static int64_t product_sum(int terms, const int64_t *x, const int64_t *y, int *sat)
{
  int64_t sum = 0;
  int n;
  for (n = 0; n < terms; n += 2) {
    int64_t x1 = n + 1 < terms ? x[n + 1] : 0;
    int64_t y1 = n + 1 < terms ? reduce_t(y[n + 1]) : 0;
    sum += pair_dot(x[n], reduce_t(y[n]), x1, y1, sat);
  }
  return ej_round_shift(sum, 16);
}

static int64_t minor2(int64_t a, int64_t b, int64_t c, int64_t d, int *sat)
{
  int64_t x[2];
  int64_t y[2];
  x[0] = a;
  y[0] = d;
  x[1] = -b;
  y[1] = c;
  return product_sum(2, x, y, sat);
}

static int64_t expand3(int64_t x0, int64_t m0, int64_t x1, int64_t m1, int64_t x2, int64_t m2, int *sat)
{
  int64_t x[3];
  int64_t y[3];
  x[0] = x0;
  y[0] = m0;
  x[1] = -x1;
  y[1] = m1;
  x[2] = x2;
  y[2] = m2;
  return product_sum(3, x, y, sat);
}

/* rows of Cx and Cy for one signal column */
static void invariance(int m, const int64_t *e, int64_t *cx, int64_t *cy)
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
    cx[m - 2] = ej_round_shift(EJ_SQRT2_Q16 * e[m - 2], 16);
    cy[m - 2] = -ej_round_shift(EJ_SQRT2_Q16 * e[m - 1], 16);
  } else {
    int64_t center = ej_round_shift(EJ_SQRT2_Q16 * e[m - 1], 16);
    cx[m - 3] = e[m - 3] + center;
    cy[m - 3] = -e[m - 2];
    cx[m - 2] = e[m - 2];
    cy[m - 2] = e[m - 3] - center;
  }
}

void ej_esp_invariance(int m, const int64_t *e, int64_t *cx, int64_t *cy)
{
  invariance(m, e, cx, cy);
}

void ej_esp_tls(int m, int k, const int32_t *eigidx, const int32_t *v, int32_t *ag, uint32_t *trace, int32_t *angle1,
                int *sat)
{
  int64_t z[EJ_N][2 * EJ_K_MAX];
  int64_t g[2 * EJ_K_MAX][2 * EJ_K_MAX];
  int64_t total = 0;
  int size = 2 * k;
  int shift = 0;
  int c;
  int i;
  int j;
  int r;

  memset(ag, 0, sizeof(int32_t) * 4 * EJ_K_MAX * EJ_K_MAX);
  memset(z, 0, sizeof(z));
  *trace = 0;
  *angle1 = 0;
  *sat = 0;
  if (m < EJ_M_MIN || m > EJ_M_MAX || k < 1 || k > EJ_K_MAX)
    return;

  /* invariance products */
  for (c = 0; c < k; c++) {
    int64_t e[EJ_N];
    int64_t cx[EJ_N];
    int64_t cy[EJ_N];
    for (r = 0; r < m; r++)
      e[r] = v[EJ_AT(r, eigidx[c] & (EJ_N - 1))];
    invariance(m, e, cx, cy);
    for (r = 0; r < m - 1; r++) {
      z[r][c] = cx[r];
      z[r][k + c] = cy[r];
    }
  }

  /* G over row pairs, row M - 1 zero */
  for (i = 0; i < size; i++)
    for (j = i; j < size; j++) {
      int64_t sum = 0;
      for (r = 0; r < m - 1; r += 2)
        sum += pair_dot(z[r][i], reduce_b(z[r][j]), z[r + 1][i], reduce_b(z[r + 1][j]), sat);
      g[i][j] = sum;
      g[j][i] = sum;
    }

  /* scale as cov scales C */
  for (i = 0; i < size; i++)
    total += g[i][i];
  if (total > 0)
    shift = lead(total) - 21;
  for (i = 0; i < size; i++)
    for (j = 0; j < size; j++) {
      int64_t value = 0;
      if (total > 0)
        value = shift >= 0 ? ej_round_shift(g[i][j], shift) : g[i][j] * ((int64_t)1 << -shift);
      ag[i * 2 * EJ_K_MAX + j] = (int32_t)value;
    }
  for (i = 0; i < size; i++)
    *trace += (uint32_t)ag[i * 2 * EJ_K_MAX + i];

  /* k = 1, principal direction of the 2 x 2 */
  if (k == 1) {
    int32_t x = ag[0] - ag[2 * EJ_K_MAX + 1];
    int32_t y = 2 * ag[1];
    int32_t xo;
    int32_t yo;
    int32_t angle;
    int cordic_shift;
    int64_t full;
    ej_cordic(EJ_COR_OP_VECTOR, 0, x, y, 0, &xo, &yo, &angle, &cordic_shift);
    full = x < 0 ? ej_sext((int64_t)angle + (1 << 23), EJ_COR_W) : angle;
    *angle1 = (int32_t)ej_sext(ej_round_shift(full, 8), EJ_Q15_W);
  }
}

/* x is the k x k matrix at row stride 4 */
static int64_t determinant(int k, const int64_t x[EJ_K_MAX][EJ_K_MAX], int *sat)
{
  int64_t minors[EJ_K_MAX];
  int64_t p[EJ_K_MAX][EJ_K_MAX];
  int64_t q[EJ_K_MAX][EJ_K_MAX];
  int64_t terms[6];
  int64_t other[6];
  int a;
  int b;
  int l;

  if (k == 2)
    return minor2(x[0][0], x[0][1], x[1][0], x[1][1], sat);

  if (k == 3) {
    for (l = 0; l < 3; l++) {
      int c1 = l == 0 ? 1 : 0;
      int c2 = l == 2 ? 1 : 2;
      minors[l] = minor2(x[1][c1], x[1][c2], x[2][c1], x[2][c2], sat);
    }
    return expand3(x[0][0], minors[0], x[0][1], minors[1], x[0][2], minors[2], sat);
  }

  for (a = 0; a < 4; a++)
    for (b = a + 1; b < 4; b++) {
      p[a][b] = minor2(x[0][a], x[0][b], x[1][a], x[1][b], sat);
      q[a][b] = minor2(x[2][a], x[2][b], x[3][a], x[3][b], sat);
    }
  terms[0] = p[0][1];
  other[0] = q[2][3];
  terms[1] = -p[0][2];
  other[1] = q[1][3];
  terms[2] = p[0][3];
  other[2] = q[1][2];
  terms[3] = p[1][2];
  other[3] = q[0][3];
  terms[4] = -p[1][3];
  other[4] = q[0][2];
  terms[5] = p[2][3];
  other[5] = q[0][1];
  return product_sum(6, terms, other, sat);
}

/* adj[l][j] = (-1)^(j + l) M_jl */
static void adjugate(int k, const int64_t x[EJ_K_MAX][EJ_K_MAX], int64_t adj[EJ_K_MAX][EJ_K_MAX], int *sat)
{
  int64_t p[EJ_K_MAX][EJ_K_MAX];
  int64_t q[EJ_K_MAX][EJ_K_MAX];
  int j;
  int l;
  int a;
  int b;

  if (k == 2) {
    adj[0][0] = x[1][1];
    adj[0][1] = -x[0][1];
    adj[1][0] = -x[1][0];
    adj[1][1] = x[0][0];
    return;
  }

  if (k == 3) {
    for (j = 0; j < 3; j++)
      for (l = 0; l < 3; l++) {
        int r1 = j == 0 ? 1 : 0;
        int r2 = j == 2 ? 1 : 2;
        int c1 = l == 0 ? 1 : 0;
        int c2 = l == 2 ? 1 : 2;
        int64_t minor = minor2(x[r1][c1], x[r1][c2], x[r2][c1], x[r2][c2], sat);
        adj[l][j] = ((j + l) & 1) ? -minor : minor;
      }
    return;
  }

  for (a = 0; a < 4; a++)
    for (b = a + 1; b < 4; b++) {
      p[a][b] = minor2(x[0][a], x[0][b], x[1][a], x[1][b], sat);
      q[a][b] = minor2(x[2][a], x[2][b], x[3][a], x[3][b], sat);
    }
  for (j = 0; j < 4; j++)
    for (l = 0; l < 4; l++) {
      int cols[3];
      int n = 0;
      int c;
      int row;
      int64_t minor;
      for (c = 0; c < 4; c++)
        if (c != l)
          cols[n++] = c;
      if (j < 2) {
        row = 1 - j;
        minor = expand3(x[row][cols[0]], q[cols[1]][cols[2]], x[row][cols[1]], q[cols[0]][cols[2]], x[row][cols[2]],
                        q[cols[0]][cols[1]], sat);
      } else {
        row = 5 - j;
        minor = expand3(x[row][cols[0]], p[cols[1]][cols[2]], x[row][cols[1]], p[cols[0]][cols[2]], x[row][cols[2]],
                        p[cols[0]][cols[1]], sat);
      }
      adj[l][j] = ((j + l) & 1) ? -minor : minor;
    }
}

static void rotate_pencil(int k, int m, const int64_t e12[EJ_K_MAX][EJ_K_MAX], const int64_t e22[EJ_K_MAX][EJ_K_MAX],
                          int64_t r12[EJ_K_MAX][EJ_K_MAX], int64_t r22[EJ_K_MAX][EJ_K_MAX], int *sat)
{
  int i;
  int c;
  for (i = 0; i < k; i++)
    for (c = 0; c < k; c++) {
      int64_t acc0 = 0;
      int64_t acc1 = 0;
      int32_t r0;
      int32_t r1;
      *sat += ej_lane(EJ_ROT_OP_CMUL, 16, 0, (int32_t)e22[i][c], (int32_t)e12[i][c], pencil_cos[k - 2][m],
                      pencil_sin[k - 2][m], 0, 0, &acc0, &acc1, &r0, &r1);
      r22[i][c] = r0;
      r12[i][c] = r1;
    }
}

void ej_esp_pen(int k, const int32_t *idx2, const int32_t *v2, int32_t *h, int *q, int32_t *d, int *m_sel, int *sat)
{
  int64_t e12[EJ_K_MAX][EJ_K_MAX];
  int64_t e22[EJ_K_MAX][EJ_K_MAX];
  int64_t r12[EJ_K_MAX][EJ_K_MAX];
  int64_t r22[EJ_K_MAX][EJ_K_MAX];
  int64_t adj[EJ_K_MAX][EJ_K_MAX];
  int64_t n[EJ_K_MAX][EJ_K_MAX];
  int64_t best = 0;
  int64_t largest = 0;
  int m;
  int i;
  int j;
  int c;

  memset(h, 0, sizeof(int32_t) * EJ_K_MAX * EJ_K_MAX);
  *q = 0;
  *d = 0;
  *m_sel = 0;
  *sat = 0;
  if (k < 2 || k > EJ_K_MAX)
    return;

  /* e from the k smallest eigenvalues of the second solve */
  memset(e12, 0, sizeof(e12));
  memset(e22, 0, sizeof(e22));
  for (c = 0; c < k; c++) {
    int col = idx2[k + c] & (EJ_N - 1);
    for (i = 0; i < k; i++) {
      e12[i][c] = v2[EJ_AT(i, col)];
      e22[i][c] = v2[EJ_AT(k + i, col)];
    }
  }

  /* rotation with the largest determinant, the smaller m on a tie */
  memset(r12, 0, sizeof(r12));
  memset(r22, 0, sizeof(r22));
  for (m = 0; m <= k; m++) {
    int64_t det;
    rotate_pencil(k, m, e12, e22, r12, r22, sat);
    det = determinant(k, (const int64_t(*)[EJ_K_MAX])r22, sat);
    if (m == 0 || magnitude(det) > magnitude(best)) {
      best = det;
      *m_sel = m;
    }
  }
  *d = (int32_t)best;

  /* n = -E12' adj(E22') */
  rotate_pencil(k, *m_sel, e12, e22, r12, r22, sat);
  adjugate(k, (const int64_t(*)[EJ_K_MAX])r22, adj, sat);
  for (i = 0; i < k; i++)
    for (j = 0; j < k; j++) {
      int64_t x[EJ_K_MAX];
      int64_t y[EJ_K_MAX];
      for (c = 0; c < k; c++) {
        x[c] = -r12[i][c];
        y[c] = adj[c][j];
      }
      n[i][j] = product_sum(k, x, y, sat);
      if (magnitude(n[i][j]) > largest)
        largest = magnitude(n[i][j]);
    }

  /* h with its largest entry in 2^18 .. 2^19 */
  if (largest > 0)
    *q = 18 - lead(largest);
  for (i = 0; i < k; i++)
    for (j = 0; j < k; j++)
      h[i * EJ_K_MAX + j] = (int32_t)(*q >= 0 ? n[i][j] * ((int64_t)1 << *q) : ej_round_shift(n[i][j], -*q));
}

static void givens_angle(int64_t x, int64_t y, struct esp_givens *g)
{
  int32_t xo;
  int32_t yo;
  int32_t alpha;
  int32_t cosine;
  int32_t sine;
  int32_t zo;
  int32_t theta;
  int32_t rho;
  int shift;
  int64_t c_prime;

  memset(g, 0, sizeof(*g));
  if (y == 0)
    return;
  g->active = 1;
  ej_cordic(EJ_COR_OP_VECTOR, 0, (int32_t)x, (int32_t)y, 0, &xo, &yo, &alpha, &shift);
  theta = -alpha;
  rho = theta;
  if (theta > (1 << 21)) {
    g->turn = 1;
    rho = theta - (1 << 22);
  } else if (theta < -(1 << 21)) {
    g->turn = -1;
    rho = theta + (1 << 22);
  }
  ej_cordic(EJ_COR_OP_ROTATE, 0, 0, 0, rho, &cosine, &sine, &zo, &shift);
  g->sine = (int32_t)ej_sat(ej_round_shift(sine, 5), EJ_SIN_W, 0);
  c_prime = ej_round_shift(((int64_t)1 << 22) - cosine, 3);
  if (c_prime < 0)
    c_prime = 0;
  if (c_prime > (1 << EJ_OMC_W) - 1)
    c_prime = (1 << EJ_OMC_W) - 1;
  g->omc = (int32_t)c_prime;
}

static void givens_apply(const struct esp_givens *g, int32_t *a, int32_t *b, int *sat)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t old_a = *a;
  int32_t r0;
  int32_t r1;

  if (!g->active)
    return;
  if (g->turn > 0) {
    *a = -*b;
    *b = old_a;
  } else if (g->turn < 0) {
    *a = *b;
    *b = -old_a;
  }
  *sat += ej_lane(EJ_ROT_OP_ROTATE, 0, 0, *a, *b, g->omc, g->sine, 0, 0, &acc0, &acc1, &r0, &r1);
  *a = r0;
  *b = r1;
}

#define H(i, j) h[(i) * EJ_K_MAX + (j)]

static void rotate_rows(int32_t *h, const struct esp_givens *g, int p, int first, int last, int *sat)
{
  int col;
  for (col = first; col <= last; col++)
    givens_apply(g, &H(p, col), &H(p + 1, col), sat);
}

static void rotate_cols(int32_t *h, const struct esp_givens *g, int p, int first, int last, int *sat)
{
  int row;
  for (row = first; row <= last; row++)
    givens_apply(g, &H(row, p), &H(row, p + 1), sat);
}

static void qr_step(int32_t *h, int lo, int hi, int exceptional, int *sat)
{
  struct esp_givens g[EJ_K_MAX];
  int64_t mu = H(hi, hi) + (exceptional ? magnitude(H(hi, hi - 1)) : 0);
  int j;

  for (j = lo; j <= hi; j++)
    H(j, j) = (int32_t)ej_sat(H(j, j) - mu, EJ_A_W, 0);
  for (j = lo; j < hi; j++) {
    givens_angle(H(j, j), H(j + 1, j), &g[j]);
    rotate_rows(h, &g[j], j, lo, hi, sat);
    H(j + 1, j) = 0;
  }
  for (j = lo; j < hi; j++)
    rotate_cols(h, &g[j], j, lo, hi, sat);
  for (j = lo; j <= hi; j++)
    H(j, j) = (int32_t)ej_sat(H(j, j) + mu, EJ_A_W, 0);
}

/* one dot gives (a - e) ((a - e) >> 6) and b (c >> 6) */
static int complex_pair(const int32_t *h, int lo, int *sat)
{
  int64_t diff = ej_sat((int64_t)H(lo, lo) - H(lo + 1, lo + 1), EJ_A_W, 0);
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  *sat += ej_lane(EJ_ROT_OP_DOT, 0, 0, (int32_t)diff, H(lo, lo + 1), (int32_t)(diff >> 6), 0, 0,
                  H(lo + 1, lo) >> 6, &acc0, &acc1, &r0, &r1);
  return acc0 + 4 * acc1 < 0;
}

void ej_esp_qr(int k, const int32_t *h_in, int32_t *nu, int *count, int *steps, int *cap, int *fewer, int *sat)
{
  int32_t h[EJ_K_MAX * EJ_K_MAX];
  int hi = k - 1;
  int exceptional = 0;
  int c;
  int r;

  memset(nu, 0, sizeof(int32_t) * EJ_K_MAX);
  *count = 0;
  *steps = 0;
  *cap = 0;
  *fewer = 0;
  *sat = 0;
  if (k < 1 || k > EJ_K_MAX)
    return;
  memcpy(h, h_in, sizeof(h));

  /* hessenberg */
  for (c = 0; c + 2 < k; c++)
    for (r = k - 1; r >= c + 2; r--) {
      struct esp_givens g;
      givens_angle(H(r - 1, c), H(r, c), &g);
      rotate_rows(h, &g, r - 1, 0, k - 1, sat);
      H(r, c) = 0;
      rotate_cols(h, &g, r - 1, 0, k - 1, sat);
    }

  /* bottom-up deflation; a complex pair can leave hi below 0 */
  while (hi >= 0) {
    int lo = hi;
    int64_t before;

    if (hi == 0) {
      nu[(*count)++] = H(0, 0);
      break;
    }
    while (lo > 0 && magnitude(H(lo, lo - 1)) > EJ_ESP_DEFLATE)
      lo--;
    if (lo == hi) {
      nu[(*count)++] = H(hi, hi);
      hi--;
      exceptional = 0;
      continue;
    }
    if (hi == lo + 1 && complex_pair(h, lo, sat)) {
      nu[(*count)++] = (int32_t)(((int64_t)H(lo, lo) + H(hi, hi)) >> 1);
      *fewer = 1;
      hi -= 2;
      exceptional = 0;
      continue;
    }
    if (*steps == EJ_ESP_QR_CAP) {
      for (r = 0; r <= hi; r++)
        nu[(*count)++] = H(r, r);
      *cap = 1;
      break;
    }
    before = magnitude(H(hi, hi - 1));
    qr_step(h, lo, hi, exceptional, sat);
    (*steps)++;
    exceptional = 2 * magnitude(H(hi, hi - 1)) > before;
  }
}

#undef H

void ej_esp_ang(int k, int m_sel, int q, int32_t d, const int32_t *nu, int count, int32_t *angle, int *nang)
{
  int64_t phi = 0;
  int n;

  memset(angle, 0, sizeof(int32_t) * EJ_K_MAX);
  *nang = 0;
  if (k < 1 || k > EJ_K_MAX || count < 0 || count > EJ_K_MAX)
    return;
  if (k >= 2 && m_sel >= 0 && m_sel <= k)
    phi = pencil_phi[k - 2][m_sel];

  for (n = 0; n < count; n++) {
    int64_t x = magnitude(d);
    int64_t y = d < 0 ? -(int64_t)nu[n] : nu[n];
    int64_t limit = (int64_t)1 << 23;
    int32_t xo;
    int32_t yo;
    int32_t z;
    int shift = 0;
    int cordic_shift;
    int32_t u;
    int slot;

    if (q >= 0)
      x *= (int64_t)1 << q;
    else
      y *= (int64_t)1 << -q;
    while ((x >> shift) >= limit || (y >> shift) >= limit || (y >> shift) < -limit)
      shift++;
    ej_cordic(EJ_COR_OP_VECTOR, 0, (int32_t)(x >> shift), (int32_t)(y >> shift), 0, &xo, &yo, &z, &cordic_shift);
    u = (int32_t)ej_sext(ej_round_shift(z + phi, 7), EJ_Q15_W);

    /* ascending */
    slot = n;
    while (slot > 0 && angle[slot - 1] > u) {
      angle[slot] = angle[slot - 1];
      slot--;
    }
    angle[slot] = u;
  }
  *nang = count;
}

/* shared by the dpi wrappers and the selftest */
int32_t ej_esp_pencil_constant(int k, int m, int which)
{
  if (k < 2 || k > EJ_K_MAX || m < 0 || m > k)
    return 0;
  if (which == 0)
    return pencil_cos[k - 2][m];
  if (which == 1)
    return pencil_sin[k - 2][m];
  return pencil_phi[k - 2][m];
}

void ej_esp(struct ej_job *job)
{
  int32_t a_in[EJ_N * EJ_N];
  int32_t a2[EJ_N * EJ_N];
  int32_t eig2[EJ_N];
  int32_t angle1;
  int k = job->k;
  int size = 2 * k;
  int sat = 0;
  int flags = 0;
  int cap;
  int fewer;
  int i;
  int j;

  memset(job->angle, 0, sizeof(job->angle));
  memset(job->peak_m, 0, sizeof(job->peak_m));
  memset(job->peak_e, 0, sizeof(job->peak_e));
  job->found = 0;
  job->sweeps2 = 0;
  job->qr2 = 0;
  if (job->code != EJ_CODE_OK || k == 0 || (job->flags & (1 << EJ_FLAG_ZERO_SIGNAL)))
    return;

  ej_esp_tls(job->desc.m, k, job->idx_sig, job->v, job->esp_ag, &job->esp_trace, &angle1, &sat);
  job->sat += (uint32_t)sat;
  if (k == 1) {
    job->angle[0] = angle1;
    job->found = 1;
    return;
  }

  /* second solve at size 2k */
  memset(a_in, 0, sizeof(a_in));
  for (i = 0; i < size; i++)
    for (j = 0; j < size; j++)
      a_in[EJ_AT(i, j)] = job->esp_ag[i * 2 * EJ_K_MAX + j];
  ej_jac(size, job->cfg.thresh, (int)job->esp_trace, a_in, a2, job->esp_v2, eig2, job->esp_idx2, &job->sweeps2,
         &flags, &job->sat);
  job->flags |= flags;

  ej_esp_pen(k, job->esp_idx2, job->esp_v2, job->esp_h, &job->esp_q, &job->esp_d, &job->esp_m_sel, &sat);
  job->sat += (uint32_t)sat;
  ej_esp_qr(k, job->esp_h, job->esp_nu, &job->esp_count, &job->qr2, &cap, &fewer, &sat);
  job->sat += (uint32_t)sat;
  if (cap)
    job->flags |= 1 << EJ_FLAG_SWEEP_CAP;
  if (fewer)
    job->flags |= 1 << EJ_FLAG_FEWER_PEAKS;
  ej_esp_ang(k, job->esp_m_sel, job->esp_q, job->esp_d, job->esp_nu, job->esp_count, job->angle, &job->found);
}
