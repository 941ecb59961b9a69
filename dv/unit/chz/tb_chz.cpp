// Channelizer unit test

#include <cmath>
#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vplk_chz.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#include "chz_ref.h"
#include "plk_model.h"

#ifndef TB_NUM_CH
#define TB_NUM_CH 32
#endif
#ifndef TB_ACQ_N
#define TB_ACQ_N 512
#endif

static const int NUM_CH = TB_NUM_CH;
static const int FRAME_INPUTS = NUM_CH / 2;
static const int COEF_NUM = 12 * NUM_CH;
static const uint32_t RING_DEPTH = (4 * TB_ACQ_N > 2048) ? 4 * TB_ACQ_N : 2048;
static const uint32_t HOLD_FRAMES = 11 * 512 + 2 * TB_ACQ_N;
static const int TOK_WORDS = 7;
static const int TOK_TYPE_LSB = 0;
static const int TOK_ID_LSB = 2;
static const int TOK_CH_LSB = 8;
static const int TOK_FRAME_LSB = 13;
static const int TOK_ARG_LSB = 45;
static const int TOK_W = 205;
static const uint32_t TOK_START = 1;
static const uint32_t TOK_DATA = 2;
static const uint32_t TOK_CLOSE = 3;
static const uint64_t MAX_CYCLES = 6000000;

struct Token {
  uint32_t w[TOK_WORDS];
};

static void tok_set(Token &tok, int lsb, int width, uint32_t value) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1u) tok.w[pos / 32] |= mask;
    else tok.w[pos / 32] &= ~mask;
  }
}

static uint32_t tok_get(const Token &tok, int lsb, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lsb + bit;
    value |= ((tok.w[pos / 32] >> (pos % 32)) & 1u) << bit;
  }
  return value;
}

static bool tok_equal(const Token &a, const Token &b) {
  for (int word = 0; word < TOK_WORDS; word++) {
    uint32_t mask = (word == TOK_WORDS - 1) ? ((1u << (TOK_W % 32)) - 1) : 0xffffffffu;
    if ((a.w[word] & mask) != (b.w[word] & mask)) return false;
  }
  return true;
}

enum SourceMode { SOURCE_OFF, SOURCE_RATED, SOURCE_FAST };

struct AcqRead {
  uint32_t ch;
  uint32_t frame;
  uint64_t grant;
  bool in_ring;
};

struct TokSent {
  Token tok;
  uint64_t accepted;
};

struct TagRead {
  uint32_t frame;
  uint64_t issued;
};

class Bench {
 public:
  Bench(VerilatedContext *context, uint64_t seed)
      : context_(context), dut_(new Vplk_chz(context)), rng_(seed), ref_(NUM_CH) {}

  ~Bench() { dut_->final(); }

  // Phase bookkeeping
  void phase_begin(const char *name) {
    phase_name_ = name;
    phase_errors_ = 0;
    phase_asserts_ = context_->errorCount();
    frames_checked_ = 0;
    max_latency_ = 0;
    occ_max_ = 0;
    printf("[%9llu] phase %s\n", (unsigned long long)cycle_, name);
    fflush(stdout);
  }

  bool phase_end() {
    int asserts = context_->errorCount() - phase_asserts_;
    bool pass = (phase_errors_ == 0) && (asserts == 0);
    printf("[%9llu] phase %s: %s (%d mismatches, %d assertion failures, %llu frames checked, "
           "tick at most %llu cycles after the last sample)\n",
           (unsigned long long)cycle_, phase_name_.c_str(), pass ? "passed" : "FAILED",
           phase_errors_, asserts, (unsigned long long)frames_checked_,
           (unsigned long long)max_latency_);
    if (occ_max_ > 0) report_occupancy();
    fflush(stdout);
    if (pass) passed_++;
    else failed_++;
    return pass;
  }

  int passed() const { return passed_; }
  int failed() const { return failed_; }

