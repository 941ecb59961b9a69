/* Pilot, carrier interpolation and soft-bit stage models */

#include <math.h>
#include <string.h>

#include "plk_model_chain.h"

#define END_COMPLETE 0
#define END_TRUNC_SYNC 1
#define END_TRUNC_LOCK 2

#define SYNC_FIRST 31
#define SYNC_LAST 63
#define SYNC_THRESH 28
#define LAMBDA 16
#define PIL_RATE_MAX 687194
#define REC_SIZE 1057
#define SYMBUF (1024 + 16)

/* Internal fields from plk_pil to plk_cpi */
#define PIL_KIND_LSB 33
#define PIL_PHS_LSB 35
#define PIL_NU_LSB 51
#define PIL_CURV_LSB 75
#define PIL_MSUM_LSB 95
#define PIL_ESUM_LSB 119

/* Fields from plk_cpi to plk_llr */
#define CPI_RC_LSB 0
#define CPI_MSUM_LSB 33
#define CPI_ESUM_LSB 57
#define CPI_PL16_BIT 86

static const int32_t atan_table[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                       41,   20,   10,   5,   3,   1,   1,   0};

struct pil_row {
  int32_t rate_code;
  int32_t pilot_len;
  int32_t spacing;
  int32_t payload;
  int32_t quadratic;
  uint32_t sync_word;
  uint32_t freq0;
  int32_t ended;

  /* Sync search */
  int32_t searching;
  uint32_t history;
  int32_t prev_re, prev_im;
  int32_t sync_re[32], sync_im[32];
  uint32_t sync_index;
  int64_t h1_re, h1_im, h2_re, h2_im;

  /* Pilot grid */
  int64_t block_re, block_im, block_energy;
  int32_t block_phase_shadow;
  int32_t segments;

  /* Shadow oscillator */
  uint32_t phi;
  int64_t word;
  int32_t rate;
  int32_t shadow_pending;
  uint32_t shadow_frame;
  int32_t shadow_word;
  int32_t shadow_rate;

  /* Squared symbols */
  int64_t z_re, z_im, z_prev_re, z_prev_im;
  int32_t sub_count, sub_index;
  int64_t s_re, s_im;

  /* Block results */
  int32_t psi;
  int32_t nu;
  int32_t magnitude;
  int64_t energy;
  int32_t lock_bad;
  int32_t rate_est;
  int32_t delta_prev;
  int32_t updated;
  uint32_t last_freq;
  int32_t last_rate;
};

struct cpi_row {
  int32_t pilot_len;
  int32_t count;
  int32_t sym_re[SYMBUF], sym_im[SYMBUF], sym_phs[SYMBUF];
};

static struct pil_row pil_rows[PLK_MAX_NUM_CTX];
static struct cpi_row cpi_rows[PLK_MAX_NUM_CTX];
static int32_t llr_snr[PLK_MAX_NUM_CTX];
static int32_t rec_table[REC_SIZE];
static int32_t recip_table[256];
static int32_t log_table[64];
static int32_t tables_ready;

static void tables(void) {
  for (int32_t d = 1; d < REC_SIZE; d++) rec_table[d] = (int32_t)(((1 << 22) + d) / (2 * d));
  for (int32_t i = 0; i < 256; i++) recip_table[i] = ((1 << 18) + 256 + i) / (2 * (256 + i));
  for (int32_t f = 0; f < 64; f++) log_table[f] = (int32_t)floor(2560.0 * log10(1.0 + f / 64.0) + 0.5);
  tables_ready = 1;
}

int32_t plk_llr_table(int32_t which, int32_t index) {
  if (!tables_ready) tables();
  if (which == 0) return index > 0 && index < REC_SIZE ? rec_table[index] : 0;
  if (which == 1) return recip_table[index & 255];
  return log_table[index & 63];
}

