/* Preamble acquisition model */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plk_model_int.h"

#define CHIRP PLK_CHIRP_N
#define MAX_ACQ 4096
#define ENTRIES 2
#define MAX_CONF 65536
#define STRONG_METRIC 1024

enum { FREE, OPEN, DETECTED, CROSSED, CONFIRMING, HELD };

typedef unsigned __int128 u128;

struct cplx {
  int64_t re;
  int64_t im;
};

struct entry {
  int32_t state;
  int32_t ku;
  int32_t age;
  int32_t n;
  uint64_t q[4];
  uint64_t q_outer[2];
  uint64_t zu;
  uint64_t pu_prev;
  uint64_t mu_prev;
  uint64_t pu_before;
  uint64_t mu_before;
  struct cplx hist[16][2];
  struct cplx hist_sum[2];
  struct cplx s;
  uint32_t rc;
  int32_t kd;
  int32_t kc;
  uint64_t r[4];
  uint64_t r_outer[2];
  uint64_t zd;
  uint32_t tsync_frame;
  int32_t tsync_frac;
  int32_t freq;
  int32_t metric;
  uint64_t power;
  int32_t balanced;
};

struct released {
  int32_t valid;
  uint32_t tsync_frame;
  uint64_t absolute;
  uint64_t power;
};

struct confirmation {
  int32_t channel;
  uint32_t tsync_frame;
  int32_t tsync_frac;
  int32_t freq;
  int32_t metric;
  int32_t disabled;
};

static struct {
  int32_t ready;
  int32_t chirp_re[CHIRP], chirp_im[CHIRP];
  int32_t tw_re[1024], tw_im[1024];
  uint32_t thresh_pre, thresh_det, thresh_conf;
  uint32_t enable;
  uint32_t dropped;
  uint32_t frame;
  uint32_t next_grid;
  uint32_t *window;
  struct entry entries[PLK_MAX_NUM_CH][ENTRIES];
  struct released last[PLK_MAX_NUM_CH];
  struct confirmation *confs;
  int32_t conf_count;
  int32_t dup_count;
  int32_t discard_count;
} acq;

/* Tables computed in the same order as their generator */
static void tables(void) {
  for (int32_t v = 0; v < CHIRP; v++) {
    int64_t p = ((int64_t)v * v - (int64_t)CHIRP * v) % (4 * CHIRP);
    double angle;
    if (p < 0) p += 4 * CHIRP;
    angle = 2.0 * PLK_PI * (double)p / (4.0 * CHIRP);
    acq.chirp_re[v] = (int32_t)floor(32767.0 * cos(angle) + 0.5);
    acq.chirp_im[v] = (int32_t)floor(32767.0 * sin(angle) + 0.5);
  }
  for (int32_t i = 0; i < 1024; i++) {
    acq.tw_re[i] = (int32_t)floor(32767.0 * cos(2.0 * PLK_PI * i / 1024.0) + 0.5);
    acq.tw_im[i] = -(int32_t)floor(32767.0 * sin(2.0 * PLK_PI * i / 1024.0) + 0.5);
  }
  acq.ready = 1;
}

int32_t plk_acq_chirp(int32_t index, int32_t imag) {
  if (!acq.ready) tables();
  return imag ? acq.chirp_im[index & (CHIRP - 1)] : acq.chirp_re[index & (CHIRP - 1)];
}

int32_t plk_acq_twiddle(int32_t index, int32_t imag) {
  if (!acq.ready) tables();
  return imag ? acq.tw_im[index & 1023] : acq.tw_re[index & 1023];
}

void plk_acq_reset(void) {
  if (!acq.ready) tables();
  free(acq.window);
  acq.window = calloc((size_t)plk_cfg.acq_n * PLK_MAX_NUM_CH, sizeof(uint32_t));
  memset(acq.entries, 0, sizeof acq.entries);
  memset(acq.last, 0, sizeof acq.last);
  if (!acq.confs) acq.confs = malloc(MAX_CONF * sizeof *acq.confs);
  acq.conf_count = 0;
  acq.dup_count = 0;
  acq.discard_count = 0;
  acq.frame = 0;
  acq.next_grid = (uint32_t)plk_cfg.acq_n - 1;
  acq.thresh_pre = 0x100;
  acq.thresh_det = 0xC0;
  acq.thresh_conf = 0xC0;
  acq.enable = 0;
  acq.dropped = 0;
}

void plk_acq_thresholds(int32_t pre, int32_t det, int32_t conf) {
  acq.thresh_pre = (uint32_t)pre & 0xffff;
  acq.thresh_det = (uint32_t)det & 0xffff;
  acq.thresh_conf = (uint32_t)conf & 0xffff;
}

/* A channel that was disabled at any time before a sweep counts as disabled in it */
void plk_acq_channel_enable(uint32_t mask) {
  acq.enable = mask;
  acq.dropped |= ~mask;
}

static int32_t log2i(int64_t value) {
  int32_t bits = 0;
  while (((int64_t)1 << (bits + 1)) <= value) bits++;
  return bits;
}

/* Highest set bit of a positive value, -1 for zero */
static int32_t top_bit(u128 value) {
  int32_t bit = -1;
  while (value) {
    value >>= 1;
    bit++;
  }
  return bit;
}

static int64_t magnitude32(int32_t value) { return value < 0 ? -(int64_t)value : value; }

static int64_t bf(int64_t s) { return (s + 1) >> 1; }