  // Reset with traffic still presented
  void reset(int cycles) {
    dut_->rst_n = 0;
    for (int count = 0; count < cycles; count++) {
      drive();
      dut_->clk = 0;
      dut_->eval();
      if (dut_->chz_smp_ready || dut_->chz_tok_ready || dut_->chz_acq_ring_gnt) {
        error("port open in reset (smp_ready %d tok_ready %d gnt %d)", dut_->chz_smp_ready,
              dut_->chz_tok_ready, dut_->chz_acq_ring_gnt);
      }
      if (dut_->chz_swap_pending || dut_->chz_frame_any || dut_->chz_frame_newest != 0xffffffffu ||
          dut_->chz_frame_tick || dut_->chz_swap_frame_valid || dut_->chz_ovr_frame_valid ||
          dut_->chz_tok_valid || dut_->chz_lost_valid || dut_->chz_acq_ring_rvalid ||
          dut_->chz_tag_rvalid) {
        error("status not cleared in reset");
      }
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
    }

    // Drop everything that was in flight
    ref_.reset();
    plk_chz_reset();
    model_frames_.clear();
    acq_queue_.clear();
    acq_inflight_.clear();
    acq_cur_valid_ = false;
    tok_sent_.clear();
    tok_cur_valid_ = false;
    tag_inflight_.clear();
    smp_valid_ = false;
    smp_gap_ = 0;
    smp_index_ = 0;
    ovr_count_ = 0;
    next_tick_ = 0;
    seen_any_ = false;
    coef_queue_.clear();
    coef_pos_ = 0;
    swap_at_.clear();
    last_accept_.clear();
    status_swap_valid_ = false;
    status_ovr_valid_ = false;
    status_swap_frame_ = 0;
    status_ovr_frame_ = 0;
    prev_swap_cnt_ = 0;
    prev_ovr_cnt_ = 0;
    for (int slot = 0; slot < 8; slot++) history_any_[slot] = false;

    // Request on every port in the first cycle out of reset
    AcqRead read{};
    read.ch = 1;
    acq_queue_.push_back(read);
    Token tok{};
    tok_set(tok, TOK_TYPE_LSB, 2, TOK_DATA);
    tok_cur_ = tok;
    tok_cur_valid_ = true;
    dut_->rst_n = 1;
  }

  // Power up, then give rst_n a falling edge so the asynchronous reset acts at once
  void start() {
    dut_->clk = 0;
    dut_->rst_n = 1;
    clear_inputs();
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    reset(6);
  }

  // Stimulus controls
  void set_source(SourceMode mode) { source_mode_ = mode; }

  // Replace the random input by a tone at the centre of one channel
  void set_tone(int channel, double amplitude) {
    tone_channel_ = channel;
    tone_amp_ = amplitude;
  }

  // The tone must stand out in its own channel over the last frames
  void check_tone(int frames) {
    std::vector<double> power(NUM_CH, 0.0);
    uint32_t last = (uint32_t)model_frames_.size();
    for (uint32_t frame = last - (uint32_t)frames; frame < last; frame++) {
      for (int ch = 0; ch < NUM_CH; ch++) {
        uint32_t value = expected(frame, (uint32_t)ch);
        double i_part = (int16_t)(value & 0xffff);
        double q_part = (int16_t)(value >> 16);
        power[ch] += i_part * i_part + q_part * q_part;
      }
    }
    int best = 0;
    for (int ch = 0; ch < NUM_CH; ch++)
      if (power[ch] > power[best]) best = ch;

    // Neighbours share the transition band, the rest must be well below
    double neighbour_db = -1000.0;
    double far_db = -1000.0;
    for (int ch = 0; ch < NUM_CH; ch++) {
      if (ch == best) continue;
      int distance = (ch - best + NUM_CH) % NUM_CH;
      double level = 10.0 * std::log10(power[ch] / power[best] + 1e-15);
      if (distance == 1 || distance == NUM_CH - 1) neighbour_db = std::max(neighbour_db, level);
      else far_db = std::max(far_db, level);
    }
    double gain_db = 10.0 * std::log10(power[best] / frames / (tone_amp_ * tone_amp_));
    printf("[%9llu]   tone at channel %d: strongest channel %d, gain %.1f dB, "
           "neighbours %.1f dB, other channels %.1f dB\n",
           (unsigned long long)cycle_, tone_channel_, best, gain_db, neighbour_db, far_db);
    if (best != tone_channel_ || neighbour_db > -6.0 || far_db > -25.0) {
      error("tone at channel %d: strongest channel %d, neighbours %.1f dB, others %.1f dB",
            tone_channel_, best, neighbour_db, far_db);
    }
  }

  void set_acq_random(int percent) { acq_random_ = percent; }
  void set_tokens(int percent) { tok_rate_ = percent; }
  void set_data_only(bool only) { tok_data_only_ = only; }
  void set_tags(int percent) { tag_rate_ = percent; }
  void queue_coef_set(const std::vector<int32_t> &set) { coef_queue_.push_back(set); }
  void swap_at(uint64_t sample) { swap_at_.push_back(sample); }
  void overrun_at(uint64_t sample) { overrun_at_[sample] = true; }
  uint32_t frames_done() const { return next_tick_; }
  uint64_t samples_since_reset() const { return smp_index_; }

  // Run until the given number of frames has been ticked since reset
  void run_frames(uint32_t target) {
    uint64_t last_progress = cycle_;
    uint32_t last_tick = next_tick_;
    while (next_tick_ < target) {
      step();
      if (next_tick_ != last_tick) {
        last_tick = next_tick_;
        last_progress = cycle_;
        if (next_tick_ % 500 == 0) {
          printf("[%9llu]   frame %u\n", (unsigned long long)cycle_, next_tick_);
          fflush(stdout);
        }
      }
      if (cycle_ - last_progress > 20000) {
        error("no frame tick for 20000 cycles (waiting for frame %u)", next_tick_);
        return;
      }
      if (cycle_ > MAX_CYCLES) {
        error("cycle watchdog at frame %u", next_tick_);
        return;
      }
    }
  }

