/* Burst waveform generator */

#include <math.h>
#include <string.h>

#include "plk_model_int.h"

#define MAX_BURSTS 512
#define PULSE_SPAN 8

struct burst {
  double freq_hz;
  double rate_hz_s;
  double start;
  double amplitude;
  double theta0;
  double clock_ppm;
  int32_t rate_code;
  int32_t rolloff;
  int32_t pilot_len;
  int32_t pilot_spacing;
  int32_t payload_len;
  uint32_t sync_word;
  uint64_t payload_seed;
  int8_t *symbols;
  int32_t num_symbols;
  int32_t dirty;
  int32_t chirps;
  uint8_t bits[4096];
};

static struct {
  uint64_t seed;
  double sigma;
  int32_t count;
  uint64_t next_index;
  struct burst bursts[MAX_BURSTS];
  int8_t symbol_store[MAX_BURSTS][4096 + 32 + 16 * 130];
  double pulse_scale[2];
} scene;

static double chirp_period(void) { return PLK_CHIRP_N / 640e3; }

static double symbol_period(int32_t rate_code) {
  return (double)(4 << rate_code) / 640e3;
}

static double rolloff_value(int32_t code) { return code ? 0.35 : 0.25; }

/* Root-raised-cosine with unit energy per symbol period, x in periods */
static double rrc(double x, double beta) {
  double ax = x < 0 ? -x : x;
  double edge = 1.0 / (4.0 * beta);
  if (ax < 1e-12) return 1.0 - beta + 4.0 * beta / PLK_PI;
  if (fabs(ax - edge) < 1e-9) {
    double arg = PLK_PI / (4.0 * beta);
    return beta / sqrt(2.0) *
           ((1.0 + 2.0 / PLK_PI) * plk_sin(arg) +
            (1.0 - 2.0 / PLK_PI) * plk_cos(arg));
  }
  return (plk_sin(PLK_PI * x * (1.0 - beta)) +
          4.0 * beta * x * plk_cos(PLK_PI * x * (1.0 + beta))) /
         (PLK_PI * x * (1.0 - 16.0 * beta * beta * x * x));
}

/* Rescale the truncated pulse to unit energy */
static void pulse_setup(void) {
  for (int code = 0; code < 2; code++) {
    double beta = rolloff_value(code);
    double energy = 0.0;
    const int steps = 4096;
    for (int k = -PULSE_SPAN * steps; k <= PULSE_SPAN * steps; k++) {
      double v = rrc((double)k / steps, beta);
      double weight = (k == -PULSE_SPAN * steps || k == PULSE_SPAN * steps) ? 0.5 : 1.0;
      energy += weight * v * v;
    }
    energy /= steps;
    scene.pulse_scale[code] = 1.0 / sqrt(energy);
  }
}

static void build_symbols(struct burst *b) {
  int32_t n = 0;
  int32_t data = 0;
  int8_t *out = b->symbols;

  /* Send the sync word, most significant bit first */
  for (int k = 0; k < 32; k++) out[n++] = ((b->sync_word >> (31 - k)) & 1) ? -1 : 1;

  /* Add pilot block 0 */
  for (int k = 0; k < b->pilot_len; k++) out[n++] = 1;

  /* Add the segments and their closing pilot blocks */
  while (data < b->payload_len) {
    int32_t length = b->payload_len - data;
    if (length > b->pilot_spacing) length = b->pilot_spacing;
    for (int k = 0; k < length; k++) out[n++] = b->bits[data++] ? -1 : 1;
    for (int k = 0; k < b->pilot_len; k++) out[n++] = 1;
  }
  b->num_symbols = n;
  b->dirty = 0;
}

static void seed_bits(struct burst *b) {
  for (int k = 0; k < 4096; k++)
    b->bits[k] = (uint8_t)(plk_mix64(b->payload_seed * 0x100000001b3ull + (uint64_t)k) >> 63);
  b->dirty = 1;
}

void plk_scene_clear(uint64_t seed) {
  scene.seed = seed;
  scene.sigma = 0.0;
  scene.count = 0;
  scene.next_index = 0;
  pulse_setup();
}

void plk_scene_noise(double sigma) { scene.sigma = sigma; }