static void twiddle_mul(struct cplx *x, int32_t index) {
  int64_t wr = acq.tw_re[index], wi = acq.tw_im[index];
  int64_t yr = (x->re * wr - x->im * wi + (1 << 14)) >> 15;
  int64_t yi = (x->re * wi + x->im * wr + (1 << 14)) >> 15;
  x->re = yr;
  x->im = yi;
}

/* Radix-2^2 decimation in frequency, output in natural order */
static void fft(struct cplx *a, struct cplx *out) {
  const int32_t m = plk_cfg.acq_n;
  const int32_t bits = log2i(m);
  int32_t p;

  for (p = 0; ((int64_t)1 << (2 * (p + 1))) <= m; p++) {
    int32_t block = m >> (2 * p);
    int32_t quarter = block / 4;
    for (int32_t base = 0; base < m; base += block) {
      struct cplx *e = a + base;

      /* Apply the first butterfly */
      for (int32_t n2 = 0; n2 < 2; n2++)
        for (int32_t n3 = 0; n3 < quarter; n3++) {
          struct cplx x = e[n2 * quarter + n3], y = e[2 * quarter + n2 * quarter + n3];
          e[n2 * quarter + n3].re = bf(x.re + y.re);
          e[n2 * quarter + n3].im = bf(x.im + y.im);
          e[2 * quarter + n2 * quarter + n3].re = bf(x.re - y.re);
          e[2 * quarter + n2 * quarter + n3].im = bf(x.im - y.im);
        }

      /* Apply the second butterfly with -j */
      for (int32_t n1 = 0; n1 < 2; n1++)
        for (int32_t n3 = 0; n3 < quarter; n3++) {
          struct cplx x = e[2 * n1 * quarter + n3], y = e[2 * n1 * quarter + quarter + n3];
          if (n1) {
            int64_t t = y.re;
            y.re = y.im;
            y.im = -t;
          }
          e[2 * n1 * quarter + n3].re = bf(x.re + y.re);
          e[2 * n1 * quarter + n3].im = bf(x.im + y.im);
          e[2 * n1 * quarter + quarter + n3].re = bf(x.re - y.re);
          e[2 * n1 * quarter + quarter + n3].im = bf(x.im - y.im);
        }

      /* Multiply by the twiddles */
      for (int32_t n1 = 0; n1 < 2; n1++)
        for (int32_t n2 = 0; n2 < 2; n2++)
          for (int32_t n3 = 0; n3 < quarter; n3++) {
            int32_t exponent = n3 * (n1 + 2 * n2);
            if (exponent) twiddle_mul(&e[2 * n1 * quarter + n2 * quarter + n3], exponent * 1024 / block);
          }
    }
  }

  /* Finish with radix 2 when log2 M is odd */
  if (bits & 1) {
    for (int32_t i = 0; i < m; i += 2) {
      struct cplx x = a[i], y = a[i + 1];
      a[i].re = bf(x.re + y.re);
      a[i].im = bf(x.im + y.im);
      a[i + 1].re = bf(x.re - y.re);
      a[i + 1].im = bf(x.im - y.im);
    }
  }

  for (int32_t n = 0; n < m; n++) {
    int32_t k = 0;
    for (int32_t b = 0; b < bits; b++)
      if (n & (1 << b)) k |= 1 << (bits - 1 - b);
    out[k] = a[n];
  }
}

struct spectrum {
  struct cplx bin[MAX_ACQ];
  uint64_t power[MAX_ACQ];
  uint64_t cell[MAX_ACQ / 2];
  int32_t peak;
  int32_t group_peak[16];
};

/* The four bins of folded bin k, as two neighbouring pairs */
static void folded_bins(int32_t k, int32_t *b) {
  const int32_t m = plk_cfg.acq_n, h = m / 2;
  b[0] = k;
  b[1] = k + 1;
  b[2] = k + h;
  b[3] = (k + h + 1) % m;
}

static void cells(struct spectrum *sp) {
  const int32_t m = plk_cfg.acq_n, h = m / 2;
  sp->peak = 0;
  for (int32_t k = 0; k < m; k++)
    sp->power[k] = (uint64_t)(sp->bin[k].re * sp->bin[k].re + sp->bin[k].im * sp->bin[k].im);
  for (int32_t k = 0; k < h; k++) {
    int32_t b[4];
    folded_bins(k, b);
    sp->cell[k] = sp->power[b[0]] + sp->power[b[1]] + sp->power[b[2]] + sp->power[b[3]];
    if (sp->cell[k] > sp->cell[sp->peak]) sp->peak = k;
  }

  /* Peaks of 16 groups of neighbouring folded bins */
  for (int32_t j = 0; j < 16; j++) {
    int32_t first = j * (h / 16);
    sp->group_peak[j] = first;
    for (int32_t k = first + 1; k < first + h / 16; k++)
      if (sp->cell[k] > sp->cell[sp->group_peak[j]]) sp->group_peak[j] = k;
  }
}

static int32_t passes(u128 sum, uint32_t threshold, u128 noise) {
  return (u128)16 * sum >= (u128)threshold * noise;
}

/* Word power of folded bin k, the sum of its two bins */
static uint64_t word_power(const struct spectrum *sp, int32_t k) {
  const int32_t h = plk_cfg.acq_n / 2;
  k = (k % h + h) % h;
  return sp->power[k] + sp->power[k + h];
}

