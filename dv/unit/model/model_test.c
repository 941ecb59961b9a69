/* Reference model self-tests */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plk_model.h"

static int passed;
static int failed;

static void check(int ok, const char *name, const char *detail) {
  if (ok) {
    passed++;
    printf("  pass  %s\n", name);
  } else {
    failed++;
    printf("  FAIL  %s: %s\n", name, detail);
  }
  fflush(stdout);
}

static double re_of(uint32_t s) { return (double)(int16_t)(s & 0xffff); }
static double im_of(uint32_t s) { return (double)(int16_t)(s >> 16); }

/* Random numbers repeat from a seed and look Gaussian */
static void test_random(void) {
  char detail[160];
  double sum = 0.0, power = 0.0;
  uint64_t first;
  const int count = 200000;

  printf("random numbers\n");
  plk_rng_seed(7);
  first = plk_rng_u64();
  plk_rng_seed(7);
  check(plk_rng_u64() == first, "seed repeats", "sequence differs");
  for (int k = 0; k < count; k++) {
    double g = plk_rng_gauss();
    sum += g;
    power += g * g;
  }
  snprintf(detail, sizeof detail, "mean %.4f variance %.4f", sum / count, power / count);
  check(fabs(sum / count) < 0.01 && fabs(power / count - 1.0) < 0.02, "gaussian moments",
        detail);
}

/* Noise power follows sigma and the burst power follows the amplitude */
static void test_scene_power(void) {
  char detail[160];
  double power = 0.0;
  int32_t burst;
  const int count = 100000;

  printf("scene power\n");
  plk_model_config(32, 64, 512, 512, 2048);
  plk_scene_clear(11);
  plk_scene_noise(100.0);
  for (int k = 0; k < count; k++) {
    uint32_t s = plk_scene_sample((uint64_t)k);
    power += re_of(s) * re_of(s) + im_of(s) * im_of(s);
  }
  snprintf(detail, sizeof detail, "noise power %.1f, expected 20000", power / count);
  check(fabs(power / count / 20000.0 - 1.0) < 0.02, "noise variance", detail);

  plk_scene_clear(12);
  burst = plk_scene_burst(3, 10e3, 0.0, 0.0, 1000.0);
  power = 0.0;
  for (int k = 0; k < 16 * 5120; k++) {
    uint32_t s = plk_scene_sample((uint64_t)k);
    power += re_of(s) * re_of(s) + im_of(s) * im_of(s);
  }
  power /= 16 * 5120;
  snprintf(detail, sizeof detail, "chirp power %.0f, expected 1e6", power);
  check(fabs(power / 1e6 - 1.0) < 0.01 && burst == 0, "preamble amplitude", detail);

  snprintf(detail, sizeof detail, "t_sync %.1f", plk_burst_tsync(burst));
  check(plk_burst_tsync(burst) == 81920.0, "t_sync position", detail);
  snprintf(detail, sizeof detail, "%d symbols", plk_burst_symbols(burst));
  check(plk_burst_symbols(burst) == 32 + 16 * 3 + 256, "symbol count", detail);

  snprintf(detail, sizeof detail, "amplitude %.2f", plk_snr_amplitude(0.0, 100.0));
  check(fabs(plk_snr_amplitude(0.0, 100.0) - 35.355) < 0.01, "snr amplitude", detail);
}

/* The prototype is symmetric and has the designed gain per branch */
static void test_coefficients(void) {
  char detail[160];
  int32_t length = plk_coef_design(0);
  int symmetric = 1;
  long sum = 0;

  printf("prototype filter\n");
  for (int32_t n = 0; n < length; n++) {
    sum += plk_coef(n);
    if (plk_coef(n) != plk_coef(length - 1 - n)) symmetric = 0;
  }
  check(length == 384 && symmetric, "symmetric prototype", "asymmetric");
  snprintf(detail, sizeof detail, "gain per branch %.4f", sum / 32.0 / 16384.0);
  check(fabs(sum / 32.0 / 16384.0 - 1.0) < 0.001, "branch gain", detail);
}

