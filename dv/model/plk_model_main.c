/* Reference model driver */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plk_model.h"

static void usage(void) {
  fprintf(stderr,
          "usage: plk_model coef [VARIANT]\n"
          "       plk_model wave OUT COUNT SEED SIGMA [CH OFFSET_HZ RATE START SNR_DB]...\n"
          "       plk_model block SCENE SAMPLES_OUT RECORDS_OUT\n");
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

/* Add the events that load the prototype, swap it in and enable every channel */
static void setup_events(uint32_t frame, int32_t num_ch) {
  int32_t length = plk_coef_design(0);
  for (int32_t i = 0; i < length; i++)
    plk_block_event(frame, PLK_EV_COEF, (uint32_t)i, (uint32_t)plk_coef(i), 0);
  plk_block_event(frame, PLK_EV_SWAP, 0, 0, 0);
  plk_block_event(frame, PLK_EV_CTRL, 0xA1, 0, 0);
  plk_block_event(frame, PLK_EV_CH_ENABLE, num_ch >= 32 ? 0xffffffffu : (1u << num_ch) - 1, 0, 0);
}

/*
 * Run a scene file through the block model. Each line is a keyword and its
 * values: config, seed, noise, samples, cycles, setup, burst or event.
 */
static int run_block(int argc, char **argv) {
  FILE *scene, *samples, *records;
  char line[512];
  long count = 0, line_number = 0;
  double sigma = 0.0, cycles = 32.0;
  int32_t num_ch = 32;

  if (argc != 5) {
    usage();
    return 2;
  }
  scene = fopen(argv[2], "r");
  if (!scene) {
    perror(argv[2]);
    return 1;
  }
  plk_scene_clear(1);
  plk_block_reset();
  while (fgets(line, sizeof line, scene)) {
    char keyword[32];
    int32_t a[5];
    uint32_t u[4];
    double d[5];
    unsigned long long seed;
    line_number++;
    if (sscanf(line, "%31s", keyword) != 1 || keyword[0] == '#') continue;
    if (!strcmp(keyword, "config") &&
        sscanf(line, "%*s %d %d %d %d %d", &a[0], &a[1], &a[2], &a[3], &a[4]) == 5) {
      if (plk_model_config(a[0], a[1], a[2], a[3], a[4]) < 0) break;
      num_ch = a[0];
      plk_block_reset();
    } else if (!strcmp(keyword, "seed") && sscanf(line, "%*s %llu", &seed) == 1) {
      plk_scene_clear(seed);
    } else if (!strcmp(keyword, "noise") && sscanf(line, "%*s %lf", &sigma) == 1) {
      plk_scene_noise(sigma);
    } else if (!strcmp(keyword, "samples") && sscanf(line, "%*s %ld", &count) == 1) {
    } else if (!strcmp(keyword, "cycles") && sscanf(line, "%*s %lf", &cycles) == 1) {
    } else if (!strcmp(keyword, "setup") && sscanf(line, "%*s %u", &u[0]) == 1) {
      setup_events(u[0], num_ch);
    } else if (!strcmp(keyword, "burst") &&
               sscanf(line, "%*s %d %lf %lf %lf %lf %x %x %lf %llu", &a[0], &d[0], &d[1], &d[2],
                      &d[3], &u[0], &u[1], &d[4], &seed) == 9) {
      int32_t burst = plk_scene_burst(a[0], d[0], d[1], d[2],
                                      plk_snr_amplitude(d[3], sigma > 0 ? sigma : 1.0));
      if (burst < 0 || plk_burst_cfg(burst, u[0], u[1]) < 0) break;
      plk_burst_phase(burst, d[4]);
      plk_burst_payload_seed(burst, seed);
    } else if (!strcmp(keyword, "event") &&
               sscanf(line, "%*s %u %d %x %x %x", &u[0], &a[0], &u[1], &u[2], &u[3]) == 5) {
      if (plk_block_event(u[0], a[0], u[1], u[2], u[3]) < 0) break;
    } else {
      fprintf(stderr, "plk_model: %s:%ld: cannot read '%s'\n", argv[2], line_number, keyword);
      fclose(scene);
      return 1;
    }
  }
  fclose(scene);
  if (plk_model_error()[0]) {
    fprintf(stderr, "plk_model: %s\n", plk_model_error());
    return 1;
  }

  /* Generate the input and run the block */
  samples = fopen(argv[3], "w");
  records = fopen(argv[4], "w");
  if (!samples || !records) {
    perror("plk_model");
    return 1;
  }
  for (long n = 0; n < count; n++) {
    uint32_t sample = plk_scene_next();
    fprintf(samples, "%08x\n", sample);
    plk_block_push(sample, (uint64_t)(n * cycles));
    if (n % 1000000 == 999999) fprintf(stderr, "plk_model: %ld samples, %d records\n", n + 1, plk_rec_count());
  }

  /* Write each closed record as its words, one record per line */
  for (int32_t r = 0; r < plk_rec_count(); r++) {
    for (int32_t w = 0; w < plk_rec_words(r); w++)
      fprintf(records, "%s%016llx", w ? " " : "", (unsigned long long)plk_rec_word(r, w));
    fprintf(records, "\n");
  }
  fclose(samples);
  fclose(records);
  fprintf(stderr, "plk_model: %ld samples, %d records, %d bursts still running\n", count,
          plk_rec_count(), plk_block_finish());
  return 0;
}

int main(int argc, char **argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  if (getenv("PLK_NUM_CH")) plk_model_config(atoi(getenv("PLK_NUM_CH")), 64, 512, 512, 2048);
  if (!strcmp(argv[1], "coef")) return run_coef(argc, argv);
  if (!strcmp(argv[1], "wave")) return run_wave(argc, argv);
  if (!strcmp(argv[1], "block")) return run_block(argc, argv);
  usage();
  return 2;
}
