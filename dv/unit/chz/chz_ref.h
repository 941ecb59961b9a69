// Channelizer reference for the unit test

#ifndef CHZ_REF_H
#define CHZ_REF_H

#include <cmath>
#include <cstdint>
#include <vector>

struct ChzFrame {
  std::vector<uint32_t> ch;
  uint64_t ts;
  uint32_t swap_cnt;
  uint32_t ovr_cnt;
};

class ChzRef {
 public:
  explicit ChzRef(int num_ch)
      : num_ch_(num_ch), inputs_(num_ch / 2), taps_(12 * num_ch), stages_(0) {
    while ((1 << stages_) < num_ch_) stages_++;
    for (int bank = 0; bank < 2; bank++) coef_[bank].assign(taps_, 0);

    // Twiddles exp(+j 2 pi m / N), rounded and limited to 32767
    for (int m = 0; m < num_ch_ / 2; m++) {
      double angle = 2.0 * M_PI * m / num_ch_;
      tw_i_.push_back(clip_one(std::lround(32768.0 * std::cos(angle))));
      tw_q_.push_back(clip_one(std::lround(32768.0 * std::sin(angle))));
    }
    reset();
  }

  void reset() {
    history_.clear();
    frames_.clear();
    active_ = 0;
    loaded_ = false;
    swap_pending_ = false;
    swap_total_ = 0;
  }

  void coef_write(int index, int32_t value) {
    if (index < 0 || index >= taps_) return;
    coef_[1 - active_][index] = (int16_t)value;
  }

  // A request applies to the next frame whose last sample comes later
  void swap() { swap_pending_ = true; }

  void push(uint32_t sample, uint64_t time, uint32_t ovr) {
    history_.push_back(sample);
    if (history_.size() % inputs_ != 0) return;
    if (swap_pending_) {
      active_ = 1 - active_;
      loaded_ = true;
      swap_pending_ = false;
      swap_total_ = (swap_total_ + 1) & 0xff;
    }
    ChzFrame frame;
    frame.ts = time;
    frame.swap_cnt = swap_total_;
    frame.ovr_cnt = ovr & 0xff;
    frame.ch = loaded_ ? compute((uint32_t)frames_.size()) : std::vector<uint32_t>(num_ch_, 0);
    frames_.push_back(frame);
  }

  bool has_frame(uint32_t index) const { return index < frames_.size(); }
  const ChzFrame &frame(uint32_t index) const { return frames_.at(index); }
  uint32_t sample(uint32_t index, int ch) const { return frames_.at(index).ch.at(ch); }

  // Kaiser-windowed sinc, each branch summing to about 16384
  std::vector<int32_t> design(double cutoff_hz, double beta) const {
    int length = taps_;
    double rate = num_ch_ * 320e3;
    double centre = (length - 1) / 2.0;
    std::vector<double> proto(length);
    double sum = 0.0;
    for (int n = 0; n < length; n++) {
      double t = n - centre;
      double x = 2.0 * cutoff_hz / rate;
      double sinc = (t == 0.0) ? x : std::sin(M_PI * x * t) / (M_PI * t);
      double r = 2.0 * t / (length - 1);
      proto[n] = sinc * bessel_i0(beta * std::sqrt(1.0 - r * r)) / bessel_i0(beta);
      sum += proto[n];
    }
    std::vector<int32_t> set(length);
    for (int n = 0; n < length; n++) {
      long value = std::lround(proto[n] / sum * num_ch_ * 16384.0);
      set[n] = (int32_t)(value > 32767 ? 32767 : value < -32768 ? -32768 : value);
    }
    return set;
  }

 private:
  int num_ch_;
  int inputs_;
  int taps_;
  int stages_;
  std::vector<int16_t> coef_[2];
  std::vector<int32_t> tw_i_;
  std::vector<int32_t> tw_q_;
  std::vector<uint32_t> history_;
  std::vector<ChzFrame> frames_;
  int active_;
  bool loaded_;
  bool swap_pending_;
  uint32_t swap_total_;