static int64_t rnd(int64_t a, int32_t k) {
  if (k <= 0) return a;
  return (a + ((int64_t)1 << (k - 1))) >> k;
}

static int32_t wrap16(int64_t a) { return (int16_t)(uint16_t)(a & 0xffff); }

static int64_t sat_bits(int64_t a, int32_t bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  if (a > high) return high;
  if (a < -high - 1) return -high - 1;
  return a;
}

/* Shift right until both values fit the signed range of the given width */
static int32_t fit_shift(const int64_t *values, int32_t count, int32_t bits) {
  int32_t s = 0;
  for (;;) {
    int32_t fits = 1;
    for (int32_t i = 0; i < count; i++) {
      int64_t v = values[i] >> s;
      if (v > ((int64_t)1 << (bits - 1)) - 1 || v < -((int64_t)1 << (bits - 1))) fits = 0;
    }
    if (fits) return s;
    s++;
  }
}

/* Vectoring CORDIC after norm24, angle in 2^-16 turn */
static void pil_cordic(int64_t a, int64_t b, int32_t *angle, int64_t *magnitude) {
  int64_t values[2] = {a, b};
  int32_t s = fit_shift(values, 2, 24);
  int64_t x = a >> s, y = b >> s, z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }
  for (int32_t i = 0; i < 16; i++) {
    int64_t nx, ny;
    if (y >= 0) {
      nx = x + (y >> i);
      ny = y - (x >> i);
      z += atan_table[i];
    } else {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= atan_table[i];
    }
    x = nx;
    y = ny;
  }
  *angle = wrap16(z);
  *magnitude = x;
}

void plk_pil_reset(void) {
  memset(pil_rows, 0, sizeof pil_rows);
  if (!tables_ready) tables();
}

void plk_cpi_reset(void) { memset(cpi_rows, 0, sizeof cpi_rows); }

void plk_llr_reset(void) {
  for (int32_t i = 0; i < PLK_MAX_NUM_CTX; i++) llr_snr[i] = -32768;
  if (!tables_ready) tables();
}

static void pil_start(struct pil_row *row, const struct plk_tok *in) {
  uint64_t cfg = plk_arg_get(in->arg, ARG_CFG_LSB, 64);
  memset(row, 0, sizeof *row);
  row->rate_code = (int32_t)(cfg & 3);
  row->pilot_len = ((cfg >> 3) & 1) ? 16 : 8;
  row->quadratic = (int32_t)((cfg >> 4) & 1);
  row->spacing = (int32_t)((cfg >> 8) & 0x3ff);
  row->payload = (int32_t)((cfg >> 20) & 0xfff);
  row->sync_word = (uint32_t)(cfg >> 32);
  row->freq0 = (uint32_t)plk_arg_get(in->arg, ARG_FREQ_LSB, 32);
  row->searching = 1;
}

/* Send the update of a completed block to plk_rot and the shadow */
static void pil_update(struct pil_row *row, int32_t id, uint32_t frame, int32_t nu, int32_t rate) {
  int32_t word = (int32_t)((int64_t)nu * (1 << (6 - row->rate_code)));
  uint32_t apply = frame + LAMBDA;
  row->last_freq = row->freq0 + (uint32_t)word;
  row->last_rate = rate;
  row->updated = 1;
  row->shadow_pending = 1;
  row->shadow_frame = apply + (uint32_t)(20 << row->rate_code);
  row->shadow_word = word;
  row->shadow_rate = rate;
  plk_chain_note_update(id, apply, (int32_t)row->last_freq, rate);
}

static void pil_end(struct pil_row *row, int32_t id, uint32_t frame, int32_t code) {
  row->ended = 1;
  plk_chain_note_end(id, frame, code);
}