  // Step until a swap is pending, then a few cycles more
  void run_until_pending(int extra) {
    for (int count = 0; count < 20000 && !dut_->chz_swap_pending; count++) step();
    if (!dut_->chz_swap_pending) error("swap request never became pending");
    drain(extra);
  }

  // Let in-flight reads drain
  void drain(int cycles) {
    for (int count = 0; count < cycles; count++) step();
  }

  void report_occupancy() {
    printf("[%9llu]   ring port: at most %d accesses in %d cycles (%d writes, %d acquisition, "
           "%d chain)\n",
           (unsigned long long)cycle_, occ_max_, OCC_WINDOW, occ_max_writes_, occ_max_acq_,
           occ_max_chain_);
  }

  void report_backpressure() {
    printf("input: %llu cycles with a sample held back\n", (unsigned long long)backpressure_);
  }

  std::vector<int32_t> coef_sinc(double cutoff, double beta) { return ref_.design(cutoff, beta); }

  std::vector<int32_t> coef_random() {
    std::vector<int32_t> set(COEF_NUM);
    for (auto &value : set) value = (int32_t)(rng_() & 0xffff) - 32768;
    return set;
  }

 private:
  VerilatedContext *context_;
  std::unique_ptr<Vplk_chz> dut_;
  std::mt19937_64 rng_;
  ChzRef ref_;
  std::vector<std::vector<uint32_t>> model_frames_;
  uint64_t model_mismatches_ = 0;
  uint64_t cycle_ = 0;
  std::string phase_name_;
  int phase_errors_ = 0;
  int phase_asserts_ = 0;
  int passed_ = 0;
  int failed_ = 0;
  uint64_t frames_checked_ = 0;

  // Input source
  SourceMode source_mode_ = SOURCE_OFF;
  bool smp_valid_ = false;
  uint32_t smp_data_ = 0;
  uint64_t smp_time_ = 0;
  uint32_t smp_ovr_ = 0;
  int smp_gap_ = 0;
  uint64_t smp_index_ = 0;
  uint32_t ovr_count_ = 0;
  std::map<uint64_t, bool> overrun_at_;
  std::map<uint32_t, uint64_t> last_accept_;
  int tone_channel_ = 0;
  double tone_amp_ = 0.0;
  uint64_t backpressure_ = 0;

  // Coefficients and swaps
  std::deque<std::vector<int32_t>> coef_queue_;
  size_t coef_pos_ = 0;
  bool coef_ready_ = false;
  std::deque<uint64_t> swap_at_;

  // Acquisition client
  std::deque<AcqRead> acq_queue_;
  std::deque<AcqRead> acq_inflight_;
  bool acq_cur_valid_ = false;
  AcqRead acq_cur_{};
  int acq_random_ = 0;

  // Token client
  std::deque<TokSent> tok_sent_;
  bool tok_cur_valid_ = false;
  Token tok_cur_{};
  int tok_rate_ = 0;
  bool tok_data_only_ = false;

  // Tag client
  std::deque<TagRead> tag_inflight_;
  int tag_rate_ = 0;

  // Frame status
  uint32_t next_tick_ = 0;
  bool seen_any_ = false;
  uint32_t history_newest_[8] = {};
  bool history_any_[8] = {};
  bool status_swap_valid_ = false;
  bool status_ovr_valid_ = false;
  uint32_t status_swap_frame_ = 0;
  uint32_t status_ovr_frame_ = 0;
  uint32_t prev_swap_cnt_ = 0;
  uint32_t prev_ovr_cnt_ = 0;
  uint64_t max_latency_ = 0;

  // Ring port use in windows of one rated frame period
  static const int OCC_WINDOW = 520;
  int occ_writes_ = 0;
  int occ_acq_ = 0;
  int occ_chain_ = 0;
  int occ_max_ = 0;
  int occ_max_writes_ = 0;
  int occ_max_acq_ = 0;
  int occ_max_chain_ = 0;

  void error(const char *format, ...) __attribute__((format(printf, 2, 3))) {
    va_list args;
    va_start(args, format);
    printf("[%9llu] ERROR: ", (unsigned long long)cycle_);
    vprintf(format, args);
    printf("\n");
    va_end(args);
    phase_errors_++;
    if (phase_errors_ > 20) {
      printf("too many errors, stopping\n");
      printf("%d passed, %d failed\n", passed_, failed_ + 1);
      exit(1);
    }
  }