/* A tone at a channel centre leaves in that channel at half amplitude */
static void test_filter_bank(int32_t num_ch, int32_t channel, double offset_hz) {
  char name[96], detail[200];
  double rate = num_ch * 320e3;
  double freq = (channel < num_ch / 2 ? channel : channel - num_ch) * 320e3 + offset_hz;
  double power[32] = {0};
  int32_t frames = 0;
  int32_t length;

  plk_model_config(num_ch, 64, 512, 512, 2048);
  length = plk_coef_design(0);
  plk_chz_reset();
  for (int32_t i = 0; i < length; i++) plk_chz_coef_write(i, plk_coef(i));
  plk_chz_swap();
  for (long n = 0; n < 200L * num_ch / 2; n++) {
    double turns = freq * n / rate;
    double phase = 2.0 * 3.14159265358979323846 * (turns - (long)turns);
    int32_t re = (int32_t)lround(8000.0 * cos(phase));
    int32_t im = (int32_t)lround(8000.0 * sin(phase));
    uint32_t s = ((uint32_t)(uint16_t)im << 16) | (uint16_t)re;
    if (plk_chz_push(s) && plk_chz_frame() >= 40) {
      frames++;
      for (int32_t k = 0; k < num_ch; k++) {
        uint32_t out = plk_chz_out(k);
        power[k] += re_of(out) * re_of(out) + im_of(out) * im_of(out);
      }
    }
  }
  {
    double own = sqrt(power[channel] / frames);
    double leak = 0.0;
    int32_t upper = (channel + 1) % num_ch;
    int32_t lower = (channel + num_ch - 1) % num_ch;
    for (int32_t k = 0; k < num_ch; k++)
      if (k != channel && k != upper && k != lower && power[k] > leak) leak = power[k];
    leak = sqrt(leak / frames);
    snprintf(name, sizeof name, "tone in channel %d of %d at %+.0f Hz", channel, num_ch, offset_hz);
    snprintf(detail, sizeof detail, "amplitude %.0f (4000 expected), largest beyond neighbours %.1f",
             own, leak);
    check(fabs(own - 4000.0) < (offset_hz == 0.0 ? 80.0 : 600.0) && leak < 8.0, name, detail);
  }
}

/* Frames before the first swap are zero */
static void test_filter_bank_unloaded(void) {
  int nonzero = 0;
  plk_model_config(32, 64, 512, 512, 2048);
  plk_chz_reset();
  for (int32_t i = 0; i < 384; i++) plk_chz_coef_write(i, plk_coef(i));
  for (long n = 0; n < 16 * 50; n++)
    if (plk_chz_push(0x10001000u))
      for (int32_t k = 0; k < 32; k++) nonzero |= plk_chz_out(k) != 0;
  check(!nonzero && plk_chz_frame() == 49, "zero frames before the first swap", "nonzero frame");
}

/* DC removal against the loop written out in floating point */
static void test_dc(void) {
  char detail[160];
  long mismatch = 0;
  double acc = 0.0;
  uint32_t out = 0;

  printf("DC removal\n");
  plk_dc_reset();
  for (long n = 0; n < 200000; n++) {
    int32_t x = (int32_t)(1000 + (plk_rng_u64() % 2001)) - 1000 + 700;
    double e = floor(acc / 1024.0);
    double d = x - e;
    double y = d > 32767 ? 32767 : (d < -32768 ? -32768 : d);
    acc += d;
    out = plk_dc_step((uint32_t)(uint16_t)x, 10, 0);
    if ((double)(int16_t)(out & 0xffff) != y) mismatch++;
  }
  snprintf(detail, sizeof detail, "%ld mismatches, accumulator %d", mismatch, plk_dc_accumulator(0));
  check(mismatch == 0, "DC loop arithmetic", detail);
  check(plk_dc_step(0x12345678u, 10, 1) == 0x12345678u && plk_dc_accumulator(0) == 0,
        "DC bypass", "bypass changed the sample or kept the estimate");
}

/* The NCO table equals the committed generated table */
static void test_sine_table(void) {
  FILE *file = fopen("rtl/plk_rot_sin.v", "r");
  char line[256], detail[120];
  int entries = 0, mismatch = 0;
  if (!file) {
    check(0, "NCO sine table", "rtl/plk_rot_sin.v cannot be read");
    return;
  }
  while (fgets(line, sizeof line, file)) {
    int index, value;
    if (sscanf(line, " 8'd%d: value = 15'd%d;", &index, &value) == 2) {
      entries++;
      if (plk_rot_sine(index) != value) mismatch++;
    }
  }
  fclose(file);
  snprintf(detail, sizeof detail, "%d entries, %d differ", entries, mismatch);
  check(entries == 256 && mismatch == 0, "NCO sine table", detail);
}

/* Read a generated case table as index and value pairs */
static int read_table(const char *path, int64_t *values, int size) {
  FILE *file = fopen(path, "r");
  char line[256];
  int entries = 0;
  if (!file) return -1;
  while (fgets(line, sizeof line, file)) {
    int index;
    char base, digits[64];
    if (sscanf(line, " %*d'd%d: value = %*d'%c%63[0-9a-fA-F]", &index, &base, digits) == 3 &&
        index >= 0 && index < size) {
      values[index] = strtoll(digits, 0, base == 'h' ? 16 : 10);
      entries++;
    }
  }
  fclose(file);
  return entries;
}