/* Sync search on one symbol */
static void pil_search(struct pil_row *row, const struct plk_tok *in, uint32_t n, int32_t y_re,
                       int32_t y_im) {
  int64_t d = (int64_t)y_re * row->prev_re + (int64_t)y_im * row->prev_im;
  uint32_t pattern = (row->sync_word ^ (row->sync_word >> 1)) & 0x7fffffffu;
  int32_t metric;

  row->history = ((row->history << 1) | (d < 0 ? 1u : 0u)) & 0x7fffffffu;
  row->prev_re = y_re;
  row->prev_im = y_im;
  row->sync_re[n & 31] = y_re;
  row->sync_im[n & 31] = y_im;
  metric = 31 - __builtin_popcount(row->history ^ pattern);

  if (n >= SYNC_FIRST && n <= SYNC_LAST && metric >= SYNC_THRESH) {
    row->searching = 0;
    row->sync_index = n;
    row->h1_re = row->h1_im = row->h2_re = row->h2_im = 0;

    /* Correlate both halves of the sync word from the buffer */
    for (int32_t i = 0; i < 32; i++) {
      int32_t sign = ((row->sync_word >> (31 - i)) & 1) ? -1 : 1;
      uint32_t address = (n - 31 + (uint32_t)i) & 31;
      if (i < 16) {
        row->h1_re += sign * row->sync_re[address];
        row->h1_im += sign * row->sync_im[address];
      } else {
        row->h2_re += sign * row->sync_re[address];
        row->h2_im += sign * row->sync_im[address];
      }
    }
    return;
  }
  if (n == SYNC_LAST) pil_end(row, in->id, in->frame, END_TRUNC_SYNC);
}

/* Position of a symbol after the sync word, -1 for data, block number otherwise */
static int32_t pil_position(const struct pil_row *row, uint32_t q, int32_t *block, int32_t *offset,
                            int32_t *last_block) {
  int32_t pl = row->pilot_len, ps = row->spacing;
  int32_t segments = (row->payload + ps - 1) / ps;
  uint32_t rest, period;
  int32_t k, within, length;
  *last_block = segments;
  if (q < (uint32_t)pl) {
    *block = 0;
    *offset = (int32_t)q;
    return 1;
  }
  rest = q - (uint32_t)pl;
  period = (uint32_t)(ps + pl);
  k = (int32_t)(rest / period) + 1;
  within = (int32_t)(rest % period);
  if (k > segments) return 0;
  length = (k < segments) ? ps : row->payload - (segments - 1) * ps;
  *block = k;
  if (within < length) {
    *offset = within;
    return -1;
  }
  if (within < length + pl) {
    *offset = within - length;
    return 1;
  }
  return 0;
}

static void pil_squared(struct pil_row *row, int32_t y_re, int32_t y_im) {
  int64_t zr = ((int64_t)y_re * y_re - (int64_t)y_im * y_im) >> 12;
  int64_t zi = ((int64_t)y_re * y_im) >> 11;
  row->z_re += zr;
  row->z_im += zi;
  if (++row->sub_count < 8) return;

  /* Close a sub-block and add its lag-8 product */
  if (row->sub_index >= 1) {
    int64_t values[4] = {row->z_re, row->z_im, row->z_prev_re, row->z_prev_im};
    int32_t s = fit_shift(values, 4, 16);
    int64_t ar = row->z_re >> s, ai = row->z_im >> s;
    int64_t br = row->z_prev_re >> s, bi = row->z_prev_im >> s;
    row->s_re += (ar * br + ai * bi) * ((int64_t)1 << (2 * s));
    row->s_im += (ai * br - ar * bi) * ((int64_t)1 << (2 * s));
  }
  row->z_prev_re = row->z_re;
  row->z_prev_im = row->z_im;
  row->z_re = row->z_im = 0;
  row->sub_count = 0;
  row->sub_index++;
}

static int32_t bit_length(int64_t value) {
  int32_t bits = 0;
  while (bits < 63 && (value >> bits) != 0) bits++;
  return bits;
}

