#include <stdio.h>

#include "ej_model.h"

/* stdin holds hex numbers: 256 cfg words, 32 descriptor bytes, 128 snapshot bytes, ring, index, desc_err, snap_err */
static int read_words(unsigned int *words, int count)
{
  int n;
  for (n = 0; n < count; n++)
    if (scanf("%x", &words[n]) != 1)
      return 0;
  return 1;
}

int main(void)
{
  unsigned int words[256 + 32 + 128 + 4];
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[128];
  uint8_t rec[64];
  int32_t snap_prep[64];
  int32_t a_in[256];
  int32_t a_out[256];
  int32_t v_out[256];
  int32_t eig[16];
  int32_t idx[16];
  int trace;
  int blk_exp;
  int sweeps;
  int n;

  if (!read_words(words, 256 + 32 + 128 + 4)) {
    fprintf(stderr, "ej_model_cli: expected %d hex numbers on stdin\n", 256 + 32 + 128 + 4);
    return 2;
  }
  for (n = 0; n < 256; n++)
    cfg[n] = (int32_t)words[n];
  for (n = 0; n < 32; n++)
    desc[n] = (uint8_t)words[256 + n];
  for (n = 0; n < 128; n++)
    snap[n] = (uint8_t)words[288 + n];

  ej_model_job(cfg, desc, snap, (int)words[416], (int)words[417], (int)words[418], (int)words[419], rec);
  ej_model_job_trace(snap_prep, a_in, a_out, v_out, eig, idx, &trace, &blk_exp, &sweeps);

  printf("record");
  for (n = 0; n < 64; n++)
    printf(" %02x", rec[n]);
  printf("\ntrace %d\nblk_exp %d\nsweeps %d\neig", trace, blk_exp, sweeps);
  for (n = 0; n < 16; n++)
    printf(" %d", eig[n]);
  printf("\nidx");
  for (n = 0; n < 16; n++)
    printf(" %d", idx[n]);
  printf("\n");
  return 0;
}