  // Keep the model's frame and compare it with the test's own reference
  void model_frame() {
    uint32_t index = (uint32_t)model_frames_.size();
    std::vector<uint32_t> out(NUM_CH);
    for (int ch = 0; ch < NUM_CH; ch++) out[ch] = plk_chz_out(ch);
    if (plk_chz_frame() != index) error("model frame %u, expected %u", plk_chz_frame(), index);
    const ChzFrame &own = ref_.frame(index);
    if ((uint32_t)plk_chz_swap_count() != own.swap_cnt)
      error("model swap count %d, own reference %u at frame %u", plk_chz_swap_count(),
            own.swap_cnt, index);
    for (int ch = 0; ch < NUM_CH; ch++) {
      if (out[ch] != own.ch[ch] && model_mismatches_++ < 10) {
        error("model and own reference differ at frame %u ch %d: %08x %08x", index, ch, out[ch],
              own.ch[ch]);
      }
    }
    model_frames_.push_back(out);
  }

  uint32_t expected(uint32_t frame, uint32_t ch) const { return model_frames_.at(frame).at(ch); }

  uint32_t tone_sample() {
    int offset = (tone_channel_ < NUM_CH / 2) ? tone_channel_ : tone_channel_ - NUM_CH;
    double turns = (double)offset * (double)smp_index_ / NUM_CH;
    double angle = 2.0 * M_PI * (turns - std::floor(turns));
    int32_t i_part = (int32_t)std::lround(tone_amp_ * std::cos(angle));
    int32_t q_part = (int32_t)std::lround(tone_amp_ * std::sin(angle));
    return ((uint32_t)(q_part & 0xffff) << 16) | (uint32_t)(i_part & 0xffff);
  }

  uint32_t random_sample() {
    uint32_t pick = rng_() % 100;
    int32_t i_part;
    int32_t q_part;
    if (pick < 75) {
      i_part = (int32_t)(rng_() % 16384) - 8192;
      q_part = (int32_t)(rng_() % 16384) - 8192;
    } else if (pick < 95) {
      i_part = (int32_t)(rng_() & 0xffff) - 32768;
      q_part = (int32_t)(rng_() & 0xffff) - 32768;
    } else {
      i_part = (rng_() & 1) ? 32767 : -32768;
      q_part = (rng_() & 1) ? 32767 : -32768;
    }
    return ((uint32_t)(q_part & 0xffff) << 16) | (uint32_t)(i_part & 0xffff);
  }

  int next_gap() {
    if (source_mode_ == SOURCE_FAST) return 0;
    int period = (NUM_CH == 32) ? 32 : 64;
    return period - 6 + (int)(rng_() % 12);
  }

  void clear_inputs() {
    dut_->in_smp_valid = 0;
    dut_->in_smp_data = 0;
    dut_->in_smp_time = 0;
    dut_->in_smp_ovr_cnt = 0;
    dut_->reg_coef_wr_valid = 0;
    dut_->reg_coef_wr_addr = 0;
    dut_->reg_coef_wr_data = 0;
    dut_->reg_swap_req = 0;
    dut_->acq_ring_req = 0;
    dut_->acq_ring_ch = 0;
    dut_->acq_ring_frame = 0;
    dut_->ctx_tok_valid = 0;
    for (int word = 0; word < TOK_WORDS; word++) dut_->ctx_tok[word] = 0;
    dut_->ctx_tag_rd_valid = 0;
    dut_->ctx_tag_rd_frame = 0;
  }

  bool in_ring(uint32_t newest, bool any, uint32_t frame) {
    return any && frame <= newest && (uint32_t)(newest - frame) <= RING_DEPTH - 2;
  }

  uint32_t pick_frame(uint32_t newest) {
    uint32_t pick = rng_() % 100;
    if (pick < 70) return newest - (uint32_t)(rng_() % (RING_DEPTH - 1));
    if (pick < 78) return newest + 1;
    if (pick < 86) return newest - (RING_DEPTH - 1);
    if (pick < 92) return newest - (RING_DEPTH - 2);
    if (pick < 96) return newest;
    return (uint32_t)rng_();
  }