/* Every table the model computes equals the committed generated table */
static void test_tables(void) {
  static int64_t values[2048];
  char detail[160];
  int entries, mismatch;

  entries = read_table("rtl/plk_acq_chirp_rom.v", values, 2048);
  mismatch = 0;
  for (int i = 0; i < 512 && entries == 512; i++)
    if (values[i] != (int64_t)(((uint32_t)(uint16_t)plk_acq_chirp(i, 1) << 16) | (uint16_t)plk_acq_chirp(i, 0)))
      mismatch++;
  snprintf(detail, sizeof detail, "%d entries, %d differ", entries, mismatch);
  check(entries == 512 && mismatch == 0, "acquisition chirp table", detail);

  entries = read_table("rtl/plk_acq_twiddle_rom.v", values, 2048);
  mismatch = 0;
  for (int i = 0; i < 1024 && entries == 1024; i++)
    if (values[i] != (int64_t)(((uint32_t)(uint16_t)plk_acq_twiddle(i, 1) << 16) | (uint16_t)plk_acq_twiddle(i, 0)))
      mismatch++;
  snprintf(detail, sizeof detail, "%d entries, %d differ", entries, mismatch);
  check(entries == 1024 && mismatch == 0, "acquisition twiddle table", detail);

  entries = read_table("rtl/plk_pil_rec.v", values, 2048);
  mismatch = 0;
  for (int i = 1; i <= 1056 && entries >= 1057; i++)
    if (values[i] != plk_llr_table(0, i)) mismatch++;
  snprintf(detail, sizeof detail, "%d entries, %d differ", entries, mismatch);
  check(entries >= 1057 && mismatch == 0, "pilot reciprocal table", detail);

  entries = read_table("rtl/plk_llr_recip.v", values, 2048);
  mismatch = 0;
  for (int i = 0; i < 256 && entries >= 256; i++)
    if (values[i] != plk_llr_table(1, i)) mismatch++;
  snprintf(detail, sizeof detail, "%d entries, %d differ", entries, mismatch);
  check(entries >= 256 && mismatch == 0, "LLR reciprocal table", detail);

  entries = read_table("rtl/plk_llr_log.v", values, 2048);
  mismatch = 0;
  for (int i = 0; i < 64 && entries >= 64; i++)
    if (values[i] != plk_llr_table(2, i)) mismatch++;
  snprintf(detail, sizeof detail, "%d entries, %d differ", entries, mismatch);
  check(entries >= 64 && mismatch == 0, "LLR logarithm table", detail);
}

/* Filter a scene through the filter bank into a frame store */
static uint32_t *run_filter_bank(int32_t num_ch, long frames) {
  uint32_t *store = malloc((size_t)frames * num_ch * sizeof *store);
  long frame = 0;
  plk_chz_reset();
  plk_coef_design(0);
  for (int32_t i = 0; i < 12 * num_ch; i++) plk_chz_coef_write(i, plk_coef(i));
  plk_chz_swap();
  for (uint64_t n = 0; frame < frames; n++) {
    if (plk_chz_push(plk_scene_next())) {
      for (int32_t k = 0; k < num_ch; k++) store[frame * num_ch + k] = plk_chz_out(k);
      frame++;
    }
  }
  return store;
}

static void put_field(uint32_t *arg, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int pos = lsb + b;
    if ((value >> b) & 1)
      arg[pos >> 5] |= 1u << (pos & 31);
    else
      arg[pos >> 5] &= ~(1u << (pos & 31));
  }
}

static uint64_t get_field(const uint32_t *arg, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    int pos = lsb + b;
    if ((arg[pos >> 5] >> (pos & 31)) & 1) value |= 1ull << b;
  }
  return value;
}

/*
 * A clean burst through the filter bank, rotator, matched filter and
 * timing stage: the strobe with index k + 8 must carry symbol k.
 */
