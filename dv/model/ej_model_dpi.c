#include "svdpi.h"

#include "ej_model.h"
#include "ej_model_int.h"

#ifdef __cplusplus
extern "C" {
#endif

void ej_dpi_cordic(int op, int gain, int x, int y, int z, int *xo, int *yo, int *zo, int *shift)
{
  ej_model_cordic(op, gain, x, y, z, xo, yo, zo, shift);
}

void ej_dpi_lane(int op, int shift, int vsat, int a0, int a1, int b0, int b1, int b2, int b3, long long *acc0,
                 long long *acc1, int *r0, int *r1, int *sat)
{
  int64_t acc_0 = *acc0;
  int64_t acc_1 = *acc1;
  ej_model_lane(op, shift, vsat, a0, a1, b0, b1, b2, b3, &acc_0, &acc_1, r0, r1, sat);
  *acc0 = acc_0;
  *acc1 = acc_1;
}

void ej_dpi_jac_run(int m, int thresh, int trace, const int *a_in, int *a_out, int *v_out, int *eig, int *idx,
                    int *sweeps, int *flags)
{
  ej_model_jac_run(m, thresh, trace, a_in, a_out, v_out, eig, idx, sweeps, flags);
}

void ej_dpi_job(const int *cfg, const unsigned char *desc, const unsigned char *snap, int ring, int index,
                int desc_err, int snap_err, unsigned char *rec)
{
  ej_model_job(cfg, desc, snap, ring, index, desc_err, snap_err, rec);
}

void ej_dpi_job_inject(const int *cfg, const unsigned char *desc, const unsigned char *snap, int ring, int index,
                       int desc_err, int snap_err, int inject, unsigned char *rec, int *taken, int *fault, int *count)
{
  uint32_t word;
  ej_model_job_inject(cfg, desc, snap, ring, index, desc_err, snap_err, inject, rec, taken, &word, count);
  *fault = (int)word;
}

void ej_dpi_job_trace(int *snap_prep, int *a_in, int *a_out, int *v_out, int *eig, int *idx, int *trace,
                      int *blk_exp, int *sweeps)
{
  ej_model_job_trace(snap_prep, a_in, a_out, v_out, eig, idx, trace, blk_exp, sweeps);
}

void ej_dpi_job_trace_arm(int arm, int *snap_prep, int *a_in, int *a_out, int *v_out, int *eig, int *idx, int *trace,
                          int *blk_exp, int *sweeps)
{
  ej_model_job_trace_arm(arm, snap_prep, a_in, a_out, v_out, eig, idx, trace, blk_exp, sweeps);
}

int ej_dpi_store_flip(int field, int row, int col, int m, int sweeps, int signal, int first, int *read)
{
  return (int)ej_model_store_flip(field, row, col, m, sweeps, signal, first, read);
}

int ej_dpi_store_misread(int row, int col, int other, int m, int sweeps, int signal, int read, int v_parity_differs)
{
  return (int)ej_model_store_misread(row, col, other, m, sweeps, signal, read, v_parity_differs);
}

int ej_dpi_store_flip_esp(int field, int row, int col, int m, int sweeps, int k, int passes, int sweeps2, int first,
                          int *read)
{
  return (int)ej_model_store_flip_esp(field, row, col, m, sweeps, k, passes, sweeps2, first, read);
}

int ej_dpi_store_misread_esp(int row, int col, int other, int m, int sweeps, int k, int passes, int sweeps2, int read,
                             int v_parity_differs)
{
  return (int)ej_model_store_misread_esp(row, col, other, m, sweeps, k, passes, sweeps2, read, v_parity_differs);
}

void ej_dpi_prep_cov(const int *cfg, const unsigned char *desc, const unsigned char *snap, int *snap_prep, int *a_in,
                     int *trace, int *blk_exp, int *flags)
{
  ej_model_prep_cov(cfg, desc, snap, snap_prep, a_in, trace, blk_exp, flags);
}

void ej_dpi_back(int m, int l, int kreq, int flags, int start, int step, int count, const int *eig, const int *idx,
                 const int *v, int *k, int *noise, int *eig_out, int *eigidx, int *angle, int *peakm, int *peake,
                 int *flags_out)
{
  ej_model_back(m, l, kreq, flags, start, step, count, eig, idx, v, k, noise, eig_out, eigidx, angle, peakm, peake,
                flags_out);
}

void ej_dpi_back_nx(int m, int l, int nx, int kreq, int flags, int start, int step, int count, const int *eig,
                    const int *idx, const int *v, int *k, int *noise, int *eig_out, int *eigidx, int *angle, int *peakm,
                    int *peake, int *flags_out)
{
  ej_model_back_nx(m, l, nx, kreq, flags, start, step, count, eig, idx, v, k, noise, eig_out, eigidx, angle, peakm,
                   peake, flags_out);
}

void ej_dpi_back_arm(int m, int l, int nx, int kreq, int alt_m, int flags, int start, int step, int count,
                     const int *eig, const int *idx, const int *v, int *k, int *noise, int *eig_out, int *eigidx,
                     int *angle, int *peakm, int *peake, int *flags_out, int *found)
{
  ej_model_back_arm(m, l, nx, kreq, alt_m, flags, start, step, count, eig, idx, v, k, noise, eig_out, eigidx, angle,
                    peakm, peake, flags_out, found);
}

void ej_dpi_pair(int l, int ly, int nx, int job_exp, int fx, const int *u, int fy, const int *v, const int *window,
                 int *k, int *angle, int *angle_y, int *peakm, int *peake, int *weak_pair, long long *pair_sum,
                 long long *group_sum)
{
  int64_t p[16];
  int64_t g[16];
  int n;
  ej_model_pair(l, ly, nx, job_exp, fx, u, fy, v, window, k, angle, angle_y, peakm, peake, weak_pair, p, g);
  for (n = 0; n < 16; n++) {
    pair_sum[n] = p[n];
    group_sum[n] = g[n];
  }
}

void ej_dpi_job_esp(int arm, int *ag, int *trace, int *v2, int *idx2, int *sweeps2, int *h, int *q, int *d, int *m_sel,
                    int *nu, int *count, int *steps)
{
  uint32_t sum;
  ej_model_job_esp(arm, ag, &sum, v2, idx2, sweeps2, h, q, d, m_sel, nu, count, steps);
  *trace = (int)sum;
}

void ej_dpi_esp_tls(int m, int k, const int *eigidx, const int *v, int *ag, int *trace, int *angle1, int *sat)
{
  uint32_t sum;
  ej_esp_tls(m, k, eigidx, v, ag, &sum, angle1, sat);
  *trace = (int)sum;
}

void ej_dpi_esp_pen(int k, const int *idx2, const int *v2, int *h, int *q, int *d, int *m_sel, int *sat)
{
  ej_esp_pen(k, idx2, v2, h, q, d, m_sel, sat);
}

void ej_dpi_esp_qr(int k, const int *h, int *nu, int *count, int *steps, int *cap, int *fewer, int *sat)
{
  ej_esp_qr(k, h, nu, count, steps, cap, fewer, sat);
}

void ej_dpi_esp_ang(int k, int m_sel, int q, int d, const int *nu, int count, int *angle, int *nang)
{
  ej_esp_ang(k, m_sel, q, d, nu, count, angle, nang);
}

#ifdef __cplusplus
}
#endif
