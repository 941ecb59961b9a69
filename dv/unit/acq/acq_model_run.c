/* Run the reference model's acquisition over a case's channel samples */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "acq_conf_file.h"
#include "plk_model.h"

int main(int argc, char **argv) {
  int32_t num_ch, acq_n, frames;
  FILE *in, *enables;
  char path[4096];
  int next_frame = -1;
  int binary;
  unsigned int next_mask = 0;

  if (argc != 5) {
    fprintf(stderr, "usage: %s case_dir num_ch acq_n frames\n", argv[0]);
    return 2;
  }
  num_ch = atoi(argv[2]);
  acq_n = atoi(argv[3]);
  frames = atoi(argv[4]);
  if (plk_model_config(num_ch, 64, acq_n, 512, 2048) != 0) {
    fprintf(stderr, "model: %s\n", plk_model_error());
    return 1;
  }
  plk_acq_reset();
  plk_acq_thresholds(0x100, 0xC0, 0xC0);
  plk_acq_channel_enable(num_ch >= 32 ? 0xFFFFFFFFu : ((1u << num_ch) - 1u));

  /* Channel enable changes, each applied from its frame on */
  snprintf(path, sizeof path, "%s/enable.txt", argv[1]);
  enables = fopen(path, "r");
  if (enables && fscanf(enables, "%d %x", &next_frame, &next_mask) != 2) next_frame = -1;

  /* Feed every frame, from big-endian words in ring.bin or from ring.hex */
  snprintf(path, sizeof path, "%s/ring.bin", argv[1]);
  in = fopen(path, "rb");
  binary = in != NULL;
  if (!in) {
    snprintf(path, sizeof path, "%s/ring.hex", argv[1]);
    in = fopen(path, "r");
  }
  if (!in) {
    fprintf(stderr, "model: cannot open %s\n", path);
    return 1;
  }
  for (int32_t f = 0; f < frames; f++) {
    while (next_frame >= 0 && next_frame <= f) {
      plk_acq_channel_enable(next_mask);
      printf("model: frame %d, channel enables %x\n", f, next_mask);
      if (fscanf(enables, "%d %x", &next_frame, &next_mask) != 2) next_frame = -1;
    }
    for (int32_t c = 0; c < num_ch; c++) {
      unsigned int sample;
      unsigned char bytes[4];
      int got;
      if (binary) {
        got = fread(bytes, 1, 4, in) == 4;
        sample = (unsigned int)bytes[0] << 24 | (unsigned int)bytes[1] << 16 | (unsigned int)bytes[2] << 8 | bytes[3];
      } else {
        got = fscanf(in, "%x", &sample) == 1;
      }
      if (!got) {
        fprintf(stderr, "model: %s ends at frame %d\n", path, f);
        return 1;
      }
      plk_acq_push_frame_sample(c, sample);
    }
    plk_acq_end_frame();
    if (f % (binary ? 100000 : 2000) == 0) printf("model: frame %d, %d confirmations\n", f, plk_acq_conf_count());
  }
  fclose(in);
  if (enables) fclose(enables);

  /* Write the confirmations in the testbench's format */
  snprintf(path, sizeof path, "%s/model.txt", argv[1]);
  if (acq_write_confirmations(path)) return 1;
  printf("model: %d confirmations, %d duplicates\n", plk_acq_conf_count(), plk_acq_dup_count());
  return 0;
}
