/* Model setup, arithmetic and random numbers */

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "plk_model_int.h"

struct plk_build plk_cfg = {32, 64, 512, 512, 2048, 1024, 0};

static char error_text[256];

static uint64_t rng_state[4] = {1, 2, 3, 4};
static int32_t gauss_have;
static double gauss_keep;

int32_t plk_fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(error_text, sizeof error_text, format, args);
  va_end(args);
  if (plk_cfg.verbose > 0) fprintf(stderr, "plk_model: %s\n", error_text);
  return -1;
}

void plk_note(int32_t level, const char *format, ...) {
  va_list args;
  if (plk_cfg.verbose < level) return;
  va_start(args, format);
  fprintf(stderr, "plk_model: ");
  vfprintf(stderr, format, args);
  fprintf(stderr, "\n");
  va_end(args);
}

const char *plk_model_error(void) { return error_text; }

void plk_model_verbose(int32_t level) { plk_cfg.verbose = level; }

static int32_t is_power_of_two(int32_t value) {
  return value > 0 && (value & (value - 1)) == 0;
}

int32_t plk_model_config(int32_t num_ch, int32_t num_ctx, int32_t acq_n,
                         int32_t max_pilot_spacing, int32_t max_payload) {
  if (!is_power_of_two(num_ch) || num_ch < 2 || num_ch > PLK_MAX_NUM_CH)
    return plk_fail("NUM_CH %d is not supported", num_ch);
  if (num_ctx < 1 || num_ctx > PLK_MAX_NUM_CTX)
    return plk_fail("NUM_CTX %d is not supported", num_ctx);
  if (!is_power_of_two(acq_n) || acq_n < 64 || acq_n > 4096)
    return plk_fail("ACQ_N %d is not supported", acq_n);
  if (max_pilot_spacing < 32 || max_pilot_spacing > 1023)
    return plk_fail("MAX_PILOT_SPACING %d is not supported", max_pilot_spacing);
  if (max_payload < 1 || max_payload > 4095)
    return plk_fail("MAX_PAYLOAD %d is not supported", max_payload);
  plk_cfg.num_ch = num_ch;
  plk_cfg.num_ctx = num_ctx;
  plk_cfg.acq_n = acq_n;
  plk_cfg.max_pilot_spacing = max_pilot_spacing;
  plk_cfg.max_payload = max_payload;
  plk_cfg.ring_depth = 4 * acq_n > 2048 ? 4 * acq_n : 2048;
  return 0;
}

/* Fixed point */

int32_t plk_sat(int64_t value, int32_t bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -((int64_t)1 << (bits - 1));
  if (value > high) return (int32_t)high;
  if (value < low) return (int32_t)low;
  return (int32_t)value;
}