  static int32_t clip_one(long value) { return (int32_t)(value > 32767 ? 32767 : value); }

  static double bessel_i0(double x) {
    double term = 1.0;
    double sum = 1.0;
    for (int k = 1; k < 50; k++) {
      term *= (x / (2.0 * k)) * (x / (2.0 * k));
      sum += term;
    }
    return sum;
  }

  // Floor division by 2^shift
  static int64_t shift_down(int64_t value, int shift) {
    int64_t div = (int64_t)1 << shift;
    int64_t quot = value / div;
    if ((value % div) != 0 && value < 0) quot -= 1;
    return quot;
  }

  static int32_t sat16(int64_t value) {
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return (int32_t)value;
  }

  static int32_t rail_i(uint32_t sample) { return (int16_t)(sample & 0xffff); }
  static int32_t rail_q(uint32_t sample) { return (int16_t)(sample >> 16); }

  int32_t input_i(int64_t n) const { return n < 0 ? 0 : rail_i(history_[n]); }
  int32_t input_q(int64_t n) const { return n < 0 ? 0 : rail_q(history_[n]); }

  std::vector<uint32_t> compute(uint32_t f) const {
    int n = num_ch_;
    int64_t newest = (int64_t)f * inputs_ + inputs_ - 1;
    const std::vector<int16_t> &h = coef_[active_];

    // Branch MACs
    std::vector<int32_t> v_i(n);
    std::vector<int32_t> v_q(n);
    for (int p = 0; p < n; p++) {
      int64_t acc_i = 0;
      int64_t acc_q = 0;
      for (int r = 0; r < 12; r++) {
        int64_t index = newest - p - (int64_t)r * n;
        acc_i += (int64_t)h[p + r * n] * input_i(index);
        acc_q += (int64_t)h[p + r * n] * input_q(index);
      }
      v_i[p] = sat16(shift_down(acc_i + 16384, 15));
      v_q[p] = sat16(shift_down(acc_q + 16384, 15));
    }

    // Odd frames exchange the two halves
    std::vector<int32_t> x_i(n);
    std::vector<int32_t> x_q(n);
    int rotate = (f & 1) ? inputs_ : 0;
    for (int q = 0; q < n; q++) {
      x_i[q] = v_i[(q + rotate) % n];
      x_q[q] = v_q[(q + rotate) % n];
    }

    // Radix-2 decimation in frequency, halving each stage
    for (int s = 0; s < stages_; s++) {
      int span = n >> (s + 1);
      for (int a = 0; a < n; a++) {
        if ((a % (2 * span)) >= span) continue;
        int b = a + span;
        int m = (a % (2 * span)) << s;
        int64_t sum_i = shift_down((int64_t)x_i[a] + x_i[b] + 1, 1);
        int64_t sum_q = shift_down((int64_t)x_q[a] + x_q[b] + 1, 1);
        int64_t d_i = sat16(shift_down((int64_t)x_i[a] - x_i[b] + 1, 1));
        int64_t d_q = sat16(shift_down((int64_t)x_q[a] - x_q[b] + 1, 1));
        int64_t re = d_i * tw_i_[m] - d_q * tw_q_[m];
        int64_t im = d_i * tw_q_[m] + d_q * tw_i_[m];
        x_i[a] = (int32_t)sum_i;
        x_q[a] = (int32_t)sum_q;
        x_i[b] = sat16(shift_down(re + 16384, 15));
        x_q[b] = sat16(shift_down(im + 16384, 15));
      }
    }

    // Channel k sits at the bit-reversed position
    std::vector<uint32_t> out(n);
    for (int k = 0; k < n; k++) {
      int rev = 0;
      for (int bit = 0; bit < stages_; bit++)
        if ((k >> bit) & 1) rev |= 1 << (stages_ - 1 - bit);
      out[k] = ((uint32_t)(x_q[rev] & 0xffff) << 16) | (uint32_t)(x_i[rev] & 0xffff);
    }
    return out;
  }
};

#endif
