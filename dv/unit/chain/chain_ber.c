/* Demodulation BER of the rot-to-llr chain, measured on the reference model */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plk_model.h"

#define FS 640000.0
#define RATE_CODE 3
#define SPS 32
#define PILOT_LEN 16
#define SPACING 256
#define PAYLOAD 2048
#define LEAD 16
#define SPAN 8
#define TABLE_STEPS 1024
#define MAX_SYM (32 + PILOT_LEN * (1 + PAYLOAD / SPACING) + PAYLOAD + 64)

static uint64_t rng_state = 0x853c49e6748fea9bull;
static double pulse_table[2][2 * SPAN * TABLE_STEPS + 2];

static uint64_t rng_next(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static double uniform(void) { return ((double)(rng_next() >> 11) + 0.5) / 9007199254740992.0; }

static double gauss(void) { return sqrt(-2.0 * log(uniform())) * cos(2.0 * M_PI * uniform()); }

/* Unit-energy root-raised-cosine pulse, t in symbols */
static double rrc(double t, double alpha) {
  double den;
  if (fabs(t) < 1e-12) return 1.0 - alpha + 4.0 * alpha / M_PI;
  if (fabs(fabs(t) - 1.0 / (4.0 * alpha)) < 1e-9)
    return alpha / sqrt(2.0) *
           ((1.0 + 2.0 / M_PI) * sin(M_PI / (4.0 * alpha)) + (1.0 - 2.0 / M_PI) * cos(M_PI / (4.0 * alpha)));
  den = M_PI * t * (1.0 - 16.0 * alpha * alpha * t * t);
  return (sin(M_PI * t * (1.0 - alpha)) + 4.0 * alpha * t * cos(M_PI * t * (1.0 + alpha))) / den;
}

static double pulse(int rolloff, double t) {
  double x = (t + SPAN) * TABLE_STEPS;
  int i = (int)floor(x);
  double f = x - i;
  if (i < 0 || i >= 2 * SPAN * TABLE_STEPS) return 0.0;
  return pulse_table[rolloff][i] * (1.0 - f) + pulse_table[rolloff][i + 1] * f;
}

static int16_t sat16(double v) {
  double r = floor(v + 0.5);
  if (r > 32767.0) r = 32767.0;
  if (r < -32768.0) r = -32768.0;
  return (int16_t)r;
}

struct burst {
  int rolloff, interp;
  uint32_t sync, f0, acq_word;
  int tfrac;
  double toff, freq, rate, theta, drift, amp, sigma;
  int nsym;
  int symbol[MAX_SYM + LEAD];
  int bit[PAYLOAD];
};

static struct burst b;

static void make_burst(double esn0) {
  int k, sym = 0;
  double residual, terr;
  b.rolloff = (int)(rng_next() & 1);
  b.interp = (int)(rng_next() & 1);
  b.sync = (uint32_t)rng_next();
  b.f0 = (uint32_t)rng_next();
  b.tfrac = (int)(rng_next() % 256);
  terr = (uniform() - 0.5) * 0.4 * SPS / 4.0;
  b.toff = 32.0 * (1 << RATE_CODE) + b.tfrac / 256.0 + terr;
  b.freq = (uniform() - 0.5) * 200000.0;
  residual = (uniform() - 0.5) * 625.0;
  b.acq_word = (uint32_t)(int64_t)floor((b.freq - residual) / FS * 4294967296.0 + 0.5);
  b.rate = (uniform() - 0.5) * 2000.0;
  b.theta = 2.0 * M_PI * uniform();
  b.drift = (uniform() - 0.5) * 4e-5;
  b.amp = 3000.0;
  b.sigma = b.amp * sqrt(SPS / (2.0 * esn0));

  for (k = 0; k < LEAD; k++) b.symbol[sym++] = (rng_next() & 1) ? -1 : 1;
  for (k = 0; k < 32; k++) b.symbol[sym++] = ((b.sync >> (31 - k)) & 1) ? -1 : 1;
  for (k = 0; k < PILOT_LEN; k++) b.symbol[sym++] = 1;
  for (k = 0; k < PAYLOAD; k++) {
    b.bit[k] = (int)(rng_next() & 1);
    b.symbol[sym++] = b.bit[k] ? -1 : 1;
    if ((k + 1) % SPACING == 0 || k == PAYLOAD - 1)
      for (int p = 0; p < PILOT_LEN; p++) b.symbol[sym++] = 1;
  }
  b.nsym = sym;
}

/* Channel sample at a frame offset from the first data frame */
static uint32_t channel_sample(int offset) {
  double ts = SPS * (1.0 + b.drift), rel = offset - b.toff, acc = 0.0, rel_s, phase, re, im;
  int kc = (int)floor(rel / ts - 0.5);
  for (int k = kc - SPAN; k <= kc + SPAN + 1; k++) {
    int index = k + LEAD;
    if (index >= 0 && index < b.nsym) acc += b.symbol[index] * pulse(b.rolloff, (rel - (k + 0.5) * ts) / ts);
  }
  rel_s = rel / FS;
  phase = b.theta + 2.0 * M_PI * (b.freq * rel_s + 0.5 * b.rate * rel_s * rel_s);
  re = b.amp * acc * cos(phase) + b.sigma * gauss();
  im = b.amp * acc * sin(phase) + b.sigma * gauss();
  return ((uint32_t)(uint16_t)sat16(im) << 16) | (uint16_t)sat16(re);
}

static void clear_outputs(void) {
  for (int s = 0; s < 6; s++) plk_stage_out_clear(s);
}

/* Run one burst through the chain, return its bit errors, missing bits counted as errors */
static long run_burst(int id, long *complete) {
  uint32_t arg[5];
  int kind, tid, ch, ends_before = plk_end_count(), ended = 0, llrs = 0;
  uint32_t frame, end_frame = 0;
  long errors = 0;
  int max_frames = (b.nsym + 40) * SPS;

  memset(arg, 0, sizeof arg);
  arg[0] = RATE_CODE | (b.rolloff << 2) | (1u << 3) | (b.interp << 4) | ((uint32_t)SPACING << 8) |
           ((uint32_t)PAYLOAD << 20);
  arg[1] = b.sync;
  arg[2] = (uint32_t)b.tfrac << 8;
  arg[2] |= b.acq_word << 16;
  arg[3] = b.acq_word >> 16;
  arg[4] = b.f0 + (32u << RATE_CODE);
  if (plk_chain_push(1, id, id & 31, b.f0, arg) < 0) {
    fprintf(stderr, "model: %s\n", plk_model_error());
    exit(1);
  }
  clear_outputs();

  for (int offset = 0; offset < max_frames && !ended; offset++) {
    memset(arg, 0, sizeof arg);
    arg[0] = channel_sample(offset);
    if (plk_chain_push(2, id, id & 31, b.f0 + (uint32_t)offset, arg) < 0) {
      fprintf(stderr, "model: %s\n", plk_model_error());
      exit(1);
    }
    for (int i = 0; i < plk_stage_out_count(5); i++) {
      plk_stage_out_get(5, i, &kind, &tid, &ch, &frame, arg);
      if (kind != 2) continue;
      if (llrs < PAYLOAD && (((int8_t)(arg[0] & 0xff)) < 0) != (b.bit[llrs] != 0)) errors++;
      llrs++;
    }
    clear_outputs();
    if (plk_end_count() > ends_before) {
      int eid, code;
      plk_end_get(ends_before, &eid, &end_frame, &code);
      ended = 1;
      if (code == 0 && llrs == PAYLOAD) (*complete)++;
    }
  }

  memset(arg, 0, sizeof arg);
  plk_chain_push(3, id, id & 31, ended ? end_frame : b.f0 + (uint32_t)max_frames, arg);
  clear_outputs();
  if (llrs < PAYLOAD) errors += PAYLOAD - llrs;
  return errors;
}

int main(int argc, char **argv) {
  long symbols = argc > 1 ? atol(argv[1]) : 300000;
  int npoints = argc > 2 ? 2 : 1;
  double target_ebn0_db = 10.0 * log10(4.7748);
  double points[2] = {target_ebn0_db + 0.6, target_ebn0_db};
  int failed = 0, passed = 0;

  for (int a = 0; a < 2; a++)
    for (int i = 0; i <= 2 * SPAN * TABLE_STEPS + 1; i++)
      pulse_table[a][i] = rrc((double)i / TABLE_STEPS - SPAN, a ? 0.35 : 0.25);

  if (plk_model_config(32, 64, 512, 512, 2048) != 0) {
    fprintf(stderr, "model: %s\n", plk_model_error());
    return 1;
  }
  printf("BER of the rot-to-llr chain on the reference model, 20 ksym/s, %d pilots every %d symbols\n",
         PILOT_LEN, SPACING);

  for (int p = 0; p < npoints; p++) {
    double esn0 = pow(10.0, points[p] / 10.0);
    long bits = 0, errors = 0, complete = 0, bursts = 0;
    plk_chain_reset();
    while (bits < symbols) {
      make_burst(esn0);
      {
        long burst_errors = run_burst((int)(bursts % 64), &complete);
        if (burst_errors > PAYLOAD / 16) printf("    burst %ld: %ld bit errors\n", bursts, burst_errors);
        errors += burst_errors;
      }
      bits += PAYLOAD;
      bursts++;
      if (bursts % 32 == 0)
        printf("  Eb/N0 %.2f dB: %ld bursts, %ld bits, %ld errors so far\n", points[p], bursts, bits, errors);
    }
    printf("  Eb/N0 %.2f dB: BER %.3e over %ld bits, %ld of %ld bursts complete\n", points[p],
           (double)errors / bits, bits, complete, bursts);
    if (p == 0) {
      if ((double)errors / bits <= 1e-3) {
        passed++;
        printf("  pass  BER at %.2f dB (theory + 0.6 dB) is at most 1e-3\n", points[p]);
      } else {
        failed++;
        printf("  FAIL  BER at %.2f dB (theory + 0.6 dB) is at most 1e-3\n", points[p]);
      }
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