int32_t plk_scene_burst_abs(double freq_hz, double rate_hz_s, double start,
                            double amplitude) {
  struct burst *b;
  if (scene.count >= MAX_BURSTS) return plk_fail("scene holds %d bursts at most", MAX_BURSTS);
  if (scene.pulse_scale[0] == 0.0) pulse_setup();
  b = &scene.bursts[scene.count];
  memset(b, 0, sizeof *b);
  b->freq_hz = freq_hz;
  b->rate_hz_s = rate_hz_s;
  b->start = start;
  b->amplitude = amplitude;
  b->rate_code = 0;
  b->rolloff = 1;
  b->pilot_len = 16;
  b->pilot_spacing = 128;
  b->payload_len = 256;
  b->sync_word = 0x1ACFFC1Du;
  b->payload_seed = plk_mix64(scene.seed ^ (uint64_t)(scene.count + 1));
  b->symbols = scene.symbol_store[scene.count];
  seed_bits(b);
  return scene.count++;
}

int32_t plk_scene_burst(int32_t channel, double offset_hz, double rate_hz_s,
                        double start, double amplitude) {
  if (channel < 0 || channel >= plk_cfg.num_ch) return plk_fail("channel %d out of range", channel);
  return plk_scene_burst_abs(plk_channel_centre_hz(channel) + offset_hz, rate_hz_s, start,
                             amplitude);
}

/* Up-chirps of a preamble alone, timed as a burst whose preamble starts at start */
int32_t plk_scene_chirp(int32_t channel, double offset_hz, double start, double amplitude,
                        int32_t count) {
  int32_t burst;
  if (count < 1 || count > 8) return plk_fail("%d lone up-chirps", count);
  burst = plk_scene_burst(channel, offset_hz, 0.0, start, amplitude);
  if (burst >= 0) scene.bursts[burst].chirps = count;
  return burst;
}

static struct burst *get_burst(int32_t index) {
  if (index < 0 || index >= scene.count) {
    plk_fail("no burst %d", index);
    return 0;
  }
  return &scene.bursts[index];
}

int32_t plk_burst_format(int32_t burst, int32_t rate_code, int32_t rolloff,
                         int32_t pilot_len, int32_t pilot_spacing,
                         int32_t payload_len, uint32_t sync_word) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  if (rate_code < 0 || rate_code > 3) return plk_fail("rate code %d", rate_code);
  if (pilot_len != 8 && pilot_len != 16) return plk_fail("pilot length %d", pilot_len);
  if (pilot_spacing < 32 || pilot_spacing > plk_cfg.max_pilot_spacing)
    return plk_fail("pilot spacing %d", pilot_spacing);
  if (payload_len < 1 || payload_len > plk_cfg.max_payload)
    return plk_fail("payload length %d", payload_len);
  b->rate_code = rate_code;
  b->rolloff = rolloff ? 1 : 0;
  b->pilot_len = pilot_len;
  b->pilot_spacing = pilot_spacing;
  b->payload_len = payload_len;
  b->sync_word = sync_word;
  b->dirty = 1;
  return 0;
}

/* Format from a channel setting word as in SHADOW_CFG */
int32_t plk_burst_cfg(int32_t burst, uint32_t cfg, uint32_t sync_word) {
  return plk_burst_format(burst, (int32_t)(cfg & 3), (int32_t)((cfg >> 2) & 1),
                          ((cfg >> 3) & 1) ? 16 : 8, (int32_t)((cfg >> 8) & 0x3ff),
                          (int32_t)((cfg >> 20) & 0xfff), sync_word);
}

/* Symbol clock error, so that the symbols drift against the preamble */
int32_t plk_burst_clock(int32_t burst, double ppm) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  b->clock_ppm = ppm;
  return 0;
}

int32_t plk_burst_phase(int32_t burst, double theta0) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  b->theta0 = theta0;
  return 0;
}

int32_t plk_burst_payload_seed(int32_t burst, uint64_t seed) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  b->payload_seed = seed;
  seed_bits(b);
  return 0;
}

int32_t plk_burst_payload_bit(int32_t burst, int32_t index, int32_t value) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  if (index < 0 || index >= 4096) return plk_fail("payload bit %d", index);
  b->bits[index] = value ? 1 : 0;
  b->dirty = 1;
  return 0;
}