/* Signal power per window of the best pair of neighbouring words around a peak */
static uint64_t pair_power(const uint64_t *pw, const uint64_t *outer, uint64_t noise, int32_t windows) {
  __int128 w0 = (__int128)pw[0] + pw[2], w1 = (__int128)pw[1] + pw[3];
  __int128 best = w0 + w1;
  if ((__int128)outer[0] + w0 > best) best = (__int128)outer[0] + w0;
  if ((__int128)outer[1] + w1 > best) best = (__int128)outer[1] + w1;
  best -= 4 * (__int128)noise;
  return best > 0 && windows > 0 ? (uint64_t)(best / windows) : 0;
}

/* Peak position in eighths of a bin above k, from the centroid of four word powers */
static int32_t centroid_eighths(const uint64_t *pw, const uint64_t *outer, uint64_t noise) {
  __int128 z = 2 * (__int128)noise;
  __int128 v[4], sum, weighted;
  int32_t count = 0;

  /* Remove the noise from each word power */
  v[0] = (__int128)outer[0] - z;
  v[1] = (__int128)pw[0] + pw[2] - z;
  v[2] = (__int128)pw[1] + pw[3] - z;
  v[3] = (__int128)outer[1] - z;
  sum = v[0] + v[1] + v[2] + v[3];
  if (sum <= 0) return 4;

  /* Round to the nearest eighth within -8 to 16 */
  weighted = -15 * v[0] + v[1] + 17 * v[2] + 33 * v[3];
  for (int32_t t = -7; t <= 16; t++)
    if (weighted >= 2 * (__int128)t * sum) count++;
  return count - 8;
}

/* Position word of a peak and its dominant half */
static uint32_t position_word(int32_t k, const uint64_t *pw, const uint64_t *outer, uint64_t noise,
                              int32_t *upper) {
  const int32_t m = plk_cfg.acq_n, h = m / 2;
  int64_t u8;
  *upper = ((u128)pw[2] + pw[3]) > ((u128)pw[0] + pw[1]);
  u8 = (int64_t)8 * k + centroid_eighths(pw, outer, noise) + (int64_t)8 * h * *upper;
  u8 = ((u8 % (8 * m)) + 8 * m) % (8 * m);
  return (uint32_t)(((uint64_t)u8 << 29) / (uint64_t)m);
}

/* Angle of S in 2^-16 turn */
static int32_t fine_angle(struct cplx s) {
  int64_t ar = s.re < 0 ? -s.re : s.re;
  int64_t ai = s.im < 0 ? -s.im : s.im;
  static const int32_t table[16] = {8192, 4836, 2555, 1297, 651, 326, 163, 81,
                                    41,   20,   10,   5,   3,   1,   1,   0};
  int32_t top = top_bit((u128)(ar > ai ? ar : ai));
  int32_t shift = top - 21 > 0 ? top - 21 : 0;
  int64_t x = s.re >> shift, y = s.im >> shift, z = 0;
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
      z += table[i];
    } else {
      nx = x - (y >> i);
      ny = y + (x >> i);
      z -= table[i];
    }
    x = nx;
    y = ny;
  }
  return (int32_t)(((z % 65536) + 65536) % 65536);
}

/* Resolve time and frequency of a confirmed entry */
static void resolve(struct entry *e) {
  int32_t up_upper, down_upper;
  uint32_t u = position_word(e->ku, e->q, e->q_outer, e->zu, &up_upper);
  uint32_t dw = position_word(e->kd, e->r, e->r_outer, e->zd, &down_upper);
  u128 q_lo = (u128)e->q[0] + e->q[1], q_hi = (u128)e->q[2] + e->q[3];
  u128 r_lo = (u128)e->r[0] + e->r[1], r_hi = (u128)e->r[2] + e->r[3];
  u128 w = (q_lo < q_hi ? q_lo : q_hi) + (r_lo < r_hi ? r_lo : r_hi);
  u128 t = (q_lo > q_hi ? q_lo : q_hi) + (r_lo > r_hi ? r_lo : r_hi);
  int32_t balanced = 2 * w >= t;
  /* Take the noise of both sums, 2 zu + 2 zd each, out of the wider test at M = 1024 */
  int32_t split = balanced || (plk_cfg.acq_n == 1024 && 4 * w >= t + 6 * ((u128)e->zu + e->zd));
  uint32_t d = dw - u;
  uint32_t s0, fc, fo;
  uint64_t rc256, r256, tsync;
  int64_t offset;
  u128 rsum = (u128)e->r[0] + e->r[1] + e->r[2] + e->r[3];

  /* A shift that the wider test alone asks for must land s0 within 5N/16 to 11N/16 */
  if (split && !balanced && (((d + 0x80000000u) >> 28) < 5 || ((d + 0x80000000u) >> 28) > 10)) split = 0;
  if (split && ((d >> 31) & 1) == ((d >> 30) & 1)) {
    dw += 0x80000000u;
    d = dw - u;
  }
  s0 = d >> 15;
  fc = u + (d >> 1) - (d & 0x80000000u);
  if (balanced) {
    uint32_t other = fc + 0x80000000u;
    int64_t mag_fc = (int32_t)fc < 0 ? -(int64_t)(int32_t)fc : (int32_t)fc;
    int64_t mag_other = (int32_t)other < 0 ? -(int64_t)(int32_t)other : (int32_t)other;
    if (mag_other < mag_fc) fc = other;
  }

  /* Refine the offset from the inter-chirp phase */
  if (e->s.re == 0 && e->s.im == 0) {
    fo = fc;
  } else {
    uint32_t fp = (uint32_t)fine_angle(e->s) << 7;
    uint32_t diff = (fp - fc) & 0x7fffff;
    fo = fc + (uint32_t)plk_sext(diff, 23);
  }
  e->freq = (int32_t)fo;
  e->balanced = balanced;

  /* Take the down-chirp start nearest the coarse one */
  rc256 = ((uint64_t)e->rc << 8) & 0xffffffffffull;
  offset = (int64_t)((((uint64_t)s0 + ((uint64_t)1 << 40) - rc256)) % (uint64_t)(256 * CHIRP));
  if (offset >= 128 * CHIRP) offset -= 256 * CHIRP;
  r256 = rc256 + (uint64_t)offset;
  tsync = (r256 + 256 * 2 * CHIRP) & 0xffffffffffull;
  e->tsync_frame = (uint32_t)(tsync >> 8);
  e->tsync_frac = (int32_t)(tsync & 0xff);

  plk_note(2, "acq: resolved t_sync %u freq %d, down power %.1f times the noise", e->tsync_frame, e->freq,
           (double)rsum / (double)(e->zd ? e->zd : 1));
  /* Take the exact down ratio as the metric */
  rsum = e->zd ? (16 * rsum) / e->zd : 65535;
  e->metric = rsum > 65535 ? 65535 : (int32_t)rsum;

  /* Take the smaller of the best-pair up and down powers per window as P */
  {
    uint64_t up = pair_power(e->q, e->q_outer, e->zu, e->n);
    uint64_t down = pair_power(e->r, e->r_outer, e->zd, e->kc);
    e->power = up < down ? up : down;
  }
}