/*
 * Smooth the measured rate over pilot blocks and limit it to +/-1 kHz/s. The shift grows with the symbol
 * rate and falls with the spacing and with the block's pilot SNR.
 */
static int32_t pil_rate_step(int32_t rate, int32_t rate_meas, int32_t r, int32_t delta_sum, int64_t magnitude,
                             int64_t energy, int32_t pl) {
  int64_t power = magnitude * magnitude, noise = (int64_t)694 * pl * energy - power, next;
  int32_t q = noise > 0 ? bit_length(power) - bit_length(noise) : 31;
  int32_t a = (q + 2 * (pl == 16 ? 4 : 3) - 11) >> 1;
  int32_t shift = 2 * (13 - r - bit_length(delta_sum)) - 1 - a;
  if (shift < 1) shift = 1;
  if (shift > 15) shift = 15;
  next = (int64_t)rate + (((int64_t)rate_meas - rate) >> shift);
  if (next > PIL_RATE_MAX) next = PIL_RATE_MAX;
  if (next < -PIL_RATE_MAX) next = -PIL_RATE_MAX;
  return (int32_t)next;
}

/* Pilot block k completes on this token */
static void pil_block(struct pil_row *row, const struct plk_tok *in, int32_t k, int32_t last_block,
                      int32_t word, struct plk_tok *out) {
  int32_t theta, r = row->rate_code, pl = row->pilot_len;
  int64_t magnitude, energy = row->block_energy >> 8;
  int32_t segments = last_block;

  pil_cordic(row->block_re, row->block_im, &theta, &magnitude);

  if (k == 0) {
    int64_t h2_re = row->h2_re + row->block_re, h2_im = row->h2_im + row->block_im;
    int64_t values[4] = {row->h1_re, row->h1_im, h2_re, h2_im};
    int32_t s = fit_shift(values, 4, 16);
    int64_t a_re = row->h1_re >> s, a_im = row->h1_im >> s;
    int64_t b_re = h2_re >> s, b_im = h2_im >> s;
    int32_t alpha;
    int64_t unused;
    pil_cordic(b_re * a_re + b_im * a_im, b_im * a_re - b_re * a_im, &alpha, &unused);
    row->psi = wrap16(theta + row->block_phase_shadow);
    row->nu = (int32_t)rnd((int64_t)alpha * rec_table[16 + pl / 2], 13);
    row->magnitude = (int32_t)magnitude;
    row->energy = energy;
    row->rate_est = 0;
    row->delta_prev = 0;
    pil_update(row, in->id, in->frame, row->nu, 0);
  } else {
    int32_t length = (k < segments) ? row->spacing : row->payload - (segments - 1) * row->spacing;
    int32_t delta = length + pl;
    int32_t nu_sq = 0, beta, w, e, psi_hat, psi, nu, curv = 0, rate_meas;
    int64_t nu_pred, unused;
    if (row->s_re != 0 || row->s_im != 0) {
      pil_cordic(row->s_re, row->s_im, &beta, &unused);
      nu_sq = beta * 16;
    }
    w = wrap16(theta + row->block_phase_shadow);
    nu_pred = (int64_t)(word >> (6 - r)) + nu_sq;
    psi_hat = (int32_t)((int64_t)row->psi + rnd(nu_pred * delta, 8));
    e = wrap16((int64_t)w - psi_hat);
    psi = psi_hat + e;
    nu = (int32_t)sat_bits(rnd((int64_t)(psi - row->psi) * rec_table[delta], 13), 24);
    if (k >= 2 && row->quadratic)
      curv = (int32_t)sat_bits(
          rnd((int64_t)(nu - row->nu) * rec_table[row->delta_prev + delta], 13), 20);
    if (k >= 2) {
      rate_meas = (int32_t)sat_bits(rnd((int64_t)(nu - row->nu) * rec_table[row->delta_prev + delta], 2 * r), 32);
      row->rate_est = pil_rate_step(row->rate_est, rate_meas, r, row->delta_prev + delta, magnitude, energy, pl);
    }

    /* Hand the segment to plk_cpi */
    plk_arg_set(out->arg, PIL_KIND_LSB, 2, 2);
    plk_arg_set(out->arg, PIL_PHS_LSB, 16, (uint64_t)(row->psi & 0xffff));
    plk_arg_set(out->arg, PIL_NU_LSB, 24, (uint64_t)nu);
    plk_arg_set(out->arg, PIL_CURV_LSB, 20, (uint64_t)curv);
    plk_arg_set(out->arg, PIL_MSUM_LSB, 24, (uint64_t)(row->magnitude + magnitude));
    plk_arg_set(out->arg, PIL_ESUM_LSB, 29, (uint64_t)(row->energy + energy));

    plk_note(2, "pil: context %d block %d psi %d nu %d nu_sq %d e %d curv %d rate %d", in->id, k, psi, nu,
             nu_sq, e, curv, row->rate_est);
    pil_update(row, in->id, in->frame, nu, row->rate_est);

    /* Decide the end of the burst, a complete burst first */
    {
      int32_t bad = e > 16384 || e < -16384 || magnitude * magnitude < (int64_t)320 * pl * energy;
      if (k == segments)
        pil_end(row, in->id, in->frame, END_COMPLETE);
      else if (k >= 2 && bad && row->lock_bad)
        pil_end(row, in->id, in->frame, END_TRUNC_LOCK);
      row->lock_bad = bad;
    }

    row->psi = psi;
    row->nu = nu;
    row->magnitude = (int32_t)magnitude;
    row->energy = energy;
    row->delta_prev = delta;
  }

  /* Start the next segment */
  row->block_re = row->block_im = row->block_energy = 0;
  row->s_re = row->s_im = 0;
  row->z_re = row->z_im = 0;
  row->sub_count = 0;
  row->sub_index = 0;
}