static void test_front_chain(int32_t rate_code, double offset_samples, int32_t rolloff) {
  const int32_t num_ch = 32, channel = 3;
  const double amplitude = 4000.0;
  char name[96], detail[200];
  int32_t burst, symbols, strobes = 0, errors = 0;
  double tsync, tsync_channel, corr_re = 0.0, corr_im = 0.0, magnitude = 0.0;
  uint32_t frame0, tsync_frame, *store;
  int32_t tsync_frac;
  long frames;
  uint32_t arg[5] = {0};
  int8_t expected[8192];

  plk_model_config(num_ch, 64, 512, 512, 2048);
  plk_scene_clear(100 + rate_code);
  burst = plk_scene_burst(channel, 0.0, 0.0, 1000.0 + offset_samples, amplitude);
  plk_burst_format(burst, rate_code, rolloff, 16, 64, 192, 0x1ACFFC1Du);
  symbols = plk_burst_symbols(burst);

  /* Build the expected symbols */
  for (int k = 0; k < symbols; k++) expected[k] = 1;
  {
    int n = 0, data = 0;
    for (int k = 0; k < 32; k++) expected[n++] = ((0x1ACFFC1Du >> (31 - k)) & 1) ? -1 : 1;
    n += 16;
    while (data < 192) {
      int length = 192 - data < 64 ? 192 - data : 64;
      for (int k = 0; k < length; k++) expected[n++] = plk_burst_get_bit(burst, data++) ? -1 : 1;
      n += 16;
    }
  }

  /* Place t_sync at the channel output, 11 + 1/N channel samples later */
  tsync = plk_burst_tsync(burst);
  tsync_channel = tsync / (num_ch / 2) + 11.0 + 1.0 / num_ch;
  tsync_frame = (uint32_t)tsync_channel;
  tsync_frac = (int32_t)((tsync_channel - tsync_frame) * 256.0 + 0.5);
  if (tsync_frac == 256) {
    tsync_frac = 0;
    tsync_frame++;
  }
  frame0 = tsync_frame - 32u * (1u << rate_code);
  frames = (long)tsync_frame + (long)(symbols + 40) * (4 << rate_code);
  store = run_filter_bank(num_ch, frames);

  /* Start the context and feed its frames */
  plk_chain_reset();
  put_field(arg, 0, 32, (uint32_t)rate_code | ((uint32_t)rolloff << 2) | (1u << 3) | (64u << 8) | (192u << 20));
  put_field(arg, 32, 32, 0x1ACFFC1Du);
  put_field(arg, 72, 8, (uint64_t)tsync_frac);
  put_field(arg, 80, 32, 0);
  put_field(arg, 128, 32, tsync_frame);
  plk_stage_push(PLK_STAGE_ROT, PLK_TOK_START, 5, channel, frame0, arg);
  plk_stage_push(PLK_STAGE_MF, PLK_TOK_START, 5, channel, frame0, arg);
  plk_stage_push(PLK_STAGE_TIM, PLK_TOK_START, 5, channel, frame0, arg);
  for (long f = frame0; f < frames; f++) {
    uint32_t data[5] = {0};
    int32_t kind, id, ch, count;
    uint32_t frame, out[5];
    put_field(data, 0, 32, store[f * num_ch + channel]);
    plk_stage_out_clear(PLK_STAGE_ROT);
    plk_stage_out_clear(PLK_STAGE_MF);
    plk_stage_out_clear(PLK_STAGE_TIM);
    plk_stage_push(PLK_STAGE_ROT, PLK_TOK_DATA, 5, channel, (uint32_t)f, data);
    plk_stage_out_get(PLK_STAGE_ROT, 0, &kind, &id, &ch, &frame, out);
    plk_stage_push(PLK_STAGE_MF, kind, id, ch, frame, out);
    plk_stage_out_get(PLK_STAGE_MF, 0, &kind, &id, &ch, &frame, out);
    plk_stage_push(PLK_STAGE_TIM, kind, id, ch, frame, out);
    count = plk_stage_out_count(PLK_STAGE_TIM);
    plk_stage_out_get(PLK_STAGE_TIM, count - 1, &kind, &id, &ch, &frame, out);
    if (get_field(out, 32, 1)) {
      int32_t k = (int32_t)get_field(out, 33, 16) - 8;
      double re = (int16_t)(out[0] & 0xffff), im = (int16_t)(out[0] >> 16);
      if (k >= 0 && k < symbols) {
        corr_re += expected[k] * re;
        corr_im += expected[k] * im;
        magnitude += sqrt(re * re + im * im);
        strobes++;
      }
    }
  }

  /* Measure coherence against the common phase */
  {
    double norm = sqrt(corr_re * corr_re + corr_im * corr_im);
    double ratio = norm / (magnitude > 0 ? magnitude : 1.0);
    snprintf(name, sizeof name, "front chain rate %d roll-off %d offset %.2f", rate_code, rolloff,
             offset_samples);
    snprintf(detail, sizeof detail, "%d of %d strobes, coherence %.3f, mean level %.0f", strobes,
             symbols, ratio, magnitude / (strobes ? strobes : 1));
    (void)errors;
    check(strobes == symbols && ratio > 0.97, name, detail);
  }
  free(store);
}