  // Present this cycle's requests
  void drive() {
    clear_inputs();
    uint32_t newest = dut_->chz_frame_newest;

    // Input sample
    if (!smp_valid_ && source_mode_ != SOURCE_OFF) {
      if (smp_gap_ > 0) {
        smp_gap_--;
      } else {
        smp_valid_ = true;
        smp_data_ = (tone_amp_ > 0) ? tone_sample() : random_sample();
        if (overrun_at_.count(smp_index_)) {
          smp_data_ = 0;
          ovr_count_ = (ovr_count_ + 1) & 0xff;
        }
        smp_ovr_ = ovr_count_;
        smp_time_ = 0x5a5a000000000000ull + cycle_ * 3 + (rng_() & 1);
      }
    }
    dut_->in_smp_valid = smp_valid_;
    dut_->in_smp_data = smp_data_;
    dut_->in_smp_time = smp_time_;
    dut_->in_smp_ovr_cnt = smp_ovr_;

    // Coefficient writes while no swap is pending
    coef_ready_ = false;
    if (!coef_queue_.empty()) {
      if (coef_pos_ >= (size_t)COEF_NUM) {
        coef_ready_ = true;
      } else if (!dut_->chz_swap_pending && (rng_() % 4) != 0) {
        dut_->reg_coef_wr_valid = 1;
        dut_->reg_coef_wr_addr = (uint32_t)coef_pos_;
        dut_->reg_coef_wr_data = (uint32_t)coef_queue_.front()[coef_pos_] & 0xffff;
        ref_.coef_write((int)coef_pos_, coef_queue_.front()[coef_pos_]);
        if (plk_chz_coef_write((int32_t)coef_pos_, coef_queue_.front()[coef_pos_]) < 0)
          error("model: %s", plk_model_error());
        coef_pos_++;
      } else if (!dut_->chz_swap_pending && (rng_() % 16) == 0) {
        uint32_t addr = COEF_NUM + (uint32_t)(rng_() % (4096 - COEF_NUM));
        dut_->reg_coef_wr_valid = 1;
        dut_->reg_coef_wr_addr = addr;
        dut_->reg_coef_wr_data = (uint32_t)rng_() & 0xffff;
        ref_.coef_write((int)addr, 0);
      }
    }

    // Acquisition reads
    if (!acq_cur_valid_) {
      if (acq_queue_.empty() && acq_random_ > 0 && (int)(rng_() % 100) < acq_random_) {
        AcqRead read{};
        read.ch = (uint32_t)(rng_() % NUM_CH);
        read.frame = pick_frame(newest);
        acq_queue_.push_back(read);
      }
      if (!acq_queue_.empty()) {
        acq_cur_ = acq_queue_.front();
        acq_queue_.pop_front();
        acq_cur_valid_ = true;
      }
    }
    dut_->acq_ring_req = acq_cur_valid_;
    dut_->acq_ring_ch = acq_cur_.ch;
    dut_->acq_ring_frame = acq_cur_.frame;

    // Tokens
    if (!tok_cur_valid_ && tok_rate_ > 0 && (int)(rng_() % 100) < tok_rate_) {
      Token tok{};
      for (int word = 0; word < TOK_WORDS; word++) tok.w[word] = (uint32_t)rng_();
      uint32_t pick = rng_() % 10;
      uint32_t type = (pick < 7 || tok_data_only_) ? TOK_DATA : (pick < 9) ? TOK_START : TOK_CLOSE;
      tok_set(tok, TOK_TYPE_LSB, 2, type);
      tok_set(tok, TOK_CH_LSB, 5, (uint32_t)(rng_() % NUM_CH));
      tok_set(tok, TOK_FRAME_LSB, 32, pick_frame(newest));
      tok_cur_ = tok;
      tok_cur_valid_ = true;
    }
    dut_->ctx_tok_valid = tok_cur_valid_;
    for (int word = 0; word < TOK_WORDS; word++) dut_->ctx_tok[word] = tok_cur_.w[word];

    // Tag reads of written frames
    if (seen_any_ && tag_rate_ > 0 && (int)(rng_() % 100) < tag_rate_) {
      uint32_t back = (uint32_t)(rng_() % (RING_DEPTH - 1));
      if (back > newest) back = newest;
      dut_->ctx_tag_rd_valid = 1;
      dut_->ctx_tag_rd_frame = newest - back;
    }
  }