int32_t plk_pil_token(const struct plk_tok *in, struct plk_tok *out) {
  struct pil_row *row = &pil_rows[in->id];
  uint32_t phi;
  int32_t word, present, y_re, y_im;
  uint32_t n, sample;

  *out = *in;
  if (in->kind == PLK_TOK_START) {
    pil_start(row, in);
    return 1;
  }
  if (in->kind == PLK_TOK_CLOSE) {
    plk_arg_set(out->arg, ARG_FEST_LSB, 32, row->updated ? row->last_freq : row->freq0);
    plk_arg_set(out->arg, ARG_REST_LSB, 32, row->updated ? (uint32_t)row->last_rate : 0);
    return 1;
  }
  if (in->kind != PLK_TOK_DATA) return 1;
  if (row->ended) return 0;

  /* Step the shadow oscillator */
  if (row->shadow_pending && row->shadow_frame == in->frame) {
    row->word = (int64_t)row->shadow_word * 65536;
    row->rate = row->shadow_rate;
    row->shadow_pending = 0;
  }
  phi = row->phi;
  word = (int32_t)(row->word >> 16);
  row->phi += (uint32_t)word;
  row->word += row->rate;
  row->word = (int64_t)(((uint64_t)row->word & 0xffffffffffffull) ^ 0x800000000000ull) -
              (int64_t)0x800000000000ull;

  sample = (uint32_t)plk_arg_get(in->arg, ARG_SMP_LSB, 32);
  present = (int32_t)plk_arg_get(in->arg, ARG_PRESENT_BIT, 1);
  memset(out->arg, 0, sizeof out->arg);
  plk_arg_set(out->arg, ARG_SMP_LSB, 32, sample);
  plk_arg_set(out->arg, ARG_PRESENT_BIT, 1, (uint64_t)present);
  if (!present) return 1;

  y_re = plk_iq_re(sample);
  y_im = plk_iq_im(sample);
  n = (uint32_t)plk_arg_get(in->arg, ARG_SYMIDX_LSB, 16);
  if (row->searching) {
    pil_search(row, in, n, y_re, y_im);
    return 1;
  }

  {
    uint32_t q = (n - row->sync_index - 1) & 0xffff;
    int32_t block, offset, last_block;
    int32_t where = pil_position(row, q, &block, &offset, &last_block);
    if (where < 0) {
      /* Store a data symbol */
      plk_arg_set(out->arg, PIL_KIND_LSB, 2, 1);
      plk_arg_set(out->arg, PIL_PHS_LSB, 16, (uint64_t)(rnd(phi, 16) & 0xffff));
      pil_squared(row, y_re, y_im);
    } else if (where > 0) {
      row->block_re += y_re;
      row->block_im += y_im;
      row->block_energy += (int64_t)y_re * y_re + (int64_t)y_im * y_im;
      if (offset == row->pilot_len / 2)
        row->block_phase_shadow =
            (int32_t)(rnd((int64_t)(uint32_t)(phi - (uint32_t)word * (2u << row->rate_code)), 16) &
                      0xffff);
      if (offset == row->pilot_len - 1) pil_block(row, in, block, last_block, word, out);
    }
  }
  return 1;
}