/* A preamble through the filter bank and acquisition gives one confirmation */
static void test_acquisition(int32_t num_ch, int32_t acq_n, int32_t channel, double offset_hz,
                             double snr_db, double start, int32_t expect) {
  char name[128], detail[256];
  const double sigma = 1000.0;
  int32_t burst, count, found = -1;
  long frames, frame = 0;
  double tsync_channel;

  plk_model_config(num_ch, 64, acq_n, 512, 2048);
  plk_scene_clear(900 + (uint64_t)channel);
  plk_scene_noise(sigma);
  burst = plk_scene_burst(channel, offset_hz, 0.0, start, plk_snr_amplitude(snr_db, sigma));
  plk_burst_phase(burst, 1.0);
  tsync_channel = plk_burst_tsync(burst) / (num_ch / 2) + 11.0 + 1.0 / num_ch;
  frames = (long)tsync_channel + 3 * acq_n;

  plk_chz_reset();
  plk_acq_reset();
  plk_acq_channel_enable(0xffffffffu);
  plk_coef_design(0);
  for (int32_t i = 0; i < 12 * num_ch; i++) plk_chz_coef_write(i, plk_coef(i));
  plk_chz_swap();
  while (frame < frames) {
    if (plk_chz_push(plk_scene_next())) {
      for (int32_t k = 0; k < num_ch; k++) plk_acq_push_frame_sample(k, plk_chz_out(k));
      plk_acq_end_frame();
      frame++;
    }
  }

  count = plk_acq_conf_count();
  for (int32_t i = 0; i < count; i++) {
    int32_t ch, frac, freq, metric;
    uint32_t tsync;
    plk_acq_conf_get(i, &ch, &tsync, &frac, &freq, &metric);
    snprintf(detail, sizeof detail,
             "confirmation %d: channel %d t_sync %u+%d/256 (expected %.2f) offset %.0f Hz "
             "(expected %.0f) metric %d, %d duplicates",
             i, ch, tsync, frac, tsync_channel, freq / 4294967296.0 * 640e3, offset_hz, metric,
             plk_acq_dup_count());
    printf("        %s\n", detail);
    {
      /* Compare absolute frequencies around the input band */
      double band = num_ch * 320e3;
      double seen = (ch < num_ch / 2 ? ch : ch - num_ch) * 320e3 + freq / 4294967296.0 * 640e3;
      double want = (channel < num_ch / 2 ? channel : channel - num_ch) * 320e3 + offset_hz;
      double error = fmod(fabs(seen - want) + band / 2, band) - band / 2;
      if (fabs(tsync + frac / 256.0 - tsync_channel) < 1.0 && fabs(error) < 0.2 * 1250.0) found = i;
    }
  }
  snprintf(name, sizeof name, "acquisition %d channels ACQ_N %d channel %d offset %+.0f Hz SNR %.0f dB",
           num_ch, acq_n, channel, offset_hz, snr_db);
  if (!expect)
    check(count == 0, name, "unexpected confirmation");
  else if (expect == 1)
    check(found >= 0, name, "no confirmation at the right channel, t_sync and offset");
  else
    check(count == 1 && found == 0, name, "extra or wrong confirmation");
}

/*
 * A burst through the filter bank and the whole chain: at high SNR every
 * LLR must carry its payload bit and the burst must end complete.
 */