  // Check this cycle's outputs, before the clock edge
  void observe() {
    uint32_t newest = dut_->chz_frame_newest;
    bool any = dut_->chz_frame_any;
    history_newest_[cycle_ % 8] = newest;
    history_any_[cycle_ % 8] = any;

    if (!any && newest != 0xffffffffu) error("newest %08x before the first frame", newest);

    // Frame tick
    if (dut_->chz_frame_tick) check_tick(newest);

    // Acquisition data
    if (dut_->chz_acq_ring_rvalid) {
      if (acq_inflight_.empty()) {
        error("acquisition data without a grant");
      } else {
        AcqRead read = acq_inflight_.front();
        acq_inflight_.pop_front();
        if (cycle_ != read.grant + 2) error("acquisition data %llu cycles after grant",
                                            (unsigned long long)(cycle_ - read.grant));
        bool lost = dut_->chz_acq_ring_lost;
        uint32_t expect = read.in_ring ? expected(read.frame, read.ch) : 0;
        if (lost != !read.in_ring || dut_->chz_acq_ring_rdata != expect) {
          error("acquisition read frame %u ch %u: expected lost %d data %08x, seen lost %d data %08x",
                read.frame, read.ch, !read.in_ring, expect, lost, dut_->chz_acq_ring_rdata);
        }
      }
    } else if (dut_->chz_acq_ring_lost) {
      error("lost flag without data valid");
    }

    // Tag data
    if (!tag_inflight_.empty() && tag_inflight_.front().issued + 2 == cycle_) {
      TagRead read = tag_inflight_.front();
      tag_inflight_.pop_front();
      if (!dut_->chz_tag_rvalid) {
        error("tag read of frame %u returned no data", read.frame);
      } else {
        const ChzFrame &frame = ref_.frame(read.frame);
        if (dut_->chz_tag_ts != frame.ts || dut_->chz_tag_swap_cnt != frame.swap_cnt ||
            dut_->chz_tag_ovr_cnt != frame.ovr_cnt) {
          error("tag of frame %u: expected %016llx/%u/%u, seen %016llx/%u/%u", read.frame,
                (unsigned long long)frame.ts, frame.swap_cnt, frame.ovr_cnt,
                (unsigned long long)dut_->chz_tag_ts, dut_->chz_tag_swap_cnt,
                dut_->chz_tag_ovr_cnt);
        }
      }
    } else if (dut_->chz_tag_rvalid) {
      error("tag data without a read");
    }

    // Token output
    if (dut_->chz_tok_valid || dut_->chz_lost_valid) check_token();
  }

  void check_token() {
    if (tok_sent_.empty()) {
      error("token output without a token");
      return;
    }
    TokSent sent = tok_sent_.front();
    tok_sent_.pop_front();
    uint64_t slot = cycle_ - 2;
    if (slot < sent.accepted + 1 || slot > sent.accepted + 4) {
      error("token left %llu cycles after acceptance", (unsigned long long)(cycle_ - sent.accepted));
    }
    uint32_t type = tok_get(sent.tok, TOK_TYPE_LSB, 2);
    uint32_t frame = tok_get(sent.tok, TOK_FRAME_LSB, 32);
    uint32_t ch = tok_get(sent.tok, TOK_CH_LSB, 5) % NUM_CH;
    bool present = in_ring(history_newest_[slot % 8], history_any_[slot % 8], frame);
    Token expect = sent.tok;
    bool expect_lost = false;
    if (type == TOK_DATA) {
      if (present) tok_set(expect, TOK_ARG_LSB, 32, expected(frame, ch));
      else expect_lost = true;
    }
    if (expect_lost) {
      uint32_t id = tok_get(sent.tok, TOK_ID_LSB, 6);
      if (!dut_->chz_lost_valid || dut_->chz_lost_id != id || dut_->chz_lost_frame != frame) {
        error("token id %u frame %u: expected lost report, seen tok %d lost %d id %u frame %u", id,
              frame, dut_->chz_tok_valid, dut_->chz_lost_valid, dut_->chz_lost_id,
              dut_->chz_lost_frame);
      }
      return;
    }
    Token seen{};
    for (int word = 0; word < TOK_WORDS; word++) seen.w[word] = dut_->chz_tok[word];
    if (!dut_->chz_tok_valid || !tok_equal(seen, expect)) {
      error("token type %u frame %u ch %u: expected sample %08x, seen valid %d lost %d sample %08x",
            type, frame, ch, tok_get(expect, TOK_ARG_LSB, 32), dut_->chz_tok_valid,
            dut_->chz_lost_valid, tok_get(seen, TOK_ARG_LSB, 32));
    }
  }

