#ifndef EJ_MODEL_H
#define EJ_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* matrices are row-major with a row stride of 16 whatever M is */
#define EJ_MODEL_STRIDE 16

/* cfg word indices */
#define EJ_CFG_THRESH 0
#define EJ_CFG_LOAD 1
#define EJ_CFG_Y_ARM 2
#define EJ_CFG_CHMAP 32
#define EJ_CFG_CAL 128
#define EJ_CFG_WORDS 256

void ej_model_cordic(int op, int gain, int x, int y, int z, int *xo, int *yo, int *zo, int *shift);

void ej_model_lane(int op, int shift, int vsat, int a0, int a1, int b0, int b1, int b2, int b3,
                   int64_t *acc0, int64_t *acc1, int *r0, int *r1, int *sat);

void ej_model_jac_run(int m, int thresh, int trace, const int32_t *a_in, int32_t *a_out, int32_t *v_out,
                      int32_t *eig, int32_t *idx, int *sweeps, int *flags);

/* snap holds up to eight snapshots of 128 bytes, snapshot n at byte 128 n, and only snapshots 0 to NX are read;
   snap_prep has 512 entries, prepared snapshot n at entry 64 n with zeros above NX */
#define EJ_MODEL_SNAP_BYTES 1024
#define EJ_MODEL_PREP_WORDS 512

void ej_model_job(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int ring, int index,
                  int desc_err, int snap_err, uint8_t *rec);

/* inject holds the STORE_INJECT bits (A bit 0, V bit 1) pending when the job was accepted; fault is the
   STORE_FAULT value that the job leaves (0 for none) and count its STORE_COUNT increment */
void ej_model_job_inject(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int ring, int index,
                         int desc_err, int snap_err, int inject, uint8_t *rec, int *taken, uint32_t *fault,
                         int *count);

/* STORE_FAULT value of a field (A 0, V 1) of element (row, col) corrupted before read first of its word in a job
   of size m that ran the given sweeps, signal set if the spectrum reads its column; read is the read that reports
   it, or -1 with a value of 0 when no read checks it */
uint32_t ej_model_store_flip(int field, int row, int col, int m, int sweeps, int signal, int first, int *read);

/* STORE_FAULT value of read n of element (row, col) served from word other of its bank, 0 when the check
   passes */
uint32_t ej_model_store_misread(int row, int col, int other, int m, int sweeps, int signal, int read,
                                int v_parity_differs);

/* the same for an ESPRIT job of model order k, with passes accumulation passes of G and sweeps2 sweeps of the
   second solve; an element of the 2K x 2K block counts its reads from the first one after ej_esp rewrites it */
uint32_t ej_model_store_flip_esp(int field, int row, int col, int m, int sweeps, int k, int passes, int sweeps2,
                                 int first, int *read);
uint32_t ej_model_store_misread_esp(int row, int col, int other, int m, int sweeps, int k, int passes, int sweeps2,
                                    int read, int v_parity_differs);

void ej_model_job_trace(int32_t *snap_prep, int32_t *a_in, int32_t *a_out, int32_t *v_out, int32_t *eig,
                        int32_t *idx, int *trace, int *blk_exp, int *sweeps);

/* the same for arm 0 or 1 of a 2-D job, and with arm 2 the pairing window in snap_prep (the other outputs zero);
   ej_model_job_trace gives arm 0 of a 2-D job, and a 1-D job gives its own values for every arm */
void ej_model_job_trace_arm(int arm, int32_t *snap_prep, int32_t *a_in, int32_t *a_out, int32_t *v_out,
                            int32_t *eig, int32_t *idx, int *trace, int *blk_exp, int *sweeps);

/* the ESPRIT values of the last job (of arm 0 or 1 of a 2-D job), zero where the job did not reach them: AG at row
   stride 8 and its trace, V and the sorted indices of the second solve, H at row stride 4 with its shift q, d, the
   pencil rotation m, the eigenvalues in the order found and the QR steps */
void ej_model_job_esp(int arm, int32_t *ag, uint32_t *trace, int32_t *v2, int32_t *idx2, int *sweeps2, int32_t *h,
                      int *q, int32_t *d, int *m_sel, int32_t *nu, int *count, int *steps);

void ej_model_prep_cov(const int32_t *cfg, const uint8_t *desc, const uint8_t *snap, int32_t *snap_prep,
                       int32_t *a_in, int *trace, int *blk_exp, int *flags);

void ej_model_back(int m, int l, int kreq, int flags, int start, int step, int count, const int32_t *eig,
                   const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out, int32_t *eigidx,
                   int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out);

/* ej_model_back for a job of nx + 1 snapshots, which changes only the observation count of mdl */
void ej_model_back_nx(int m, int l, int nx, int kreq, int flags, int start, int step, int count, const int32_t *eig,
                      const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out, int32_t *eigidx,
                      int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out);

/* ej_model_back_nx for an arm of a 2-D job: with alt_m not zero a non-zero kreq limits the estimate, and found is
   the number of angles reported */
void ej_model_back_arm(int m, int l, int nx, int kreq, int alt_m, int flags, int start, int step, int count,
                       const int32_t *eig, const int32_t *idx, const int32_t *v, int *k, int *noise, int32_t *eig_out,
                       int32_t *eigidx, int32_t *angle, int32_t *peakm, int32_t *peake, int *flags_out, int *found);

/* pairing from the pairing window (512 entries as snap_prep) and the angles of both arms in their ANGLE order;
   pair_sum[4 i + j] is P of x angle i and y angle j, group_sum[4 i + k] is G of long-arm angles i < k */
void ej_model_pair(int l, int ly, int nx, int job_exp, int fx, const int32_t *u, int fy, const int32_t *v,
                   const int32_t *window, int *k, int32_t *angle, int32_t *angle_y, int32_t *peakm, int32_t *peake,
                   int *weak_pair, int64_t *pair_sum, int64_t *group_sum);

#ifdef __cplusplus
}
#endif

#endif
