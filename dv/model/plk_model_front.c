/* Rotator, matched filter and timing stage models */

#include <math.h>
#include <string.h>

#include "plk_model_chain.h"

/* Rotator state */
struct rot_row {
  uint32_t phase;
  int64_t freq;
  int32_t rate;
  int32_t rate_code;
  int32_t pending;
  uint32_t pending_frame;
  int32_t pending_freq;
  int32_t pending_rate;
  int32_t hb_count[3];
  int32_t hb_re[3][8];
  int32_t hb_im[3][8];
};

/* Matched filter state */
struct mf_row {
  int32_t rolloff;
  int32_t line_re[33];
  int32_t line_im[33];
};

/* Timing stage state */
struct tim_row {
  int64_t strobe_pos;
  int64_t count;
  int32_t rate_code;
  uint32_t index;
  int64_t line_re;
  int64_t line_im;
  int32_t on;
  int32_t hist_re[4];
  int32_t hist_im[4];
};

static struct rot_row rot_rows[PLK_MAX_NUM_CTX];
static struct mf_row mf_rows[PLK_MAX_NUM_CTX];
static struct tim_row tim_rows[PLK_MAX_NUM_CTX];
static int32_t sine_table[256];
static int32_t sine_ready;

static const int32_t mf_taps[2][17] = {
    {174, 81, -150, -350, -307, 49, 535, 771, 435, -451, -1395, -1628, -526, 1949, 5094, 7726, 8752},
    {17, 109, 78, -78, -209, -121, 210, 535, 468, -181, -1107, -1545, -694, 1695, 4979, 7841, 8975}};

static const int32_t cordic_angles[14] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                          81,   41,   20,   10,   5,   3,   1};

static int64_t wrap48(int64_t value) {
  uint64_t bits = (uint64_t)value & 0xffffffffffffull;
  return (int64_t)((bits ^ 0x800000000000ull) - 0x800000000000ull);
}

/* Quarter-wave table computed in the same order as its generator */
static void sine_setup(void) {
  for (int32_t j = 0; j < 256; j++)
    sine_table[j] = (int32_t)floor(32767.0 * sin(2.0 * PLK_PI * (j + 0.5) / 1024.0) + 0.5);
  sine_ready = 1;
}

int32_t plk_rot_sine(int32_t index) {
  if (!sine_ready) sine_setup();
  return sine_table[index & 255];
}

void plk_rot_reset(void) {
  memset(rot_rows, 0, sizeof rot_rows);
  if (!sine_ready) sine_setup();
}

void plk_mf_reset(void) { memset(mf_rows, 0, sizeof mf_rows); }

void plk_tim_reset(void) { memset(tim_rows, 0, sizeof tim_rows); }

int32_t plk_rot_update(int32_t id, uint32_t frame, int32_t freq, int32_t rate) {
  struct rot_row *row;
  if (id < 0 || id >= PLK_MAX_NUM_CTX) return plk_fail("context %d out of range", id);
  row = &rot_rows[id];
  row->pending = 1;
  row->pending_frame = frame;
  row->pending_freq = freq;
  row->pending_rate = rate;
  return 0;
}

/* One halfband stage, returns 1 when it produces an output */
static int32_t halfband(struct rot_row *row, int32_t stage, int32_t *re, int32_t *im) {
  int32_t *hr = row->hb_re[stage];
  int32_t *hi = row->hb_im[stage];
  int32_t produce;

  /* Keep a[i] .. a[i-6] with the newest first */
  memmove(hr + 1, hr, 7 * sizeof *hr);
  memmove(hi + 1, hi, 7 * sizeof *hi);
  hr[0] = *re;
  hi[0] = *im;
  produce = row->hb_count[stage] & 1;
  row->hb_count[stage]++;
  if (!produce) return 0;
  *re = plk_sat((-hr[0] + 9 * hr[2] + 16 * hr[3] + 9 * hr[4] - hr[6] + 16) >> 5, 16);
  *im = plk_sat((-hi[0] + 9 * hi[2] + 16 * hi[3] + 9 * hi[4] - hi[6] + 16) >> 5, 16);
  return 1;
}

