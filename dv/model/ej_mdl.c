#include <assert.h>

#include "ej_model_int.h"

static const int32_t log_table[64] = {
  0, 92, 182, 271, 358, 445, 530, 613,
  696, 778, 858, 937, 1016, 1093, 1169, 1244,
  1319, 1392, 1465, 1536, 1607, 1677, 1746, 1814,
  1882, 1949, 2015, 2080, 2145, 2208, 2272, 2334,
  2396, 2457, 2518, 2578, 2637, 2696, 2754, 2812,
  2869, 2926, 2982, 3037, 3092, 3146, 3200, 3254,
  3307, 3359, 3412, 3463, 3514, 3565, 3615, 3665,
  3715, 3764, 3812, 3861, 3908, 3956, 4003, 4050
};

/* round(4096 n log2 n), index n */
static const int32_t entropy_table[17] = {
  0, 0, 8192, 19476, 32768, 47553, 63528, 80492, 98304,
  116856, 136066, 155868, 176208, 197041, 218329, 240039, 262144
};

/* multiplier and shift of the division by n */
static const int32_t mean_mult[17] = {
  0, 65536, 65536, 43691, 32768, 26214, 21845, 18725, 16384,
  14564, 13107, 11916, 10923, 10082, 9362, 8738, 8192
};

int32_t ej_mdl_lg(int64_t value)
{
  int lead = 0;
  int64_t fraction;
  while (value >> (lead + 1))
    lead++;
  fraction = ((value << 6) >> lead) - 64;
  return 4096 * lead + log_table[fraction];
}

static int64_t lane0(int op, int shift, int64_t a0, int64_t b0, int64_t a1, int64_t b1, uint32_t *sat)
{
  int64_t acc0 = 0;
  int64_t acc1 = 0;
  int32_t r0;
  int32_t r1;
  *sat += (uint32_t)ej_lane(op, shift, 0, (int32_t)a0, (int32_t)a1, (int32_t)b0, (int32_t)b1, 0, 0, &acc0, &acc1,
                            &r0, &r1);
  return op == EJ_ROT_OP_CMUL ? r0 : acc0;
}

/* real snapshot vectors behind the covariance, two per subarray and snapshot */
int ej_mdl_vectors(int m, int l, int nx)
{
  return 2 * (l - m + 1) * (nx + 1);
}

void ej_mdl(struct ej_job *job)
{
  int64_t lambda[EJ_N];
  int m = job->desc.m;
  int vectors = ej_mdl_vectors(m, job->desc.l, job->desc.nx);
  int rank = m < vectors ? m : vectors;
  int kmax = rank - 1 < EJ_K_MAX ? rank - 1 : EJ_K_MAX;
  int64_t noise_sum = 0;
  int count;
  int i;
  int k;

  job->k = 0;
  job->noise = 0;
  if (job->flags & (1 << EJ_FLAG_ZERO_SIGNAL))
    return;
  assert(vectors >= 2 && vectors <= 464);

  for (i = 0; i < m; i++)
    lambda[i] = job->eig[i] < 1 ? 1 : job->eig[i];

  if (job->desc.k != 0 && job->desc.my == 0) {
    job->k = job->desc.k;
  } else {
    int64_t best = 0;
    for (k = 0; k <= kmax; k++) {
      int64_t sum = 0;
      int64_t logs = 0;
      int64_t x;
      int64_t w;
      int n = rank - k;
      for (i = k; i < rank; i++) {
        sum += lambda[i];
        logs += ej_mdl_lg(lambda[i]);
      }
      x = lane0(EJ_ROT_OP_DOT, 0, ej_mdl_lg(sum), n, -(entropy_table[n] + logs), 1, &job->sat);
      assert(x > -(1 << 21) && x < (1 << 21) && 2 * vectors < (1 << (EJ_LANE_B_W - 1)));
      w = lane0(EJ_ROT_OP_DOT, 0, x, 2 * vectors, ej_mdl_lg(vectors), k * (2 * rank - k), &job->sat);
      if (k == 0 || w < best) {
        best = w;
        job->k = k;
      }
    }

    /* an arm of a 2-D job takes a non-zero KREQ as its limit */
    if (job->desc.k != 0 && job->k > job->desc.k)
      job->k = job->desc.k;
  }

  /* noise mean over all m - k smallest */
  for (i = job->k; i < m; i++)
    noise_sum += lambda[i];
  if (noise_sum > (1 << 23) - 1)
    noise_sum = (1 << 23) - 1;
  count = m - job->k;
  job->noise = (int32_t)lane0(EJ_ROT_OP_CMUL, count == 1 ? 16 : 17, noise_sum, mean_mult[count], 0, 0, &job->sat);

  for (k = 0; k < EJ_K_MAX; k++) {
    job->eig_sig[k] = k < job->k ? job->eig[k] : 0;
    job->idx_sig[k] = k < job->k ? job->idx[k] : 0;
  }
}