static int32_t folded_distance(int32_t a, int32_t b) {
  int32_t h = plk_cfg.acq_n / 2;
  int32_t d = ((a - b) % h + h) % h;
  return d < h - d ? d : h - d;
}

/* Eighths of a full up-chirp level seen in a window, from 0 to 8 */
static int32_t level_eighths(const struct entry *e, uint64_t pu, uint64_t mu) {
  __int128 full = (__int128)e->q[0] + e->q[1] + e->q[2] + e->q[3] - 4 * (__int128)e->zu;
  __int128 seen = 256 * (__int128)e->n * ((__int128)pu - 4 * (__int128)mu);
  int32_t count = 0;
  for (int32_t k = 1; k <= 8; k++)
    if (seen >= (__int128)((2 * k - 1) * (2 * k - 1)) * full) count++;
  return count;
}

/* Among the strong down peaks, take the one nearest to where the start estimate puts the down tone */
static int32_t down_bin(const struct entry *e, const struct spectrum *down, uint64_t mu) {
  const int32_t m = plk_cfg.acq_n, h = m / 2;
  int32_t guess = (int32_t)(((uint32_t)e->ku + (e->rc % CHIRP) * (uint32_t)m / CHIRP) % (uint32_t)h);
  int32_t kq = down->peak, kd = kq;
  for (int32_t j = 0; j < 16; j++) {
    int32_t k = down->group_peak[j];
    if (2 * (u128)down->cell[k] >= down->cell[kq] && passes(down->cell[k], acq.thresh_pre, mu) &&
        folded_distance(k, kq) > 8 && folded_distance(k, guess) < folded_distance(kd, guess))
      kd = k;
  }
  return kd;
}

/* Coarse start of the down-chirps from the window before the crossing and the crossing window */
static uint32_t coarse_start(uint32_t c1, int32_t a_prev, int32_t a_cur) {
  const int32_t m = plk_cfg.acq_n, h = m / 2;
  uint32_t estimate[2];
  int32_t count = 0;
  if (a_prev >= 3 && a_prev <= 7)
    estimate[count++] = c1 - (uint32_t)h + (uint32_t)((a_prev - 4) * m / 8 - 3 * m / 16);
  if (a_cur >= 3 && a_cur <= 7) estimate[count++] = c1 + (uint32_t)((a_cur - 4) * m / 8 - 3 * m / 16);
  if (count == 2) return estimate[0] + (uint32_t)((int32_t)(estimate[1] - estimate[0]) >> 1);
  if (count == 1) return estimate[0];

  /* A previous window without up-chirp means the crossing came at least one window late */
  if (a_prev <= 2) return c1 - (uint32_t)(13 * m / 16 + CHIRP / 4);
  return c1 - (uint32_t)(h / 2);
}

/* Add the products of a pair of values with the pair one chirp earlier */
static void add_products(struct cplx *s, struct cplx lo, struct cplx hi, const struct cplx old[2]) {
  s->re += lo.re * old[0].re + lo.im * old[0].im + hi.re * old[1].re + hi.im * old[1].im;
  s->im += lo.im * old[0].re - lo.re * old[0].im + hi.im * old[1].re - hi.re * old[1].im;
}

