/* Reference model internals */

#ifndef PLK_MODEL_INT_H
#define PLK_MODEL_INT_H

#include <stdint.h>

#include "plk_model.h"

#define PLK_PI 3.14159265358979323846

struct plk_build {
  int32_t num_ch;
  int32_t num_ctx;
  int32_t acq_n;
  int32_t max_pilot_spacing;
  int32_t max_payload;
  int32_t ring_depth;
  int32_t verbose;
};

extern struct plk_build plk_cfg;

int32_t plk_fail(const char *format, ...);
void plk_note(int32_t level, const char *format, ...);

/* Libm-free arithmetic so that results do not depend on the C library */
void plk_cis_turns(double turns, double *cosine, double *sine);
double plk_sin(double x);
double plk_cos(double x);
double plk_log(double x);
double plk_exp(double x);
double plk_bessel_i0(double x);
int64_t plk_round(double x);
uint64_t plk_mix64(uint64_t x);
double plk_hash_uniform(uint64_t key);
void plk_hash_gauss_pair(uint64_t key, double *first, double *second);

/* Fixed-point helpers */
int32_t plk_sat(int64_t value, int32_t bits);
int64_t plk_rshift_round(int64_t value, int32_t shift);
int32_t plk_sext(uint64_t value, int32_t bits);
uint32_t plk_pack_iq(int32_t re, int32_t im);
int32_t plk_iq_re(uint32_t sample);
int32_t plk_iq_im(uint32_t sample);
int32_t plk_frame_after(uint32_t a, uint32_t b);

/* Channel geometry */
double plk_channel_centre_hz(int32_t channel);
double plk_input_rate(void);

#endif