static void test_chain(int32_t rate_code, int32_t pilot_len, int32_t spacing, int32_t payload,
                       int32_t quadratic, double residual_hz, double rate_hz_s, double snr_db,
                       double clock_ppm, int32_t max_errors) {
  const int32_t num_ch = 32, channel = 7;
  const double sigma = 1000.0, offset_hz = 35e3;
  char name[160], detail[256];
  int32_t burst, llrs = 0, errors = 0, ended = 0, end_code = -1, count, wraps = 0;
  double tsync_channel;
  uint32_t tsync_frame, frame0, *store, end_frame = 0;
  int32_t tsync_frac, snr = 0;
  long frames;
  uint32_t arg[5] = {0};
  static int8_t llr_values[4096];
  uint32_t cfg = (uint32_t)rate_code | (1u << 2) | ((pilot_len == 16) << 3) |
                 ((uint32_t)quadratic << 4) | ((uint32_t)spacing << 8) | ((uint32_t)payload << 20);

  plk_model_config(num_ch, 64, 512, 512, 2048);
  plk_scene_clear(4000 + (uint64_t)rate_code * 17 + (uint64_t)spacing);
  plk_scene_noise(sigma);
  burst = plk_scene_burst(channel, offset_hz, rate_hz_s, 2000.0, plk_snr_amplitude(snr_db, sigma));
  plk_burst_cfg(burst, cfg, 0x1ACFFC1Du);
  plk_burst_phase(burst, 2.0);
  plk_burst_clock(burst, clock_ppm);

  tsync_channel = plk_burst_tsync(burst) / (num_ch / 2) + 11.0 + 1.0 / num_ch;
  tsync_frame = (uint32_t)tsync_channel;
  tsync_frac = (int32_t)((tsync_channel - tsync_frame) * 256.0);
  frame0 = tsync_frame - 32u * (1u << rate_code);
  frames = (long)tsync_frame + (long)(plk_burst_symbols(burst) + 60) * (4 << rate_code);
  store = run_filter_bank(num_ch, frames);

  /* Start the context as acquisition would */
  plk_chain_reset();
  put_field(arg, 0, 32, cfg);
  put_field(arg, 32, 32, 0x1ACFFC1Du);
  put_field(arg, 72, 8, (uint64_t)tsync_frac);
  put_field(arg, 80, 32, (uint32_t)(int32_t)((offset_hz + residual_hz) / 640e3 * 4294967296.0));
  put_field(arg, 128, 32, tsync_frame);
  plk_chain_push(PLK_TOK_START, 3, channel, frame0, arg);

  /* Feed frames until plk_pil reports the end */
  for (long f = frame0; f < frames && !ended; f++) {
    uint32_t data[5] = {0};
    put_field(data, 0, 32, store[f * num_ch + channel]);
    plk_chain_push(PLK_TOK_DATA, 3, channel, (uint32_t)f, data);
    if (plk_end_count() > 0) {
      int32_t id;
      ended = 1;
      plk_end_get(0, &id, &end_frame, &end_code);
    }
  }
  memset(arg, 0, sizeof arg);
  plk_chain_push(PLK_TOK_CLOSE, 3, channel, end_frame, arg);

  /* Count strobe spacings other than one symbol, the interpolator wraps */
  {
    long sample = 0, last = -1;
    for (int32_t i = 0; i < plk_stage_out_count(PLK_STAGE_TIM); i++) {
      int32_t kind, id, ch;
      uint32_t frame, mf_arg[5], tim_arg[5];
      plk_stage_out_get(PLK_STAGE_MF, i, &kind, &id, &ch, &frame, mf_arg);
      plk_stage_out_get(PLK_STAGE_TIM, i, &kind, &id, &ch, &frame, tim_arg);
      if (kind != PLK_TOK_DATA || !get_field(mf_arg, 32, 1)) continue;
      if (get_field(tim_arg, 32, 1)) {
        if (last >= 0 && sample - last != 4) wraps++;
        last = sample;
      }
      sample++;
    }
  }

  /* Compare the LLR signs with the payload, and assemble the record */
  plk_out_reset();
  count = plk_stage_out_count(PLK_STAGE_LLR);
  for (int32_t i = 0; i < count; i++) {
    int32_t kind, id, ch;
    uint32_t frame, out[5];
    plk_stage_out_get(PLK_STAGE_LLR, i, &kind, &id, &ch, &frame, out);
    plk_out_push(kind, id, ch, frame, out);
    if (kind == PLK_TOK_DATA) {
      int32_t llr = (int8_t)(out[0] & 0xff);
      int32_t bit = plk_burst_get_bit(burst, llrs);
      if (llrs < 4096) llr_values[llrs] = (int8_t)llr;
      if ((llr >= 0) != (bit == 0)) errors++;
      llrs++;
    } else if (kind == PLK_TOK_CLOSE) {
      snr = (int16_t)get_field(out, 136, 16);
    }
  }
  snprintf(name, sizeof name,
           "chain rate %d PL %d PS %d payload %d %s residual %+.0f Hz rate %+.0f Hz/s SNR %.0f dB "
           "clock %+.0f ppm",
           rate_code, pilot_len, spacing, payload, quadratic ? "quadratic" : "linear", residual_hz,
           rate_hz_s, snr_db, clock_ppm);
  snprintf(detail, sizeof detail,
           "end code %d, %d LLRs, %d bit errors, %d updates, %d strobe spacings off 4, SNR %.1f dB",
           end_code, llrs, errors, plk_upd_count(), wraps, snr / 256.0);
  printf("        %s\n", detail);
  /* Check the LLRs packed from the lowest byte */
  {
    int32_t words = plk_out_rec_words(0), packed = 1;
    for (int32_t k = 0; k < llrs && k < 4096; k++)
      if ((int8_t)(plk_out_rec_word(0, 4 + k / 8) >> (8 * (k % 8))) != llr_values[k]) packed = 0;
    if (plk_out_rec_count() != 1 || words != 4 + (payload + 7) / 8 ||
        (int32_t)((plk_out_rec_word(0, 0) >> 32) & 0xffff) != payload ||
        plk_out_rec_keep(0, words - 1) != (payload % 8 ? (1 << (payload % 8)) - 1 : 0xff))
      packed = 0;
    if (!packed) {
      printf("        record words do not hold the LLRs\n");
      errors++;
    }
  }
  check(end_code == 0 && llrs == payload && errors <= max_errors && (clock_ppm == 0.0 || wraps > 0),
        name, detail);
  free(store);
}

/*
 * Two bursts through the whole block model with a commit on one channel
 * and, optionally, a disable of the other channel in mid-burst.
 */