/* Candidate update for one channel's window at grid point g */
static void window_update(int32_t channel, uint32_t grid, struct spectrum *up,
                          struct spectrum *down) {
  const int32_t m = plk_cfg.acq_n, h = m / 2, l = 2 * CHIRP / m;
  struct entry *entries = acq.entries[channel];
  uint64_t total = 0, mu;
  uint64_t pd = down->cell[down->peak];

  for (int32_t k = 0; k < m; k++) total += up->power[k];
  mu = total >> log2i(m);

  for (int32_t i = 0; i < ENTRIES; i++) {
    struct entry *e = &entries[i];
    uint64_t pu;
    if (e->state == FREE || e->state == HELD) continue;
    e->age++;
    e->pu_before = e->pu_prev;
    e->mu_before = e->mu_prev;
    pu = up->cell[e->ku];

    /* Take a crossing back if the window after it still holds more up than down power */
    if (e->state == CROSSED) {
      if (pu >= down->cell[e->kd]) {
        e->state = DETECTED;
        memset(e->hist, 0, sizeof e->hist);
        memset(e->hist_sum, 0, sizeof e->hist_sum);
      } else {
        e->state = CONFIRMING;
      }
    } else if (e->state == DETECTED && pd > pu && passes(pd, acq.thresh_pre, mu)) {
      /* Cross into the down-chirps once the up level has fallen, except at L = 1 */
      int32_t a_prev = level_eighths(e, e->pu_prev, e->mu_prev);
      int32_t a_cur = level_eighths(e, pu, mu);

      /* Cap the count of the window with the single up run at L = 1, because it reads high */
      if (l == 1 && a_cur > 5) a_cur = 5;
      if (l == 1 && a_cur == 0 && a_prev > 5) a_prev = 5;
      if (a_cur <= 5 || l == 1) {
        e->state = CROSSED;
        e->rc = coarse_start(grid - (uint32_t)h + 1, a_prev, a_cur);
        e->kd = l == 1 ? down->peak : down_bin(e, down, mu);
        continue;
      }
    }

    /* Accumulate the up windows */
    if (e->state == OPEN || e->state == DETECTED) {
      int32_t b[4];
      struct cplx z_lo, z_hi, y_lo, y_hi;
      folded_bins(e->ku, b);
      z_lo.re = up->bin[b[0]].re - up->bin[b[1]].re;
      z_lo.im = up->bin[b[0]].im - up->bin[b[1]].im;
      z_hi.re = up->bin[b[2]].re - up->bin[b[3]].re;
      z_hi.im = up->bin[b[2]].im - up->bin[b[3]].im;
      y_lo.re = up->bin[b[0]].re + up->bin[b[1]].re;
      y_lo.im = up->bin[b[0]].im + up->bin[b[1]].im;
      y_hi.re = up->bin[b[2]].re + up->bin[b[3]].re;
      y_hi.im = up->bin[b[2]].im + up->bin[b[3]].im;
      for (int32_t j = 0; j < 4; j++) e->q[j] += up->power[b[j]];
      e->q_outer[0] += word_power(up, e->ku - 1);
      e->q_outer[1] += word_power(up, e->ku + 2);
      e->zu += mu;
      e->pu_prev = pu;
      e->mu_prev = mu;
      if (e->n >= l) {
        add_products(&e->s, z_lo, z_hi, e->hist[l - 1]);

        /* Add the pair sums at L = 1, where the two bins of a pair can be in phase */
        if (l == 1) add_products(&e->s, y_lo, y_hi, e->hist_sum);
      }
      memmove(e->hist[1], e->hist[0], (size_t)(15) * sizeof e->hist[0]);
      e->hist[0][0] = z_lo;
      e->hist[0][1] = z_hi;
      e->hist_sum[0] = y_lo;
      e->hist_sum[1] = y_hi;
      e->n++;
      if (e->state == OPEN && e->n >= l + 2 &&
          passes((u128)e->q[0] + e->q[1] + e->q[2] + e->q[3], acq.thresh_det, e->zu))
        e->state = DETECTED;
      if (e->age >= 20 * CHIRP / m + 2 || e->n >= 63) e->state = FREE;
    }

    /* Accumulate the down windows and decide */
    if (e->state == CONFIRMING) {
      int32_t b[4];
      folded_bins(e->kd, b);
      for (int32_t j = 0; j < 4; j++) e->r[j] += down->power[b[j]];
      e->r_outer[0] += word_power(down, e->kd - 1);
      e->r_outer[1] += word_power(down, e->kd + 2);
      e->zd += mu;
      if (e->kc < 7) e->kc++;
      if ((int32_t)((grid + (uint32_t)h) - (e->rc + 2 * CHIRP - 1)) > 0 && e->kc >= l) {
        e->state = FREE;
        if (passes((u128)e->r[0] + e->r[1] + e->r[2] + e->r[3], acq.thresh_conf, e->zd)) {
          resolve(e);

          /* Leave offsets beyond 180 kHz to the neighbour that owns them */
          if (magnitude32(e->freq) <= 0x48000000)
            e->state = HELD;
          else
            acq.discard_count++;
        }
      }
    }
  }

  /* Renew or restart the entries near the up peak, or open a new one */
  if (passes(up->cell[up->peak], acq.thresh_pre, mu)) {
    int32_t near = 0, slot = -1;
    __int128 peak_excess = (__int128)up->cell[up->peak] - 4 * (__int128)mu;
    int32_t loud = passes(up->cell[up->peak], 4 * acq.thresh_pre, mu);
    for (int32_t i = 0; i < ENTRIES; i++) {
      struct entry *e = &entries[i];
      int32_t distance = folded_distance(e->ku, up->peak);
      __int128 held, before;
      if ((e->state != OPEN && e->state != DETECTED) || distance > 8) continue;

      /* Restart on a peak well above the mean excess that the entry holds, or on a loud one
         well above the entry's previous window. Only a loud peak renews the age, so that a
         weak steady tone near bin 0 of a quiet channel cannot hold an entry for good. */
      held = (__int128)e->q[0] + e->q[1] + e->q[2] + e->q[3] - 4 * (__int128)e->zu;
      before = (__int128)e->pu_before - 4 * (__int128)e->mu_before;
      if ((e->state == OPEN && distance >= 2) || e->n * peak_excess >= 4 * held ||
          (loud && e->n >= 2 && peak_excess >= 4 * before)) {
        int32_t age = loud ? 0 : e->age;
        memset(e, 0, sizeof *e);
        e->state = OPEN;
        e->ku = up->peak;
        e->age = age;
      } else if (loud) {
        e->age = 0;
      }
    }
    for (int32_t i = 0; i < ENTRIES; i++)
      if (entries[i].state != FREE && folded_distance(entries[i].ku, up->peak) <= 8) near = 1;
    if (!near) {
      for (int32_t i = 0; i < ENTRIES && slot < 0; i++)
        if (entries[i].state == FREE) slot = i;
      if (slot < 0)
        for (int32_t i = 0; i < ENTRIES; i++)
          if (entries[i].state == OPEN && (slot < 0 || entries[i].age > entries[slot].age)) slot = i;
      if (slot >= 0) {
        memset(&entries[slot], 0, sizeof entries[slot]);
        entries[slot].state = OPEN;
        entries[slot].ku = up->peak;
      }
    }
  }
}