int32_t plk_rot_token(const struct plk_tok *in, struct plk_tok *out) {
  struct rot_row *row = &rot_rows[in->id];
  uint32_t sample;
  int32_t k, quadrant, j, c, s, x_re, x_im, u_re, u_im, present;

  *out = *in;
  if (in->kind == PLK_TOK_START) {
    memset(row, 0, sizeof *row);
    row->freq = (int64_t)(int32_t)plk_arg_get(in->arg, ARG_FREQ_LSB, 32) * 65536;
    row->rate_code = (int32_t)plk_arg_get(in->arg, ARG_CFG_LSB, 2);
    return 1;
  }
  if (in->kind != PLK_TOK_DATA) return 1;

  /* Apply an update due at this frame */
  if (row->pending && row->pending_frame == in->frame) {
    row->freq = (int64_t)row->pending_freq * 65536;
    row->rate = row->pending_rate;
    row->pending = 0;
  }

  /* Look up the mixing phase and advance the NCO */
  if (!sine_ready) sine_setup();
  k = (int32_t)(row->phase >> 22);
  quadrant = k >> 8;
  j = k & 255;
  switch (quadrant) {
    case 0:
      c = sine_table[255 - j];
      s = sine_table[j];
      break;
    case 1:
      c = -sine_table[j];
      s = sine_table[255 - j];
      break;
    case 2:
      c = -sine_table[255 - j];
      s = -sine_table[j];
      break;
    default:
      c = sine_table[j];
      s = -sine_table[255 - j];
      break;
  }
  row->phase += (uint32_t)(int32_t)(row->freq >> 16);
  row->freq = wrap48(row->freq + row->rate);

  /* Mix down */
  sample = (uint32_t)plk_arg_get(in->arg, ARG_SMP_LSB, 32);
  x_re = plk_iq_re(sample);
  x_im = plk_iq_im(sample);
  u_re = plk_sat(((int64_t)x_re * c + (int64_t)x_im * s + (1 << 14)) >> 15, 16);
  u_im = plk_sat(((int64_t)x_im * c - (int64_t)x_re * s + (1 << 14)) >> 15, 16);

  /* Decimate */
  present = 1;
  for (int32_t stage = 0; stage < row->rate_code && present; stage++)
    present = halfband(row, stage, &u_re, &u_im);

  memset(out->arg, 0, sizeof out->arg);
  if (present) {
    plk_arg_set(out->arg, ARG_SMP_LSB, 32, plk_pack_iq(u_re, u_im));
    plk_arg_set(out->arg, ARG_PRESENT_BIT, 1, 1);
  }
  return 1;
}

int32_t plk_mf_token(const struct plk_tok *in, struct plk_tok *out) {
  struct mf_row *row = &mf_rows[in->id];
  const int32_t *g;
  int64_t acc_re = 0, acc_im = 0;
  uint32_t sample;

  *out = *in;
  if (in->kind == PLK_TOK_START) {
    memset(row, 0, sizeof *row);
    row->rolloff = (int32_t)plk_arg_get(in->arg, ARG_CFG_LSB + 2, 1);
    return 1;
  }
  if (in->kind != PLK_TOK_DATA || !plk_arg_get(in->arg, ARG_PRESENT_BIT, 1)) return 1;

  /* Shift the delay line */
  sample = (uint32_t)plk_arg_get(in->arg, ARG_SMP_LSB, 32);
  memmove(row->line_re + 1, row->line_re, 32 * sizeof(int32_t));
  memmove(row->line_im + 1, row->line_im, 32 * sizeof(int32_t));
  row->line_re[0] = plk_iq_re(sample);
  row->line_im[0] = plk_iq_im(sample);

  /* Fold the symmetric taps */
  g = mf_taps[row->rolloff];
  for (int32_t j = 0; j < 16; j++) {
    acc_re += (int64_t)g[j] * (row->line_re[j] + row->line_re[32 - j]);
    acc_im += (int64_t)g[j] * (row->line_im[j] + row->line_im[32 - j]);
  }
  acc_re += (int64_t)g[16] * row->line_re[16];
  acc_im += (int64_t)g[16] * row->line_im[16];

  memset(out->arg, 0, sizeof out->arg);
  plk_arg_set(out->arg, ARG_SMP_LSB, 32,
              plk_pack_iq(plk_sat((acc_re + (1 << 14)) >> 15, 16),
                          plk_sat((acc_im + (1 << 14)) >> 15, 16)));
  plk_arg_set(out->arg, ARG_PRESENT_BIT, 1, 1);
  return 1;
}

static int64_t mod_floor(int64_t value, int64_t modulus) {
  int64_t r = value % modulus;
  return r < 0 ? r + modulus : r;
}

/* Vectoring CORDIC, angle in 2^-16 turn */
int32_t plk_tim_angle(int64_t re, int64_t im) {
  int64_t x, y, a, z;
  int32_t length = 0, shift;

  if (re < 0) {
    x = -re;
    y = -im;
    z = 32768;
  } else {
    x = re;
    y = im;
    z = 0;
  }
  a = x | (y >= 0 ? y : -y - 1);
  while (length < 63 && (a >> length) != 0) length++;
  shift = length > 20 ? length - 20 : 0;
  x >>= shift;
  y >>= shift;
  for (int32_t i = 0; i < 14; i++) {
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += cordic_angles[i];
    } else {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= cordic_angles[i];
    }
    x = nx;
    y = ny;
  }
  return (int32_t)mod_floor(z, 65536);
}

