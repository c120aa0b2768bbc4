#include <stdio.h>
#include <string.h>

#include "ej_model.h"

/* stdin holds hex numbers: 256 cfg words, 32 descriptor bytes, the snapshot bytes and then ring, index, desc_err
   and snap_err. There are 128 (NX + 1) snapshot bytes, snapshot n from byte 128 n, where NX is descriptor byte 22.
   A descriptor with NX above 7 is malformed and is followed by 128 bytes. */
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
  unsigned int head[256 + 32];
  unsigned int bytes[EJ_MODEL_SNAP_BYTES];
  unsigned int tail[4];
  unsigned int extra;
  int32_t cfg[EJ_CFG_WORDS];
  uint8_t desc[32];
  uint8_t snap[EJ_MODEL_SNAP_BYTES];
  uint8_t rec[64];
  int32_t snap_prep[EJ_MODEL_PREP_WORDS];
  int32_t a_in[256];
  int32_t a_out[256];
  int32_t v_out[256];
  int32_t eig[16];
  int32_t idx[16];
  int trace;
  int blk_exp;
  int sweeps;
  int snap_bytes;
  int n;

  if (!read_words(head, 256 + 32)) {
    fprintf(stderr, "ej_model_cli: expected 256 cfg words and 32 descriptor bytes on stdin\n");
    return 2;
  }
  for (n = 0; n < 256; n++)
    cfg[n] = (int32_t)head[n];
  for (n = 0; n < 32; n++)
    desc[n] = (uint8_t)head[256 + n];

  snap_bytes = 128 * (desc[22] < 8 ? desc[22] + 1 : 1);
  if (!read_words(bytes, snap_bytes) || !read_words(tail, 4)) {
    fprintf(stderr, "ej_model_cli: expected %d snapshot bytes and 4 numbers after the descriptor\n", snap_bytes);
    return 2;
  }
  if (scanf("%x", &extra) == 1) {
    fprintf(stderr, "ej_model_cli: more numbers on stdin than the descriptor asks for\n");
    return 2;
  }
  memset(snap, 0, sizeof(snap));
  for (n = 0; n < snap_bytes; n++)
    snap[n] = (uint8_t)bytes[n];

  ej_model_job(cfg, desc, snap, (int)tail[0], (int)tail[1], (int)tail[2], (int)tail[3], rec);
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
