/* Filter-bank prototype design */

#include <math.h>

#include "plk_model_int.h"

#define MAX_COEF (PLK_NUM_TAPS * PLK_MAX_NUM_CH)

static int32_t coef_table[MAX_COEF];
static int32_t coef_ready;

/*
 * Kaiser-windowed sinc in channel units: the cutoff is given in Hz at the
 * input rate, so the response is the same at every NUM_CH.
 */
static void design(double cutoff_hz, double beta, double gain) {
  int32_t length = PLK_NUM_TAPS * plk_cfg.num_ch;
  double rate = plk_input_rate();
  double proto[MAX_COEF];
  double sum = 0.0;
  double centre = (length - 1) / 2.0;
  double norm = plk_bessel_i0(beta);

  /* Compute the windowed sinc */
  for (int32_t n = 0; n < length; n++) {
    double t = n - centre;
    double x = 2.0 * cutoff_hz / rate;
    double sinc = (t == 0.0) ? x : plk_sin(PLK_PI * x * t) / (PLK_PI * t);
    double r = 2.0 * t / (length - 1);
    double window = plk_bessel_i0(beta * sqrt(1.0 - r * r)) / norm;
    proto[n] = sinc * window;
    sum += proto[n];
  }

  /* Scale to the requested gain per branch and round */
  for (int32_t n = 0; n < length; n++)
    coef_table[n] = plk_sat(plk_round(proto[n] / sum * plk_cfg.num_ch * gain), 16);
  coef_ready = 1;
}

int32_t plk_coef_design(int32_t variant) {
  switch (variant) {
    case 0:
      design(320e3, 5.65, 16384.0);
      break;
    case 1:
      design(300e3, 7.0, 16384.0);
      break;

    default:
      return plk_fail("no coefficient design %d", variant);
  }
  return PLK_NUM_TAPS * plk_cfg.num_ch;
}

int32_t plk_coef(int32_t index) {
  if (!coef_ready) plk_coef_design(0);
  if (index < 0 || index >= PLK_NUM_TAPS * plk_cfg.num_ch) return plk_fail("coefficient %d", index);
  return coef_table[index];
}
