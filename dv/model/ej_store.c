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