/* Rotation CORDIC, returns the corrected real part */
static int32_t cpi_rotate(int32_t x_in, int32_t y_in, int32_t angle) {
  int64_t x = x_in, y = y_in, a = angle;
  if (a >= 16384) {
    int64_t t = x;
    x = -y;
    y = t;
    a -= 16384;
  } else if (a < -16384) {
    int64_t t = x;
    x = y;
    y = -t;
    a += 16384;
  }
  for (int32_t i = 0; i < 16; i++) {
    int64_t nx, ny;
    if (a >= 0) {
      nx = x - (y >> i);
      ny = y + (x >> i);
      a -= atan_table[i];
    } else {
      nx = x + (y >> i);
      ny = y - (x >> i);
      a += atan_table[i];
    }
    x = nx;
    y = ny;
  }
  return (int32_t)x;
}

int32_t plk_cpi_token(const struct plk_tok *in, struct plk_tok *out) {
  struct cpi_row *row = &cpi_rows[in->id];
  int32_t kind;

  if (in->kind == PLK_TOK_START) {
    row->count = 0;
    row->pilot_len = ((plk_arg_get(in->arg, ARG_CFG_LSB, 64) >> 3) & 1) ? 16 : 8;
    out[0] = *in;
    return 1;
  }
  if (in->kind != PLK_TOK_DATA) {
    out[0] = *in;
    return 1;
  }
  kind = (int32_t)plk_arg_get(in->arg, PIL_KIND_LSB, 2);
  if (kind == 1) {
    uint32_t sample = (uint32_t)plk_arg_get(in->arg, ARG_SMP_LSB, 32);
    if (row->count >= SYMBUF) return plk_fail("symbol buffer overflow on context %d", in->id);
    row->sym_re[row->count] = plk_iq_re(sample);
    row->sym_im[row->count] = plk_iq_im(sample);
    /* Keep the shadow phase to 2^-7 turn, as the buffer stores it */
    row->sym_phs[row->count] = (int32_t)((((plk_arg_get(in->arg, PIL_PHS_LSB, 16) + 256) >> 9) & 127) << 9);
    row->count++;
    return 0;
  }
  if (kind != 2) return 0;

  /* Read the segment out with its interpolated phase */
  {
    int32_t psi0 = (int32_t)plk_arg_get(in->arg, PIL_PHS_LSB, 16);
    int32_t nu = plk_sext(plk_arg_get(in->arg, PIL_NU_LSB, 24), 24);
    int32_t curv = plk_sext(plk_arg_get(in->arg, PIL_CURV_LSB, 20), 20);
    uint64_t msum = plk_arg_get(in->arg, PIL_MSUM_LSB, 24);
    uint64_t esum = plk_arg_get(in->arg, PIL_ESUM_LSB, 29);
    int32_t length = row->count, delta = row->count + row->pilot_len;
    for (int32_t j = 0; j < length; j++) {
      int64_t x2 = row->pilot_len + 1 + 2 * j;
      int64_t psi = psi0 + rnd((int64_t)nu * x2, 9) + rnd((int64_t)curv * x2 * (x2 - 2 * delta), 18);
      int32_t gamma = wrap16(psi - row->sym_phs[j]);
      int32_t rc = cpi_rotate(row->sym_re[j], row->sym_im[j], wrap16(-(int64_t)gamma));
      struct plk_tok *o = &out[j];
      o->kind = PLK_TOK_DATA;
      o->id = in->id;
      o->channel = in->channel;
      o->frame = in->frame;
      memset(o->arg, 0, sizeof o->arg);
      plk_arg_set(o->arg, CPI_RC_LSB, 18, (uint64_t)rc);
      plk_arg_set(o->arg, ARG_PRESENT_BIT, 1, 1);
      plk_arg_set(o->arg, CPI_MSUM_LSB, 24, msum);
      plk_arg_set(o->arg, CPI_ESUM_LSB, 29, esum);
      plk_arg_set(o->arg, CPI_PL16_BIT, 1, row->pilot_len == 16);
    }
    row->count = 0;
    return length;
  }
}