static void test_block(int32_t num_ch, int32_t acq_n, uint32_t disable_frame, uint32_t swap_frame,
                       long overrun_sample) {
  const double sigma = 1000.0;
  const uint32_t cfg4 = 1u | (0u << 2) | (0u << 3) | (64u << 8) | (200u << 20);
  char detail[256];
  const int32_t channel_b = num_ch == 16 ? 12 : 20;
  int32_t bursts[2], records, errors = 0, checked = 0, ghosts = 0;
  double tsync_expected[2];
  uint64_t n = 0;

  plk_model_config(num_ch, num_ch == 16 ? 8 : 64, acq_n, num_ch == 16 ? 128 : 512, 2048);
  plk_block_reset();
  plk_coef_design(0);

  /* Load coefficients, commit channel 4 and enable the block */
  for (int32_t i = 0; i < 12 * num_ch; i++) plk_block_event(0, PLK_EV_COEF, (uint32_t)i, (uint32_t)plk_coef(i), 0);
  plk_block_event(0, PLK_EV_SWAP, 0, 0, 0);
  plk_block_event(0, PLK_EV_SHADOW, 4, cfg4, 0xDEADBEEFu);
  plk_block_event(0, PLK_EV_COMMIT, 1u << 4, 0, 0);
  plk_block_event(0, PLK_EV_CTRL, 0xA1, 0, 0);
  plk_block_event(0, PLK_EV_CH_ENABLE, 0xffffffffu, 0, 0);
  if (disable_frame) plk_block_event(disable_frame, PLK_EV_CH_ENABLE, ~(1u << channel_b), 0, 0);

  /* Swap in a second prototype, loaded a frame earlier */
  if (swap_frame) {
    plk_coef_design(1);
    for (int32_t i = 0; i < 12 * num_ch; i++)
      plk_block_event(swap_frame - 1, PLK_EV_COEF, (uint32_t)i, (uint32_t)plk_coef(i), 0);
    plk_block_event(swap_frame, PLK_EV_SWAP, 0, 0, 0);
  }

  /* Place two bursts in noise */
  plk_scene_clear(31);
  plk_scene_noise(sigma);
  bursts[0] = plk_scene_burst(4, -80e3, 300.0, 3000.0, plk_snr_amplitude(10.0, sigma));
  plk_burst_cfg(bursts[0], cfg4, 0xDEADBEEFu);
  bursts[1] = plk_scene_burst(channel_b, -50e3, -500.0, 9000.0, plk_snr_amplitude(10.0, sigma));
  plk_burst_cfg(bursts[1], 0x1000800Cu, 0x1ACFFC1Du);
  for (int k = 0; k < 2; k++)
    tsync_expected[k] = plk_burst_tsync(bursts[k]) / (num_ch / 2) + 11.0 + 1.0 / num_ch;

  while (plk_block_frame() < 9000) {
    if ((long)n == overrun_sample) plk_block_overrun(n * 32);
    plk_block_push(plk_scene_next(), n * 32);
    n++;
  }

  records = plk_rec_count();
  for (int32_t r = 0; r < records; r++) {
    uint64_t w0 = plk_rec_word(r, 0), w3 = plk_rec_word(r, 3);
    int32_t channel = (int32_t)(w0 & 0xff), status = (int32_t)((w0 >> 16) & 0xff);
    int32_t epoch = (int32_t)((w0 >> 24) & 0xff), count = (int32_t)((w0 >> 32) & 0xffff);
    uint32_t tsync = (uint32_t)w3;
    int32_t k = channel == 4 ? 0 : 1, bit_errors = 0;
    printf("        record %d: channel %d status 0x%02x epoch %d count %d t_sync %u timestamp %llu "
           "freq %d rate %d snr %.1f dB end %u\n",
           r, channel, status, epoch, count, tsync, (unsigned long long)plk_rec_word(r, 1),
           (int32_t)plk_rec_word(r, 2), (int32_t)(plk_rec_word(r, 2) >> 32),
           (int16_t)(w0 >> 48) / 256.0, plk_rec_end_frame(r));
    if ((channel != 4 && channel != channel_b) ||
        fabs(tsync - tsync_expected[channel == 4 ? 0 : 1]) > 64.0) {
      ghosts++;
      continue;
    }
    for (int32_t i = 0; i < count; i++)
      if ((plk_rec_llr(r, i) >= 0) != (plk_burst_get_bit(bursts[k], i) == 0)) bit_errors++;
    /* An overrun zero slips the input by one sample, which may cost bits */
    if (bit_errors && !((status >> 5) & 1)) {
      printf("        %d bit errors\n", bit_errors);
      errors++;
    }
    if (fabs(tsync + ((w3 >> 32) & 0xff) / 256.0 - tsync_expected[k]) > (acq_n < 512 ? 2.0 : 1.0)) {
      printf("        t_sync %.2f, expected %.2f\n", tsync + ((w3 >> 32) & 0xff) / 256.0, tsync_expected[k]);
      errors++;
    }
    if (plk_rec_word(r, 1) != ((uint64_t)tsync * (num_ch / 2) + num_ch / 2 - 1) * 32 && (status & 0x40)) {
      printf("        timestamp differs\n");
      errors++;
    }
    if ((k == 0 && (epoch != 1 || (status & ~0x30) != 0x40 || count != 200)) ||
        (k == 1 && !disable_frame && (epoch != 0 || (status & ~0x30) != 0x40 || count != 256))) {
      printf("        epoch, status or count differs\n");
      errors++;
    }

    /* Expect a flag for a swap or overrun in (P, E] */
    {
      uint32_t end = plk_rec_end_frame(r), first = tsync - 5120;
      int crossed = swap_frame && (int32_t)(swap_frame - first) > 0 && (int32_t)(swap_frame - end) <= 0;
      long overrun_frame = overrun_sample / (num_ch / 2);
      int overrun = overrun_sample >= 0 && (int32_t)((uint32_t)overrun_frame - first) > 0 &&
                    (int32_t)((uint32_t)overrun_frame - end) <= 0;
      if (((status >> 4) & 1) != crossed || ((status >> 5) & 1) != overrun) {
        printf("        flags differ\n");
        errors++;
      }
    }
    if (k == 1 && disable_frame && ((status & 3) != 2 || count % 128 != 0 || count >= 256)) errors++;
    checked++;
  }
  snprintf(detail, sizeof detail, "%d records, %d checked, %d with errors, %d in other channels",
           records, checked, errors, ghosts);
  printf("        %s\n", detail);
  check(checked == 2 && errors == 0,
        disable_frame ? "block with a disable in mid-burst"
                      : (swap_frame ? "block with a swap and an overrun in mid-burst" : "block with a commit"),
        detail);
}