static uint64_t absolute_freq(int32_t channel, int32_t freq) {
  uint64_t wrap = (uint64_t)1 << (31 + log2i(plk_cfg.num_ch));
  return ((uint64_t)channel * 0x80000000ull + (uint64_t)(int64_t)freq) & (wrap - 1);
}

enum { UNRELATED, SAME_BURST, IMAGE, HALF_CHIRP_IMAGE, WIDE_IMAGE };

/* Relation of two confirmations from their t_sync frames and absolute frequencies */
static int32_t relation(uint32_t frame_a, uint64_t abs_a, uint32_t frame_b, uint64_t abs_b) {
  uint64_t wrap = (uint64_t)1 << (31 + log2i(plk_cfg.num_ch));
  int64_t dt = (int32_t)(frame_a - frame_b);
  int64_t df = (int64_t)((abs_a - abs_b) & (wrap - 1));
  int64_t adt, adf;
  if (df >= (int64_t)(wrap / 2)) df -= (int64_t)wrap;
  adt = dt < 0 ? -dt : dt;
  adf = df < 0 ? -df : df;
  if ((adt <= 64 || llabs(adt - CHIRP) <= 64) && adf <= (1 << 24)) return SAME_BURST;
  if (llabs(adt - CHIRP / 2) <= 64 && llabs(adf - ((int64_t)1 << 30)) <= (1 << 24)) return HALF_CHIRP_IMAGE;
  if (adt <= 64 && llabs(adf - ((int64_t)1 << 31)) <= (1 << 24)) return WIDE_IMAGE;
  return UNRELATED;
}

/* A pair that takes an other offset is an image only half a chirp apart, since 320 kHz would join 640 kHz */
static int32_t image_pair(int32_t r, int32_t other) {
  return r == HALF_CHIRP_IMAGE || (r == WIDE_IMAGE && !other);
}

static int32_t neighbour(int32_t a, int32_t b) {
  int32_t n = plk_cfg.num_ch;
  int32_t d = ((a - b) % n + n) % n;
  return d == 0 || d == 1 || d == n - 1;
}

/* An entry is due once every channel that can see the burst or its image has confirmed it */
static int32_t due(const struct entry *e, uint32_t grid) {
  int32_t h = plk_cfg.acq_n / 2;
  return (int32_t)(grid - e->tsync_frame) >= CHIRP / 2 + 3 * h / 2 + 64;
}

/* Offsets that a confirmation stands for: its own, and the other one of a balanced peak if owned */
static int32_t hypotheses(const struct entry *e, int32_t freq[2]) {
  freq[0] = e->freq;
  freq[1] = (int32_t)((uint32_t)e->freq ^ 0x80000000u);
  return e->balanced && magnitude32(freq[1]) <= 0x48000000 ? 2 : 1;
}

/* An image wins only with half as much power again */
static int32_t stronger_image(uint64_t p_other, uint64_t p_own) {
  return (u128)2 * p_other >= (u128)3 * p_own && p_other > p_own;
}

