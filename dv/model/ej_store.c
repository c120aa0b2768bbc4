#include "ej_model_int.h"

uint32_t ej_store_fault_word(int field, int row, int col, int phase)
{
  uint32_t bank = (uint32_t)((row + col) % EJ_BANKS);
  uint32_t word = (uint32_t)(2 * row + col / EJ_BANKS);
  return (1u << EJ_STORE_FAULT_VALID) | ((uint32_t)field << EJ_STORE_FAULT_FIELD) |
         (bank << EJ_STORE_FAULT_BANK_LSB) | (word << EJ_STORE_FAULT_WORD_LSB) |
         ((uint32_t)phase << EJ_STORE_FAULT_PHASE_LSB);
}

/* the first pass that reads the field fails on every row, row 0 first, and a row is one read up to
   M = 8 and two above */
void ej_store_inject(struct ej_job *job, int inject)
{
  int reads;

  job->inject_taken = 0;
  job->store_fault = 0;
  job->store_count = 0;
  if (!(inject & ((1 << EJ_INJ_A) | (1 << EJ_INJ_V))) || job->code != EJ_CODE_OK)
    return;
  job->inject_taken = 1;
  if (job->flags & (1 << EJ_FLAG_ZERO_SIGNAL))
    return;

  reads = job->desc.m <= EJ_BANKS ? job->desc.m : 2 * job->desc.m;
  if (inject & (1 << EJ_INJ_A))
    job->store_fault = ej_store_fault_word(EJ_MS_FIELD_A, 0, 0, EJ_MS_PHASE_APASS);
  else
    job->store_fault = ej_store_fault_word(EJ_MS_FIELD_V, 0, 0, EJ_MS_PHASE_VPASS);
  job->store_count = reads;
  job->code = EJ_CODE_STORE_ERROR;
}

/* Reads of a kept element in a job that ran the given sweeps: the first A pass, an A and a V read in every step,
   an off-norm read after every sweep, and the spectrum's column load last if the column is a signal column */
int ej_store_read_phase(int m, int sweeps, int signal, int read)
{
  int steps = m % 2 == 0 ? m - 1 : m;
  int sweep_reads = 2 * steps + 1;
  int along;

  if (read == 0)
    return EJ_MS_PHASE_APASS;
  if (read < 0 || read > sweeps * sweep_reads + signal)
    return -1;
  if (read == sweeps * sweep_reads + 1)
    return EJ_MS_PHASE_SPEC;
  along = (read - 1) % sweep_reads;
  if (along == 2 * steps)
    return EJ_MS_PHASE_OFF;
  return along % 2 == 0 ? EJ_MS_PHASE_APASS : EJ_MS_PHASE_VPASS;
}

/* Every read of the element checks A's bit, so a corrupted A is reported by the next read whatever its phase.
   V's bit is checked only by the V pass and the spectrum. */
uint32_t ej_model_store_flip(int field, int row, int col, int m, int sweeps, int signal, int first, int *read)
{
  int n;
  int phase;

  *read = -1;
  if (row >= m || col >= m)
    return 0;
  for (n = first; (phase = ej_store_read_phase(m, sweeps, signal, n)) >= 0; n++) {
    if (field == EJ_MS_FIELD_A || phase == EJ_MS_PHASE_VPASS || phase == EJ_MS_PHASE_SPEC) {
      *read = n;
      return ej_store_fault_word(field, row, col, phase);
    }
  }
  return 0;
}

/* The macro returns the word at other with its own A and A parity, while V's parity bit comes from the named
   word. A's check fails when the two addresses differ in an odd number of bits, V's when the two V values differ
   in parity, and A is reported first. */
uint32_t ej_model_store_misread(int row, int col, int other, int m, int sweeps, int signal, int read,
                                int v_parity_differs)
{
  int word = 2 * row + col / EJ_BANKS;
  int phase = ej_store_read_phase(m, sweeps, signal, read);
  int distance = word ^ other;
  int a_fail = 0;

  if (row >= m || col >= m || phase < 0)
    return 0;
  while (distance) {
    a_fail ^= distance & 1;
    distance >>= 1;
  }
  if (a_fail)
    return ej_store_fault_word(EJ_MS_FIELD_A, row, col, phase);
  if (v_parity_differs && (phase == EJ_MS_PHASE_VPASS || phase == EJ_MS_PHASE_SPEC))
    return ej_store_fault_word(EJ_MS_FIELD_V, row, col, phase);
  return 0;
}

/* Reads of element (row, col) in an ESPRIT job: those of the M x M solve, one in each accumulation pass of G if the
   element is below M, and for K of 2 or more, if the element lies in the 2K x 2K block, those of the second solve
   and one in each of the K + 3 pencil passes. The block is rewritten between the last accumulation pass and the
   second solve, so read n is taken to follow the latest write of the element. */
int ej_store_read_phase_esp(int row, int col, int m, int sweeps, int k, int passes, int sweeps2, int read)
{
  int in_first = row < m && col < m;
  int in_block = k >= 2 && row < 2 * k && col < 2 * k;
  int first_reads = in_first ? 1 + sweeps * (2 * (m % 2 == 0 ? m - 1 : m) + 1) : 0;
  int sub_reads = in_first && k >= 1 ? passes : 0;
  int second_reads = in_block ? 1 + sweeps2 * (2 * (2 * k - 1) + 1) : 0;
  int pencil_reads = in_block ? k + 3 : 0;

  if (read < 0)
    return -1;
  if (read < first_reads)
    return ej_store_read_phase(m, sweeps, 0, read);
  read -= first_reads;
  if (read < sub_reads)
    return EJ_MS_PHASE_ESP_SUB;
  read -= sub_reads;
  if (read < second_reads)
    return ej_store_read_phase(2 * k, sweeps2, 0, read);
  read -= second_reads;
  if (read < pencil_reads)
    return EJ_MS_PHASE_ESP_PEN;
  return -1;
}

static int reads_v(int phase)
{
  return phase == EJ_MS_PHASE_VPASS || phase == EJ_MS_PHASE_SPEC || phase == EJ_MS_PHASE_ESP_SUB ||
         phase == EJ_MS_PHASE_ESP_PEN;
}

uint32_t ej_model_store_flip_esp(int field, int row, int col, int m, int sweeps, int k, int passes, int sweeps2,
                                 int first, int *read)
{
  int n;
  int phase;

  *read = -1;
  if (first < 0)
    return 0;
  for (n = first; (phase = ej_store_read_phase_esp(row, col, m, sweeps, k, passes, sweeps2, n)) >= 0; n++) {
    if (field == EJ_MS_FIELD_A || reads_v(phase)) {
      *read = n;
      return ej_store_fault_word(field, row, col, phase);
    }
  }
  return 0;
}

uint32_t ej_model_store_misread_esp(int row, int col, int other, int m, int sweeps, int k, int passes, int sweeps2,
                                    int read, int v_parity_differs)
{
  int word = 2 * row + col / EJ_BANKS;
  int phase = ej_store_read_phase_esp(row, col, m, sweeps, k, passes, sweeps2, read);
  int distance = word ^ other;
  int a_fail = 0;

  if (phase < 0)
    return 0;
  while (distance) {
    a_fail ^= distance & 1;
    distance >>= 1;
  }
  if (a_fail)
    return ej_store_fault_word(EJ_MS_FIELD_A, row, col, phase);
  if (v_parity_differs && reads_v(phase))
    return ej_store_fault_word(EJ_MS_FIELD_V, row, col, phase);
  return 0;
}