  void check_tick(uint32_t newest) {
    if (newest != next_tick_) {
      error("tick for frame %u, expected frame %u", newest, next_tick_);
      next_tick_ = newest;
    }
    if (!ref_.has_frame(newest)) {
      error("tick for frame %u before its last sample", newest);
      next_tick_++;
      return;
    }
    const ChzFrame &frame = ref_.frame(newest);
    seen_any_ = true;

    // Latest swap and overrun frames with ageing
    if (frame.swap_cnt != prev_swap_cnt_) {
      status_swap_frame_ = newest;
      status_swap_valid_ = true;
    } else if (status_swap_valid_ && newest - status_swap_frame_ >= HOLD_FRAMES) {
      status_swap_valid_ = false;
    }
    if (frame.ovr_cnt != prev_ovr_cnt_) {
      status_ovr_frame_ = newest;
      status_ovr_valid_ = true;
    } else if (status_ovr_valid_ && newest - status_ovr_frame_ >= HOLD_FRAMES) {
      status_ovr_valid_ = false;
    }
    prev_swap_cnt_ = frame.swap_cnt;
    prev_ovr_cnt_ = frame.ovr_cnt;

    if (dut_->chz_swap_cnt != frame.swap_cnt || dut_->chz_ovr_cnt != frame.ovr_cnt) {
      error("frame %u counts: expected swap %u overrun %u, seen %u %u", newest, frame.swap_cnt,
            frame.ovr_cnt, dut_->chz_swap_cnt, dut_->chz_ovr_cnt);
    }
    if (dut_->chz_swap_frame_valid != status_swap_valid_ ||
        (status_swap_valid_ && dut_->chz_swap_frame != status_swap_frame_)) {
      error("frame %u swap frame: expected %d/%u, seen %d/%u", newest, status_swap_valid_,
            status_swap_frame_, dut_->chz_swap_frame_valid, dut_->chz_swap_frame);
    }
    if (dut_->chz_ovr_frame_valid != status_ovr_valid_ ||
        (status_ovr_valid_ && dut_->chz_ovr_frame != status_ovr_frame_)) {
      error("frame %u overrun frame: expected %d/%u, seen %d/%u", newest, status_ovr_valid_,
            status_ovr_frame_, dut_->chz_ovr_frame_valid, dut_->chz_ovr_frame);
    }

    // Latency from the frame's last sample
    if (last_accept_.count(newest)) {
      uint64_t latency = cycle_ - last_accept_[newest];
      if (latency > max_latency_) max_latency_ = latency;
      last_accept_.erase(newest);
    }

    occ_writes_ += NUM_CH;

    // Read the whole frame back through the acquisition port
    std::vector<uint32_t> order(NUM_CH);
    for (int ch = 0; ch < NUM_CH; ch++) order[ch] = (uint32_t)ch;
    std::shuffle(order.begin(), order.end(), rng_);
    for (int ch = 0; ch < NUM_CH; ch++) {
      AcqRead read{};
      read.ch = order[ch];
      read.frame = newest;
      acq_queue_.push_front(read);
    }
    frames_checked_++;
    next_tick_++;
  }

  // Act on handshakes seen in this cycle
  void handshake() {
    uint32_t newest = dut_->chz_frame_newest;
    bool any = dut_->chz_frame_any;

    if (smp_valid_ && dut_->chz_smp_ready) {
      bool last = ((smp_index_ + 1) % FRAME_INPUTS) == 0;
      ref_.push(smp_data_, smp_time_, smp_ovr_);
      if (plk_chz_push(smp_data_) == 1) model_frame();
      if (last) last_accept_[(uint32_t)(smp_index_ / FRAME_INPUTS)] = cycle_;

      // Swap requested together with this sample
      if (!swap_at_.empty() && smp_index_ >= swap_at_.front() && coef_ready_ &&
          !dut_->chz_swap_pending) {
        dut_->reg_swap_req = 1;
        ref_.swap();
        if (plk_chz_swap() < 0) error("model: %s", plk_model_error());
        printf("[%9llu]   swap with sample %llu, first frame %llu\n", (unsigned long long)cycle_,
               (unsigned long long)smp_index_,
               (unsigned long long)((smp_index_ + 1) / FRAME_INPUTS));
        swap_at_.pop_front();
        coef_queue_.pop_front();
        coef_pos_ = 0;
      }
      smp_index_++;
      smp_valid_ = false;
      smp_gap_ = next_gap();
    } else if (smp_valid_) {
      backpressure_++;
    }

    if (acq_cur_valid_ && dut_->chz_acq_ring_gnt) {
      acq_cur_.grant = cycle_;
      acq_cur_.in_ring = in_ring(newest, any, acq_cur_.frame);
      acq_inflight_.push_back(acq_cur_);
      acq_cur_valid_ = false;
      occ_acq_++;
    } else if (dut_->chz_acq_ring_gnt) {
      error("grant without a request");
    }

    if (tok_cur_valid_ && dut_->chz_tok_ready) {
      tok_sent_.push_back({tok_cur_, cycle_});
      tok_cur_valid_ = false;
      if (tok_get(tok_cur_, TOK_TYPE_LSB, 2) == TOK_DATA) occ_chain_++;
    }

    if (dut_->ctx_tag_rd_valid) tag_inflight_.push_back({dut_->ctx_tag_rd_frame, cycle_});
  }

  void account_window() {
    if (cycle_ % OCC_WINDOW != 0) return;
    int used = occ_writes_ + occ_acq_ + occ_chain_;
    if (used > occ_max_) {
      occ_max_ = used;
      occ_max_writes_ = occ_writes_;
      occ_max_acq_ = occ_acq_;
      occ_max_chain_ = occ_chain_;
    }
    occ_writes_ = 0;
    occ_acq_ = 0;
    occ_chain_ = 0;
  }