/* Does entry (c2, j) win against entry (c, i); also report a same-burst match and its own hypothesis */
static int32_t wins(const struct entry *o, int32_t c2, int32_t j, int32_t shadowed, const struct entry *e,
                    int32_t c, int32_t i, int32_t *same, int32_t *own) {
  int32_t fe[2], fo[2];
  int32_t ne = hypotheses(e, fe), no = hypotheses(o, fo);
  int32_t image = 0;

  /* Try the pairs of hypotheses in order, the first match decides */
  *same = 0;
  for (int32_t x = 0; x < ne; x++)
    for (int32_t y = 0; y < no; y++) {
      if (relation(e->tsync_frame, absolute_freq(c, fe[x]), o->tsync_frame, absolute_freq(c2, fo[y])) !=
          SAME_BURST)
        continue;
      *same = 1;
      *own = x;
      if (magnitude32(fo[y]) != magnitude32(fe[x])) return magnitude32(fo[y]) < magnitude32(fe[x]);
      if (c2 != c) return c2 < c;
      return j < i;
    }

  /* Images compare every pair of hypotheses, and a shadowed entry never wins on them */
  if (shadowed) return 0;
  for (int32_t x = 0; x < ne; x++)
    for (int32_t y = 0; y < no; y++) {
      int32_t r = relation(e->tsync_frame, absolute_freq(c, fe[x]), o->tsync_frame, absolute_freq(c2, fo[y]));
      if (image_pair(r, x || y)) image = 1;
    }
  if (!image) return 0;

  /* Decide on power, with a margin only against a strong confirmation */
  if (e->metric >= STRONG_METRIC) return stronger_image(o->power, e->power);
  if (o->power != e->power) return o->power > e->power;
  if (c2 != c) return c2 < c;
  return j < i;
}

/* Does an earlier release suppress an entry of channel c, as the same burst or as an image */
static int32_t earlier_suppresses(const struct released *last, const struct entry *e, int32_t c) {
  int32_t hyp[2], count = hypotheses(e, hyp);
  int32_t image = 0;
  if (!last->valid) return UNRELATED;
  for (int32_t x = 0; x < count; x++) {
    int32_t r = relation(e->tsync_frame, absolute_freq(c, hyp[x]), last->tsync_frame, last->absolute);
    if (r == SAME_BURST) return SAME_BURST;
    if (image_pair(r, x)) image = 1;
  }
  if (image && (e->metric < STRONG_METRIC || stronger_image(last->power, e->power))) return IMAGE;
  return UNRELATED;
}

/* Is a held entry beaten as an image by a held neighbour not in skip, or by an earlier release */
static int32_t beaten(const struct released *earlier, int32_t c, int32_t i, int32_t (*skip)[ENTRIES]) {
  const struct entry *e = &acq.entries[c][i];
  for (int32_t c2 = 0; c2 < plk_cfg.num_ch; c2++) {
    if (!neighbour(c, c2)) continue;
    for (int32_t j = 0; j < ENTRIES; j++) {
      const struct entry *o = &acq.entries[c2][j];
      int32_t same, own = 0;
      if ((c2 == c && j == i) || o->state != HELD || (skip && skip[c2][j])) continue;
      if (wins(o, c2, j, 0, e, c, i, &same, &own) && !same) return 1;
    }
    if (earlier_suppresses(&earlier[c2], e, c) == IMAGE) return 1;
  }
  return 0;
}

/* Mark in two rounds, the second against the entries that the first left unmarked */
static void mark_shadowed(const struct released *earlier, int32_t shadowed[][ENTRIES]) {
  int32_t first[PLK_MAX_NUM_CH][ENTRIES];
  for (int32_t c = 0; c < plk_cfg.num_ch; c++)
    for (int32_t i = 0; i < ENTRIES; i++)
      first[c][i] = acq.entries[c][i].state == HELD && beaten(earlier, c, i, NULL);
  for (int32_t c = 0; c < plk_cfg.num_ch; c++)
    for (int32_t i = 0; i < ENTRIES; i++)
      shadowed[c][i] = acq.entries[c][i].state == HELD && beaten(earlier, c, i, first);
}

/* Record a released confirmation and make it the channel's last release */
static void pass_on(int32_t c, const struct entry *e, int32_t freq, int32_t disabled) {
  struct confirmation *conf = &acq.confs[acq.conf_count++];
  conf->channel = c;
  conf->tsync_frame = e->tsync_frame;
  conf->tsync_frac = e->tsync_frac;
  conf->freq = freq;
  conf->metric = e->metric;
  conf->disabled = disabled;
  acq.last[c].valid = 1;
  acq.last[c].tsync_frame = e->tsync_frame;
  acq.last[c].absolute = absolute_freq(c, freq);
  acq.last[c].power = e->power;
  plk_note(1, "acq: %s channel %d t_sync %u.%03d freq %d metric %d",
           disabled ? "pass on disabled" : "confirm", c, e->tsync_frame, e->tsync_frac, freq, e->metric);
}