/* Design review cases that a confirmation must be unique */
static int review_cases(void) {
  printf("acquisition review cases\n");
  test_acquisition(32, 512, 5, 0.0, 20.0, 3000.0, 2);
  test_acquisition(32, 512, 5, 60e3, 20.0, 3000.0, 2);
  test_acquisition(32, 512, 5, 150e3, 20.0, 3000.0, 2);
  test_acquisition(32, 512, 5, -150e3, 20.0, 3000.0, 2);
  test_acquisition(32, 512, 5, 170e3, 20.0, 3000.0, 2);
  test_acquisition(32, 512, 31, -160e3, 20.0, 3000.0, 2);
  test_acquisition(32, 512, 4, 30e3, 10.0, 3000.0, 2);
  test_acquisition(32, 512, 5, 10e3, 20.0, 3100.0, 2);
  test_acquisition(32, 512, 5, 90e3, 20.0, 3100.0, 2);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

int main(int argc, char **argv) {
  if (getenv("PLK_MODEL_VERBOSE")) plk_model_verbose(atoi(getenv("PLK_MODEL_VERBOSE")));
  if (argc > 1 && !strcmp(argv[1], "review")) return review_cases();
  printf("reference model self-tests\n");
  test_random();
  test_scene_power();
  test_coefficients();
  test_dc();
  printf("filter bank\n");
  test_filter_bank_unloaded();
  test_filter_bank(32, 0, 0.0);
  test_filter_bank(32, 5, 0.0);
  test_filter_bank(32, 17, 0.0);
  test_filter_bank(32, 31, 0.0);
  test_filter_bank(16, 3, 0.0);
  test_filter_bank(16, 12, 0.0);
  test_filter_bank(32, 9, 100e3);
  printf("rotator, matched filter and timing\n");
  test_sine_table();
  test_tables();
  for (int32_t rate = 0; rate < 4; rate++) {
    test_front_chain(rate, 0.0, 1);
    test_front_chain(rate, 7.3, 0);
  }
  printf("demodulation chain\n");
  test_chain(0, 16, 128, 256, 0, 0.0, 0.0, 15.0, 0.0, 0);
  test_chain(0, 8, 32, 100, 1, 200.0, 800.0, 15.0, 0.0, 0);
  test_chain(1, 16, 64, 300, 1, -250.0, -1000.0, 15.0, 0.0, 0);
  test_chain(2, 8, 256, 512, 0, 300.0, 500.0, 15.0, 0.0, 0);
  test_chain(3, 16, 256, 600, 1, -310.0, 1000.0, 15.0, 0.0, 0);

  /* Drift the symbol clock by two symbols, so that the interpolator wraps */
  test_chain(0, 16, 128, 2048, 0, 100.0, 0.0, 15.0, 1000.0, 0);
  test_chain(1, 8, 64, 2048, 1, -100.0, 0.0, 15.0, -1000.0, 0);
  printf("whole block\n");
  test_block(32, 512, 0, 0, -1);
  test_block(32, 512, 6700, 0, -1);
  test_block(32, 512, 0, 7200, 6000L * 16 + 5);
  test_block(16, 512, 0, 0, -1);
  printf("acquisition\n");
  test_acquisition(32, 512, 5, 20e3, 0.0, 3000.0, 1);
  test_acquisition(32, 512, 5, -150e3, 20.0, 3000.0, 1);
  test_acquisition(32, 512, 5, 100e3, -12.0, 3000.0, 1);
  test_acquisition(16, 512, 9, 40e3, 10.0, 2000.0, 1);
  test_acquisition(32, 256, 2, -30e3, 10.0, 2500.0, 1);
  test_acquisition(32, 1024, 30, 70e3, 10.0, 4000.0, 1);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