int32_t plk_burst_get_bit(int32_t burst, int32_t index) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  if (index < 0 || index >= 4096) return plk_fail("payload bit %d", index);
  return b->bits[index];
}

int32_t plk_burst_symbols(int32_t burst) {
  struct burst *b = get_burst(burst);
  if (!b) return -1;
  if (b->dirty) build_symbols(b);
  return b->num_symbols;
}

/* t_sync in input samples */
double plk_burst_tsync(int32_t burst) {
  struct burst *b = get_burst(burst);
  if (!b) return -1.0;
  return b->start + 10.0 * PLK_CHIRP_N * (plk_cfg.num_ch / 2);
}

double plk_snr_amplitude(double snr_db, double sigma) {
  double snr = plk_exp(snr_db / 10.0 * 2.302585092994045684);
  return sqrt(2.0 * sigma * sigma * snr / (plk_cfg.num_ch / 2.0));
}

/* Envelope and carrier of one burst at time t in seconds */
static void burst_value(struct burst *b, double t, double *re, double *im) {
  double rate = plk_input_rate();
  double t_sync = plk_burst_tsync((int32_t)(b - scene.bursts)) / rate;
  double tau = t - t_sync;
  double tc = chirp_period();
  double ts = symbol_period(b->rate_code) * (1.0 + b->clock_ppm * 1e-6);
  double env_re = 0.0, env_im = 0.0;
  double c, s, turns;

  *re = 0.0;
  *im = 0.0;
  if (b->dirty) build_symbols(b);
  if (tau < -10.0 * tc || tau > (b->num_symbols + PULSE_SPAN + 1) * ts) return;
  if (b->chirps > 0 && tau >= (b->chirps - 10.0) * tc) return;

  /* Add the preamble chirps */
  if (tau < 0.0) {
    double from_start = tau + 10.0 * tc;
    int32_t chirp = (int32_t)(from_start / tc);
    double local;
    if (chirp > 9) chirp = 9;
    local = from_start - chirp * tc;
    turns = -160e3 * local + 160e3 / tc * local * local;
    plk_cis_turns(turns, &c, &s);
    env_re = c;
    env_im = chirp < 8 ? s : -s;
  }

  /* Add the shaped symbols */
  {
    double pos = tau / ts - 0.5;
    int32_t first = (int32_t)floor(pos - PULSE_SPAN) + 1;
    int32_t last = (int32_t)floor(pos + PULSE_SPAN);
    double beta = rolloff_value(b->rolloff);
    if (first < 0) first = 0;
    if (last >= b->num_symbols) last = b->num_symbols - 1;
    for (int32_t k = first; k <= last; k++) {
      double x = pos - k;
      if (x < -PULSE_SPAN || x > PULSE_SPAN) continue;
      env_re += b->symbols[k] * rrc(x, beta) * scene.pulse_scale[b->rolloff];
    }
  }

  /* Apply the carrier and Doppler rate */
  turns = b->theta0 / (2.0 * PLK_PI) + b->freq_hz * tau + 0.5 * b->rate_hz_s * tau * tau;
  plk_cis_turns(turns, &c, &s);
  *re = b->amplitude * (env_re * c - env_im * s);
  *im = b->amplitude * (env_re * s + env_im * c);
}

uint32_t plk_scene_sample(uint64_t index) {
  double t = (double)index / plk_input_rate();
  double re = 0.0, im = 0.0;
  double noise_re, noise_im;

  for (int32_t k = 0; k < scene.count; k++) {
    double br, bi;
    burst_value(&scene.bursts[k], t, &br, &bi);
    re += br;
    im += bi;
  }
  if (scene.sigma > 0.0) {
    plk_hash_gauss_pair(scene.seed * 0x9e3779b97f4a7c15ull + index, &noise_re, &noise_im);
    re += scene.sigma * noise_re;
    im += scene.sigma * noise_im;
  }
  return plk_pack_iq(plk_sat(plk_round(re), 16), plk_sat(plk_round(im), 16));
}

uint32_t plk_scene_next(void) { return plk_scene_sample(scene.next_index++); }