/* Judge the held entries of one pass against their neighbours and the earlier releases */
static int32_t release_pass(uint32_t grid, uint32_t flush, int32_t disabled) {
  struct released earlier[PLK_MAX_NUM_CH];
  int32_t finished[PLK_MAX_NUM_CH][ENTRIES];
  int32_t shadowed[PLK_MAX_NUM_CH][ENTRIES];
  int32_t released = 0;

  memcpy(earlier, acq.last, sizeof earlier);
  memset(finished, 0, sizeof finished);
  mark_shadowed(earlier, shadowed);

  for (int32_t c = 0; c < plk_cfg.num_ch; c++)
    for (int32_t i = 0; i < ENTRIES; i++) {
      struct entry *e = &acq.entries[c][i];
      int32_t suppressed = 0, matches = 0, other_matches = 0;
      int32_t hyp[2];
      int32_t freq;
      if (e->state != HELD) continue;
      if (disabled ? !((flush >> c) & 1) : !due(e, grid)) continue;
      hypotheses(e, hyp);
      finished[c][i] = 1;

      /* Compare with every other held entry of the neighbours */
      for (int32_t c2 = 0; c2 < plk_cfg.num_ch; c2++) {
        if (!neighbour(c, c2)) continue;
        for (int32_t j = 0; j < ENTRIES; j++) {
          struct entry *o = &acq.entries[c2][j];
          int32_t same, own = 0;
          if ((c2 == c && j == i) || o->state != HELD) continue;
          if (wins(o, c2, j, shadowed[c2][j], e, c, i, &same, &own)) suppressed = 1;
          matches += same;
          other_matches += same && own == 1;
        }
      }

      /* Compare with earlier releases */
      for (int32_t c2 = 0; c2 < plk_cfg.num_ch; c2++)
        if (neighbour(c, c2) && earlier_suppresses(&earlier[c2], e, c) != UNRELATED) suppressed = 1;

      /* Take the other offset when every same-burst match used it */
      freq = matches > 0 && other_matches == matches ? hyp[1] : e->freq;

      if (suppressed) {
        acq.dup_count++;
        plk_note(2, "acq: duplicate on channel %d t_sync %u freq %d metric %d", c, e->tsync_frame, e->freq,
                 e->metric);
      } else if (acq.conf_count < MAX_CONF) {
        pass_on(c, e, freq, disabled);
        released++;
      }
    }

  /* Free the released and suppressed entries after every comparison is made */
  for (int32_t c = 0; c < plk_cfg.num_ch; c++)
    for (int32_t i = 0; i < ENTRIES; i++)
      if (finished[c][i]) acq.entries[c][i].state = FREE;
  return released;
}

/* Pass on the held entries of disabled channels, then release the due entries of a sweep */
static int32_t release(uint32_t grid, uint32_t flush) {
  int32_t released = release_pass(grid, flush, 1);
  return released + release_pass(grid, flush, 0);
}

static int32_t sweep(uint32_t grid) {
  const int32_t m = plk_cfg.acq_n;
  static struct cplx up_in[MAX_ACQ], down_in[MAX_ACQ];
  static struct spectrum up, down;
  uint32_t flush = ~acq.enable | acq.dropped;

  /* Keep counting a channel that stays disabled after this sweep */
  acq.dropped = ~acq.enable;

  for (int32_t c = 0; c < plk_cfg.num_ch; c++) {
    /* Free the unconfirmed entries of a disabled channel, and keep its held ones and last release */
    if ((flush >> c) & 1)
      for (int32_t i = 0; i < ENTRIES; i++)
        if (acq.entries[c][i].state != HELD) memset(&acq.entries[c][i], 0, sizeof acq.entries[c][i]);
    if (!((acq.enable >> c) & 1)) continue;

    /* Dechirp the window */
    for (int32_t n = 0; n < m; n++) {
      uint32_t f = grid - (uint32_t)m + 1 + (uint32_t)n;
      uint32_t x = acq.window[(size_t)(f % (uint32_t)m) * PLK_MAX_NUM_CH + (size_t)c];
      int64_t xr = plk_iq_re(x), xi = plk_iq_im(x);
      int64_t rr = acq.chirp_re[f % CHIRP], ri = acq.chirp_im[f % CHIRP];
      up_in[n].re = (xr * rr + xi * ri + (1 << 14)) >> 15;
      up_in[n].im = (xi * rr - xr * ri + (1 << 14)) >> 15;
      down_in[n].re = (xr * rr - xi * ri + (1 << 14)) >> 15;
      down_in[n].im = (xi * rr + xr * ri + (1 << 14)) >> 15;
    }
    fft(up_in, up.bin);
    fft(down_in, down.bin);
    cells(&up);
    cells(&down);
    window_update(c, grid, &up, &down);
  }
  return release(grid, flush);
}

int32_t plk_acq_push_frame_sample(int32_t channel, uint32_t sample) {
  if (!acq.window) plk_acq_reset();
  if (channel < 0 || channel >= plk_cfg.num_ch) return plk_fail("channel %d out of range", channel);
  acq.window[(size_t)(acq.frame % (uint32_t)plk_cfg.acq_n) * PLK_MAX_NUM_CH + (size_t)channel] = sample;
  return 0;
}

/* Close the current frame and run a sweep at a grid point */
int32_t plk_acq_end_frame(void) {
  uint32_t frame;
  int32_t released = 0;
  if (!acq.window) plk_acq_reset();
  frame = acq.frame++;
  if (frame == acq.next_grid) {
    released = sweep(frame);
    acq.next_grid += (uint32_t)plk_cfg.acq_n / 2;
  }
  return released;
}

int32_t plk_acq_conf_count(void) { return acq.conf_count; }

int32_t plk_acq_conf_get(int32_t index, int32_t *channel, uint32_t *tsync_frame,
                         int32_t *tsync_frac, int32_t *freq, int32_t *metric) {
  struct confirmation *conf;
  if (index < 0 || index >= acq.conf_count) return plk_fail("no confirmation %d", index);
  conf = &acq.confs[index];
  *channel = conf->channel;
  *tsync_frame = conf->tsync_frame;
  *tsync_frac = conf->tsync_frac;
  *freq = conf->freq;
  *metric = conf->metric;
  return 0;
}

int32_t plk_acq_conf_disabled(int32_t index) {
  if (index < 0 || index >= acq.conf_count) return plk_fail("no confirmation %d", index);
  return acq.confs[index].disabled;
}

int32_t plk_acq_dup_count(void) { return acq.dup_count; }

int32_t plk_acq_discard_count(void) { return acq.discard_count; }
