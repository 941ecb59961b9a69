/* Reference model driver */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plk_model.h"

static void usage(void) {
  fprintf(stderr,
          "usage: plk_model coef [variant]\n"
          "       plk_model wave OUT COUNT SEED SIGMA [CH OFFSET_HZ RATE START SNR_DB]...\n");
}

/* Print the prototype, one coefficient per line */
static int run_coef(int argc, char **argv) {
  int32_t variant = argc > 2 ? atoi(argv[2]) : 0;
  int32_t length = plk_coef_design(variant);
  if (length < 0) return 1;
  for (int32_t n = 0; n < length; n++) printf("%d\n", plk_coef(n));
  return 0;
}

/* Write input samples as hex words, one per line */
static int run_wave(int argc, char **argv) {
  FILE *out;
  long count;
  double sigma;
  if (argc < 6 || (argc - 6) % 5 != 0) {
    usage();
    return 2;
  }
  count = atol(argv[3]);
  sigma = atof(argv[5]);
  plk_scene_clear(strtoull(argv[4], 0, 0));
  plk_scene_noise(sigma);
  for (int k = 6; k < argc; k += 5) {
    double amplitude = plk_snr_amplitude(atof(argv[k + 4]), sigma > 0 ? sigma : 1.0);
    if (plk_scene_burst(atoi(argv[k]), atof(argv[k + 1]), atof(argv[k + 2]), atof(argv[k + 3]),
                        amplitude) < 0) {
      fprintf(stderr, "plk_model: %s\n", plk_model_error());
      return 1;
    }
  }
  out = strcmp(argv[2], "-") ? fopen(argv[2], "w") : stdout;
  if (!out) {
    perror(argv[2]);
    return 1;
  }
  for (long n = 0; n < count; n++) fprintf(out, "%08x\n", plk_scene_next());
  if (out != stdout) fclose(out);
  fprintf(stderr, "plk_model: wrote %ld samples\n", count);
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  if (getenv("PLK_NUM_CH"))
    plk_model_config(atoi(getenv("PLK_NUM_CH")), 64, 512, 512, 2048);
  if (!strcmp(argv[1], "coef")) return run_coef(argc, argv);
  if (!strcmp(argv[1], "wave")) return run_wave(argc, argv);
  usage();
  return 2;
}
