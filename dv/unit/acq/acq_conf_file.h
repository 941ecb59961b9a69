/* Confirmation file of the acquisition tests */

#ifndef ACQ_CONF_FILE_H
#define ACQ_CONF_FILE_H

#include <stdint.h>
#include <stdio.h>

#include "plk_model.h"

/* Write the model's confirmations in the testbench's format */
static int acq_write_confirmations(const char *path) {
  FILE *out = fopen(path, "w");
  if (!out) {
    perror(path);
    return 1;
  }
  fprintf(out, "%d %d %d\n", plk_acq_conf_count(), plk_acq_dup_count(), 0);
  for (int32_t i = 0; i < plk_acq_conf_count(); i++) {
    int32_t ch, frac, freq, metric;
    uint32_t frame;
    plk_acq_conf_get(i, &ch, &frame, &frac, &freq, &metric);
    fprintf(out, "%d %u %d %u %d %d\n", ch, frame, frac, (uint32_t)freq, metric, plk_acq_conf_disabled(i));
  }
  return fclose(out) != 0;
}

#endif