static int32_t bitlen(uint64_t v) {
  int32_t b = 0;
  while (v) {
    v >>= 1;
    b++;
  }
  return b;
}

static int32_t llr_log(uint64_t v) {
  int32_t b = bitlen(v);
  int32_t f = b >= 7 ? (int32_t)((v >> (b - 7)) & 63) : (int32_t)((v << (7 - b)) & 63);
  return 771 * (b - 1) + log_table[f];
}

int32_t plk_llr_token(const struct plk_tok *in, struct plk_tok *out) {
  *out = *in;
  if (!tables_ready) tables();
  if (in->kind == PLK_TOK_START) {
    llr_snr[in->id] = -32768;
    return 1;
  }
  if (in->kind == PLK_TOK_CLOSE) {
    plk_arg_set(out->arg, ARG_SNR_LSB, 16, (uint64_t)(uint16_t)llr_snr[in->id]);
    return 1;
  }
  if (in->kind != PLK_TOK_DATA) return 1;

  {
    int32_t p = plk_arg_get(in->arg, CPI_PL16_BIT, 1) ? 5 : 4;
    int64_t m = (int64_t)(plk_arg_get(in->arg, CPI_MSUM_LSB, 24) >> p);
    int64_t esum = (int64_t)plk_arg_get(in->arg, CPI_ESUM_LSB, 29);
    int64_t rc = plk_sext(plk_arg_get(in->arg, CPI_RC_LSB, 18), 18);
    int64_t noise = ((esum * 11108) >> (p + 4)) - m * m;
    int32_t b, mant, llr;
    int64_t t, u;
    if (noise < 1) noise = 1;
    b = bitlen((uint64_t)noise);
    mant = b >= 9 ? (int32_t)(noise >> (b - 9)) : (int32_t)(noise << (9 - b));
    t = m * recip_table[mant - 256];
    u = t * rc;
    llr = (int32_t)rnd(u, b + 5);
    if (llr > 127) llr = 127;
    if (llr < -127) llr = -127;

    llr_snr[in->id] = m == 0 ? -32768 : (int32_t)sat_bits(llr_log((uint64_t)(m * m)) - llr_log((uint64_t)noise), 16);

    memset(out->arg, 0, sizeof out->arg);
    plk_arg_set(out->arg, ARG_LLR_LSB, 8, (uint64_t)(uint8_t)llr);
    plk_arg_set(out->arg, ARG_PRESENT_BIT, 1, 1);
  }
  return 1;
}