static int32_t farrow(const int32_t *h, int32_t mu) {
  int32_t a = h[3], b = h[2], c = h[1], d = h[0];
  int64_t w3 = -a + 3 * b - 3 * c + d;
  int64_t w2 = 2 * a - 5 * b + 4 * c - d;
  int64_t w1 = c - a;
  int64_t w0 = 2 * b;
  int64_t h2 = ((w3 * mu + 2048) >> 12) + w2;
  int64_t h1 = ((h2 * mu + 2048) >> 12) + w1;
  int64_t h0 = ((h1 * mu + 2048) >> 12) + w0;
  return plk_sat((h0 + 1) >> 1, 16);
}

int32_t plk_tim_token(const struct plk_tok *in, struct plk_tok *out) {
  struct tim_row *row = &tim_rows[in->id];
  uint32_t sample;
  int64_t n, power;
  int32_t strobe = 0, mu = 0, y_re = 0, y_im = 0;

  *out = *in;
  if (in->kind == PLK_TOK_START) {
    int32_t phi = (int32_t)plk_arg_get(in->arg, ARG_TFRAC_LSB, 8);
    memset(row, 0, sizeof *row);
    row->rate_code = (int32_t)plk_arg_get(in->arg, ARG_CFG_LSB, 2);
    row->strobe_pos = 20 * 4096 + ((16 * phi - 8192) >> row->rate_code);
    return 1;
  }
  if (in->kind != PLK_TOK_DATA) return 1;
  memset(out->arg, 0, sizeof out->arg);
  if (!plk_arg_get(in->arg, ARG_PRESENT_BIT, 1)) return 1;

  /* Shift the sample history, newest first */
  sample = (uint32_t)plk_arg_get(in->arg, ARG_SMP_LSB, 32);
  memmove(row->hist_re + 1, row->hist_re, 3 * sizeof(int32_t));
  memmove(row->hist_im + 1, row->hist_im, 3 * sizeof(int32_t));
  row->hist_re[0] = plk_iq_re(sample);
  row->hist_im[0] = plk_iq_im(sample);
  n = row->count++;

  /* Test for a strobe between x[n-2] and x[n-1] */
  if (row->strobe_pos >= 4096 * (n - 2) && row->strobe_pos < 4096 * (n - 1)) {
    strobe = 1;
    mu = (int32_t)(row->strobe_pos - 4096 * (n - 2));
    y_re = farrow(row->hist_re, mu);
    y_im = farrow(row->hist_im, mu);
  }

  /* Accumulate the symbol-rate line */
  if (row->on) {
    power = ((int64_t)row->hist_re[0] * row->hist_re[0] +
             (int64_t)row->hist_im[0] * row->hist_im[0]) >> 8;
    switch ((int32_t)(n & 3)) {
      case 0:
        row->line_re += power;
        break;
      case 1:
        row->line_im -= power;
        break;
      case 2:
        row->line_re -= power;
        break;
      default:
        row->line_im += power;
        break;
    }
  }
  if (!strobe) return 1;

  /* Advance, and correct at a block end */
  row->strobe_pos += 4 * 4096;
  if (row->on && (row->index & 63) == 7) {
    int32_t z = plk_tim_angle(row->line_re, row->line_im);
    int64_t estimate = mod_floor(-(int64_t)z, 65536) >> 2;
    int64_t correction =
        mod_floor(estimate - mod_floor(row->strobe_pos, 16384) + 8192, 16384) - 8192;

    /* Limit each step to a quarter symbol. A noisy block could otherwise move the grid far enough
       for the next estimate to unwrap onto the neighbouring symbol. */
    if (correction > 4096) correction = 4096;
    if (correction < -4096) correction = -4096;
    row->strobe_pos += correction;

    /* Keep half the line so that earlier blocks still count */
    row->line_re -= row->line_re >> 1;
    row->line_im -= row->line_im >> 1;
  }
  if (row->index == 7) row->on = 1;

  plk_arg_set(out->arg, ARG_SMP_LSB, 32, plk_pack_iq(y_re, y_im));
  plk_arg_set(out->arg, ARG_PRESENT_BIT, 1, 1);
  plk_arg_set(out->arg, ARG_SYMIDX_LSB, 16, row->index);
  row->index = (row->index + 1) & 0xffff;
  return 1;
}