int64_t plk_rshift_round(int64_t value, int32_t shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

int32_t plk_sext(uint64_t value, int32_t bits) {
  uint64_t mask = (bits >= 64) ? ~0ull : ((1ull << bits) - 1);
  uint64_t sign = 1ull << (bits - 1);
  value &= mask;
  return (int32_t)(int64_t)((value ^ sign) - sign);
}

uint32_t plk_pack_iq(int32_t re, int32_t im) {
  return ((uint32_t)(uint16_t)im << 16) | (uint16_t)re;
}

int32_t plk_iq_re(uint32_t sample) { return (int16_t)(sample & 0xffff); }

int32_t plk_iq_im(uint32_t sample) { return (int16_t)(sample >> 16); }

int32_t plk_frame_after(uint32_t a, uint32_t b) {
  return (int32_t)(a - b) > 0;
}

double plk_input_rate(void) { return plk_cfg.num_ch * 320e3; }

double plk_channel_centre_hz(int32_t channel) {
  if (channel < plk_cfg.num_ch / 2) return channel * 320e3;
  return (channel - plk_cfg.num_ch) * 320e3;
}

/* Elementary functions from IEEE operations only */

int64_t plk_round(double x) {
  return (x >= 0.0) ? (int64_t)(x + 0.5) : -(int64_t)(-x + 0.5);
}

static double sin_poly(double x) {
  double x2 = x * x;
  double term = x;
  double sum = x;
  for (int k = 1; k < 12; k++) {
    term *= -x2 / ((2.0 * k) * (2.0 * k + 1.0));
    sum += term;
  }
  return sum;
}

static double cos_poly(double x) {
  double x2 = x * x;
  double term = 1.0;
  double sum = 1.0;
  for (int k = 1; k < 12; k++) {
    term *= -x2 / ((2.0 * k - 1.0) * (2.0 * k));
    sum += term;
  }
  return sum;
}

/* Reduce to a quarter turn and pick the octant */
static void sincos_reduce(double x, double *sine, double *cosine) {
  double turns = x / (2.0 * PLK_PI);
  double quarter = turns * 4.0;
  int64_t q = plk_round(quarter);
  double r = (quarter - (double)q) * (PLK_PI / 2.0);
  double s = sin_poly(r);
  double c = cos_poly(r);
  switch ((int)(q & 3)) {
    case 0:
      *sine = s;
      *cosine = c;
      break;
    case 1:
      *sine = c;
      *cosine = -s;
      break;
    case 2:
      *sine = -s;
      *cosine = -c;
      break;
    default:
      *sine = -c;
      *cosine = s;
      break;
  }
}

void plk_cis_turns(double turns, double *cosine, double *sine) {
  double frac = turns - (double)plk_round(turns);
  sincos_reduce(2.0 * PLK_PI * frac, sine, cosine);
}

double plk_sin(double x) {
  double s, c;
  sincos_reduce(x, &s, &c);
  return s;
}

double plk_cos(double x) {
  double s, c;
  sincos_reduce(x, &s, &c);
  return c;
}

double plk_log(double x) {
  int exponent = 0;
  double sum, term, y, y2;
  if (x <= 0.0) return -1e308;
  while (x >= 2.0) {
    x *= 0.5;
    exponent++;
  }
  while (x < 1.0) {
    x *= 2.0;
    exponent--;
  }
  if (x > 1.4142135623730951) {
    x *= 0.5;
    exponent++;
  }

  /* Use the atanh series, which converges fast around one */
  y = (x - 1.0) / (x + 1.0);
  y2 = y * y;
  term = y;
  sum = 0.0;
  for (int k = 0; k < 30; k++) {
    sum += term / (2.0 * k + 1.0);
    term *= y2;
  }
  return 2.0 * sum + exponent * 0.69314718055994530942;
}

double plk_exp(double x) {
  double n = (double)plk_round(x / 0.69314718055994530942);
  double r = x - n * 0.69314718055994530942;
  double term = 1.0;
  double sum = 1.0;
  for (int k = 1; k < 25; k++) {
    term *= r / k;
    sum += term;
  }
  while (n > 0) {
    sum *= 2.0;
    n -= 1.0;
  }
  while (n < 0) {
    sum *= 0.5;
    n += 1.0;
  }
  return sum;
}

double plk_bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  double half = x / 2.0;
  for (int k = 1; k < 60; k++) {
    term *= (half / k) * (half / k);
    sum += term;
    if (term < sum * 1e-17) break;
  }
  return sum;
}

/* Counter-based generator for the noise */

uint64_t plk_mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

double plk_hash_uniform(uint64_t key) {
  return ((plk_mix64(key) >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

void plk_hash_gauss_pair(uint64_t key, double *first, double *second) {
  double u1 = plk_hash_uniform(key * 2);
  double u2 = plk_hash_uniform(key * 2 + 1);
  double angle = 2.0 * PLK_PI * u2;
  double radius = sqrt(-2.0 * plk_log(u1));
  *first = radius * plk_cos(angle);
  *second = radius * plk_sin(angle);
}

/* Sequential generator, xoshiro256** */

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void plk_rng_seed(uint64_t seed) {
  for (int k = 0; k < 4; k++) rng_state[k] = plk_mix64(seed + (uint64_t)k * 0x632be59bd9b4e019ull);
  gauss_have = 0;
}

uint64_t plk_rng_u64(void) {
  uint64_t result = rotl(rng_state[1] * 5, 7) * 9;
  uint64_t t = rng_state[1] << 17;
  rng_state[2] ^= rng_state[0];
  rng_state[3] ^= rng_state[1];
  rng_state[1] ^= rng_state[2];
  rng_state[0] ^= rng_state[3];
  rng_state[2] ^= t;
  rng_state[3] = rotl(rng_state[3], 45);
  return result;
}

double plk_rng_uniform(void) {
  return ((plk_rng_u64() >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

double plk_rng_gauss(void) {
  double first, second;
  if (gauss_have) {
    gauss_have = 0;
    return gauss_keep;
  }
  plk_hash_gauss_pair(plk_rng_u64(), &first, &second);
  gauss_keep = second;
  gauss_have = 1;
  return first;
}
