/* Acquisition of a burst scene through the model's filter bank */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "acq_conf_file.h"
#include "plk_model.h"

int main(int argc, char **argv) {
  FILE *scene;
  char line[256];
  int32_t num_ch = 32, acq_n = 512, variant = 0, frames = 0;
  unsigned long long seed = 1;
  double sigma = 1000.0;
  int32_t length;
  long frame = 0;

  if (argc != 3) {
    fprintf(stderr, "usage: %s scene confirmations\n", argv[0]);
    return 2;
  }
  scene = fopen(argv[1], "r");
  if (!scene) {
    perror(argv[1]);
    return 1;
  }

  /* Read the build, the noise and the bursts */
  while (fgets(line, sizeof line, scene)) {
    char keyword[16];
    int32_t channel;
    double offset, start, snr, phase;
    if (sscanf(line, "%15s", keyword) != 1) continue;
    if (!strcmp(keyword, "config") && sscanf(line, "%*s %d %d %d", &num_ch, &acq_n, &variant) == 3) {
      if (plk_model_config(num_ch, 64, acq_n, 512, 2048) < 0) break;
      plk_scene_clear(seed);
      plk_scene_noise(sigma);
    } else if (!strcmp(keyword, "seed") && sscanf(line, "%*s %llu", &seed) == 1) {
      plk_scene_clear(seed);
      plk_scene_noise(sigma);
    } else if (!strcmp(keyword, "noise") && sscanf(line, "%*s %lf", &sigma) == 1) {
      plk_scene_noise(sigma);
    } else if (!strcmp(keyword, "frames") && sscanf(line, "%*s %d", &frames) == 1) {
    } else if (!strcmp(keyword, "burst") &&
               sscanf(line, "%*s %d %lf %lf %lf %lf", &channel, &offset, &start, &snr, &phase) == 5) {
      int32_t burst = plk_scene_burst(channel, offset, 0.0, start, plk_snr_amplitude(snr, sigma));
      if (burst < 0) break;
      plk_burst_phase(burst, phase);
    } else {
      fprintf(stderr, "strong: cannot read '%s' in %s\n", keyword, argv[1]);
      fclose(scene);
      return 1;
    }
  }
  fclose(scene);
  if (plk_model_error()[0]) {
    fprintf(stderr, "strong: %s\n", plk_model_error());
    return 1;
  }

  /* Print the model's notes when asked, for a replayed scene */
  if (getenv("PLK_VERBOSE")) plk_model_verbose(atoi(getenv("PLK_VERBOSE")));

  /* Load the prototype and enable every channel */
  plk_chz_reset();
  plk_acq_reset();
  plk_acq_thresholds(0x100, 0xC0, 0xC0);
  plk_acq_channel_enable(num_ch >= 32 ? 0xFFFFFFFFu : ((1u << num_ch) - 1u));
  length = plk_coef_design(variant);
  if (length < 0) {
    fprintf(stderr, "strong: %s\n", plk_model_error());
    return 1;
  }
  for (int32_t i = 0; i < length; i++) plk_chz_coef_write(i, plk_coef(i));
  plk_chz_swap();

  /* Run the filter bank and acquisition frame by frame */
  while (frame < frames) {
    if (plk_chz_push(plk_scene_next())) {
      for (int32_t c = 0; c < num_ch; c++) plk_acq_push_frame_sample(c, plk_chz_out(c));
      plk_acq_end_frame();
      frame++;
    }
  }

  /* Write the confirmations in the testbench's format */
  return acq_write_confirmations(argv[2]);
}