  void step() {
    account_window();
    drive();
    dut_->clk = 0;
    dut_->eval();
    observe();
    handshake();
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    cycle_++;
  }
};

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->errorLimit(1000000);

  uint64_t seed = 1;
  for (int arg = 1; arg < argc; arg++) {
    std::string text = argv[arg];
    if (text.rfind("+seed=", 0) == 0) seed = std::stoull(text.substr(6));
  }
  printf("chz unit test: NUM_CH %d, ring depth %u, seed %llu\n", NUM_CH, RING_DEPTH,
         (unsigned long long)seed);

  if (plk_model_config(NUM_CH, 64, TB_ACQ_N, 512, 2048) < 0) {
    printf("model: %s\n", plk_model_error());
    printf("0 passed, 1 failed\n");
    return 1;
  }

  Bench bench(context.get(), seed);
  bench.phase_begin("power-up reset");
  bench.start();
  bench.phase_end();
  const uint64_t frame_len = FRAME_INPUTS;

  // Zero frames, first swap mid-frame, overruns, rated input
  bench.phase_begin("first swap at rated input");
  bench.set_source(SOURCE_RATED);
  bench.set_tags(20);
  bench.set_tokens(15);
  bench.set_acq_random(10);
  bench.queue_coef_set(bench.coef_sinc(320e3, 5.65));
  bench.swap_at(20 * frame_len + 5);
  bench.overrun_at(23 * frame_len + 3);
  bench.overrun_at(23 * frame_len + 9);
  bench.overrun_at(31 * frame_len);
  bench.run_frames(34);
  bench.phase_end();

  // Swaps on the last and the first sample of a frame
  bench.phase_begin("swaps at frame edges");
  bench.queue_coef_set(bench.coef_random());
  bench.swap_at(40 * frame_len - 1);
  bench.queue_coef_set(bench.coef_sinc(300e3, 7.0));
  bench.swap_at(48 * frame_len);
  bench.overrun_at(48 * frame_len - 1);
  bench.run_frames(60);
  bench.phase_end();

  // Tones at channel centres above and below the band centre
  bench.phase_begin("tones land in their channels");
  bench.set_tone(5, 8000.0);
  bench.run_frames(bench.frames_done() + 70);
  bench.check_tone(40);
  bench.set_tone(NUM_CH - 6, 8000.0);
  bench.run_frames(bench.frames_done() + 70);
  bench.check_tone(40);
  bench.set_tone(0, 0.0);
  bench.phase_end();

  // Every acquisition and chain slot busy at the rated input rate
  bench.phase_begin("full ring port load at rated input");
  bench.set_tokens(100);
  bench.set_data_only(true);
  bench.set_acq_random(100);
  bench.set_tags(50);
  bench.run_frames(bench.frames_done() + 40);
  bench.phase_end();

  // Input faster than rated, every port busy
  bench.phase_begin("full ring port load with backpressure");
  bench.set_source(SOURCE_FAST);
  bench.set_tokens(100);
  bench.set_data_only(true);
  bench.set_acq_random(100);
  bench.set_tags(50);
  bench.queue_coef_set(bench.coef_random());
  bench.swap_at(250 * frame_len + 7);
  bench.queue_coef_set(bench.coef_sinc(320e3, 5.65));
  bench.swap_at(256 * frame_len + 2);
  bench.overrun_at(260 * frame_len + 1);
  bench.run_frames(580);
  bench.phase_end();

  // Ring wrap and lost reads at both ends of the window
  bench.phase_begin("ring wrap and lost reads");
  bench.set_data_only(false);
  bench.set_tokens(40);
  bench.set_acq_random(60);
  bench.run_frames(RING_DEPTH + 300);
  bench.phase_end();

  // Swap and overrun stamps age out
  bench.phase_begin("swap and overrun frames age out");
  bench.set_tokens(5);
  bench.set_acq_random(2);
  bench.set_tags(5);
  bench.run_frames(260 + HOLD_FRAMES + 20);
  bench.phase_end();

  // Reset under traffic with a swap pending, then requests in the first cycle out of reset
  bench.phase_begin("reset under traffic");
  bench.set_source(SOURCE_RATED);
  bench.set_tokens(30);
  bench.set_acq_random(30);
  bench.set_tags(20);
  bench.queue_coef_set(bench.coef_random());
  bench.swap_at(bench.samples_since_reset() + 3);
  bench.run_until_pending(5);
  bench.reset(3);
  bench.queue_coef_set(bench.coef_sinc(320e3, 5.65));
  bench.swap_at(26 * frame_len + 11);
  bench.overrun_at(27 * frame_len + 4);
  bench.run_frames(40);
  bench.drain(200);
  bench.phase_end();

  bench.report_backpressure();

  // Keep line and toggle coverage when built for it
#if VM_COVERAGE
  context->coveragep()->write("coverage.dat");
#endif

  printf("%d passed, %d failed\n", bench.passed(), bench.failed());
  return bench.failed() == 0 ? 0 : 1;
}
