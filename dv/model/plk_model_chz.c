/* Filter bank model */

#include <string.h>

#include "plk_model_int.h"

#define HISTORY (PLK_NUM_TAPS * PLK_MAX_NUM_CH)

/* Twiddles for N = 32, W[m] = exp(+j 2 pi m / 32) in Q15 */
static const int16_t twiddle_re[16] = {32767, 32138, 30274, 27246, 23170, 18205, 12540, 6393,
                                       0,     -6393, -12540, -18205, -23170, -27246, -30274, -32138};
static const int16_t twiddle_im[16] = {0,     6393,  12540, 18205, 23170, 27246, 30274, 32138,
                                       32767, 32138, 30274, 27246, 23170, 18205, 12540, 6393};

static struct {
  int16_t coef[2][HISTORY];
  int32_t active;
  int32_t loaded;
  int32_t swap_request;
  uint32_t swap_count;
  int16_t hist_re[HISTORY];
  int16_t hist_im[HISTORY];
  int32_t head;
  int32_t fill;
  uint32_t frame;
  uint32_t out[PLK_MAX_NUM_CH];
} chz;

void plk_chz_reset(void) {
  memset(chz.hist_re, 0, sizeof chz.hist_re);
  memset(chz.hist_im, 0, sizeof chz.hist_im);
  memset(chz.out, 0, sizeof chz.out);
  chz.active = 0;
  chz.loaded = 0;
  chz.swap_request = 0;
  chz.swap_count = 0;
  chz.head = 0;
  chz.fill = 0;
  chz.frame = 0xffffffffu;
}

int32_t plk_chz_coef_write(int32_t index, int32_t value) {
  if (index < 0 || index >= PLK_NUM_TAPS * plk_cfg.num_ch)
    return plk_fail("coefficient index %d out of range", index);
  chz.coef[chz.active ^ 1][index] = (int16_t)value;
  return 0;
}

int32_t plk_chz_swap(void) {
  if (chz.swap_request) return plk_fail("swap already pending");
  chz.swap_request = 1;
  return 0;
}

uint32_t plk_chz_out(int32_t channel) {
  if (channel < 0 || channel >= plk_cfg.num_ch) return 0;
  return chz.out[channel];
}

uint32_t plk_chz_frame(void) { return chz.frame; }

int32_t plk_chz_swap_count(void) { return (int32_t)(chz.swap_count & 0xff); }

int32_t plk_chz_swap_pending(void) { return chz.swap_request; }

/* Sample x[n_f - age] from the history, zero before reset */
static void history(int32_t age, int32_t *re, int32_t *im) {
  int32_t index = (chz.head - 1 - age) % HISTORY;
  if (index < 0) index += HISTORY;
  *re = chz.hist_re[index];
  *im = chz.hist_im[index];
}

static void compute_frame(uint32_t frame) {
  const int32_t n = plk_cfg.num_ch;
  const int32_t half = n / 2;
  int32_t log2n = 0;
  int32_t v_re[PLK_MAX_NUM_CH], v_im[PLK_MAX_NUM_CH];
  int32_t x_re[PLK_MAX_NUM_CH], x_im[PLK_MAX_NUM_CH];
  const int16_t *h = chz.coef[chz.active];

  while ((1 << log2n) < n) log2n++;

  /* Zero frames until the first bank is in use */
  if (!chz.loaded) {
    for (int32_t k = 0; k < n; k++) chz.out[k] = 0;
    return;
  }

  /* Sum each branch */
  for (int32_t p = 0; p < n; p++) {
    int64_t acc_re = 0, acc_im = 0;
    for (int32_t r = 0; r < PLK_NUM_TAPS; r++) {
      int32_t re, im;
      history(p + r * n, &re, &im);
      acc_re += (int64_t)h[p + r * n] * re;
      acc_im += (int64_t)h[p + r * n] * im;
    }
    v_re[p] = plk_sat((acc_re + (1 << 14)) >> 15, 16);
    v_im[p] = plk_sat((acc_im + (1 << 14)) >> 15, 16);
  }

  /* Exchange halves on odd frames */
  for (int32_t q = 0; q < n; q++) {
    int32_t source = (q + (int32_t)(frame & 1) * half) % n;
    x_re[q] = v_re[source];
    x_im[q] = v_im[source];
  }

  /* Transform in radix 2, halving at each stage */
  for (int32_t s = 0; s < log2n; s++) {
    int32_t span = n >> (s + 1);
    for (int32_t a = 0; a < n; a++) {
      int32_t b = a + span;
      int32_t m, w_re, w_im, d_re, d_im;
      int64_t p_re, p_im;
      if ((a % (2 * span)) >= span) continue;
      m = ((a % (2 * span)) << s) * (PLK_MAX_NUM_CH / n);
      w_re = twiddle_re[m];
      w_im = twiddle_im[m];
      d_re = plk_sat((x_re[a] - x_re[b] + 1) >> 1, 16);
      d_im = plk_sat((x_im[a] - x_im[b] + 1) >> 1, 16);
      x_re[a] = (x_re[a] + x_re[b] + 1) >> 1;
      x_im[a] = (x_im[a] + x_im[b] + 1) >> 1;
      p_re = (int64_t)d_re * w_re - (int64_t)d_im * w_im;
      p_im = (int64_t)d_re * w_im + (int64_t)d_im * w_re;
      x_re[b] = plk_sat((p_re + (1 << 14)) >> 15, 16);
      x_im[b] = plk_sat((p_im + (1 << 14)) >> 15, 16);
    }
  }

  /* Unscramble to channel order */
  for (int32_t k = 0; k < n; k++) {
    int32_t rev = 0;
    for (int32_t bit = 0; bit < log2n; bit++)
      if (k & (1 << bit)) rev |= 1 << (log2n - 1 - bit);
    chz.out[k] = plk_pack_iq(x_re[rev], x_im[rev]);
  }
}

int32_t plk_chz_push(uint32_t sample) {
  chz.hist_re[chz.head] = (int16_t)plk_iq_re(sample);
  chz.hist_im[chz.head] = (int16_t)plk_iq_im(sample);
  chz.head = (chz.head + 1) % HISTORY;
  chz.fill++;
  if (chz.fill < plk_cfg.num_ch / 2) return 0;

  /* Complete a frame, switching banks first if a swap waits */
  chz.fill = 0;
  chz.frame++;
  if (chz.swap_request) {
    chz.swap_request = 0;
    chz.active ^= 1;
    chz.loaded = 1;
    chz.swap_count++;
  }
  compute_frame(chz.frame);
  return 1;
}
