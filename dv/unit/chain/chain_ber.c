/* Demodulation BER of the rot-to-llr chain */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "plk_model.h"

#define FS 640000.0
#define RATE_CODE shape.rate_code
#define SPS (4 << shape.rate_code)
#define PILOT_LEN shape.pilot_len
#define SPACING shape.spacing
#define PAYLOAD shape.payload
#define SEGMENTS ((PAYLOAD + SPACING - 1) / SPACING)
#define MAX_PAYLOAD 2048
#define MAX_SEGMENTS 64
#define LEAD 16
#define SPAN 8
#define TABLE_STEPS 1024
#define MAX_SYM (32 + 16 * (1 + MAX_SEGMENTS) + MAX_PAYLOAD + 64)
#define MAX_SLOTS 64
#define NUM_CTX 64
#define TOKEN_GAP 4
#define CTX_REVISIT 32
#define LAMBDA 16
#define QUEUE_SIZE 4096
#define STROBE_RING 8
#define END_TRUNC_SYNC 1
#define END_TRUNC_LOCK 2
#define RATE_UNIT_HZ_S (FS * FS / 4294967296.0 / 65536.0)
#define RATE_RANGE_HZ_S 1000.0

/* Burst format of the run, and how its bursts stop */
static struct {
  int rate_code, pilot_len, spacing, payload;
  int stop;
  int lock_bound;
  int check_rate;
} shape = {3, 16, 256, 2048, 0, 0, 0};

/* Choose the burst format before setup; the default is the BER target's */
void chain_ber_shape(int rate_code, int pilot_len, int spacing, int payload, int stop, int lock_bound,
                     int check_rate) {
  shape.rate_code = rate_code & 3;
  shape.pilot_len = pilot_len == 8 ? 8 : 16;
  shape.spacing = spacing < 32 ? 32 : spacing > 512 ? 512 : spacing;
  shape.payload = payload < 1 ? 1 : payload > MAX_PAYLOAD ? MAX_PAYLOAD : payload;
  shape.stop = stop;
  shape.lock_bound = lock_bound;
  shape.check_rate = check_rate;
}

/* Burst on air and its progress through the chain */
struct burst {
  long number;
  uint64_t rng;
  int rolloff, interp, id;
  uint32_t sync, f0, acq_word;
  int tfrac;
  double toff, freq, rate, theta, drift, amp, sigma;
  int nsym, max_frames;
  int symbol[MAX_SYM + LEAD];
  int bit[MAX_PAYLOAD];
  int stop_index, stop_block;

  int next;
  long last_issue;
  int started, ended, closed, out_closed;
  uint32_t end_frame;
  int end_code;
  int llrs;
  long errors;
  int segment_errors[MAX_SEGMENTS];
  int blocks;
  uint32_t block_frame[MAX_SEGMENTS + 2];
};

struct token_queue {
  uint32_t (*items)[PLK_TOK_WORDS];
  int head, count, size;
};

static double pulse_table[2][2 * SPAN * TABLE_STEPS + 2];
static struct burst slot_burst[MAX_SLOTS];
static struct burst *burst_of_id[NUM_CTX];
static int free_ids[NUM_CTX], free_head, free_count;

static struct {
  int rtl;
  uint64_t seed;
  double ebn0_db, esn0;
  long bursts, started, finished;
  int slots;
  long last_global;
  int rr;
  int verbose;
  long bits, errors, complete, mismatches, reported;
  long blocks_checked, grid_failures;
  double grid_worst;
  long upd_seen, end_seen;
  long burst_error_limit;
  long max_burst_errors, worst_burst_errors;
  long lock_ends, sync_ends, other_ends;
  long stops, stops_in_bound, worst_lag;
  double lag_sum;
  long rates;
  double rate_err_sq, rate_err_max, rate_min, rate_max;
} run;

static struct token_queue expected_stage[4];
static struct token_queue expected_ctx[2][NUM_CTX];
static uint32_t strobe_frame[NUM_CTX][STROBE_RING];
static int strobe_index[NUM_CTX][STROBE_RING];
static int strobe_head[NUM_CTX];
static int model_upd_done, model_end_done;

static uint64_t rng_next(uint64_t *state) {
  *state ^= *state << 13;
  *state ^= *state >> 7;
  *state ^= *state << 17;
  return *state;
}

static double uniform(uint64_t *state) {
  return ((double)(rng_next(state) >> 11) + 0.5) / 9007199254740992.0;
}

static double gauss(uint64_t *state) {
  double radius = sqrt(-2.0 * log(uniform(state)));
  return radius * cos(2.0 * M_PI * uniform(state));
}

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

/* Draw burst number n from its own generator, so that it does not depend on the schedule */
static void make_burst(struct burst *b, long number) {
  int k, sym = 0;
  double residual, terr;
  uint64_t *rng = &b->rng;

  memset(b, 0, sizeof *b);
  b->number = number;
  b->rng = run.seed ^ (0x9e3779b97f4a7c15ull * (uint64_t)(number + 1));
  for (k = 0; k < 4; k++) rng_next(rng);
  b->rolloff = (int)(rng_next(rng) & 1);
  b->interp = (int)(rng_next(rng) & 1);
  b->sync = (uint32_t)rng_next(rng);
  b->f0 = (uint32_t)rng_next(rng);
  b->tfrac = (int)(rng_next(rng) % 256);
  terr = (uniform(rng) - 0.5) * 0.4 * SPS / 4.0;
  b->toff = 32.0 * (1 << RATE_CODE) + b->tfrac / 256.0 + terr;
  b->freq = (uniform(rng) - 0.5) * 200000.0;
  residual = (uniform(rng) - 0.5) * 625.0;
  b->acq_word = (uint32_t)(int64_t)floor((b->freq - residual) / FS * 4294967296.0 + 0.5);
  b->rate = (uniform(rng) - 0.5) * 2000.0;
  b->theta = 2.0 * M_PI * uniform(rng);
  b->drift = (uniform(rng) - 0.5) * 4e-5;
  b->amp = 3000.0;
  b->sigma = b->amp * sqrt(SPS / (2.0 * run.esn0));

  for (k = 0; k < LEAD; k++) b->symbol[sym++] = (rng_next(rng) & 1) ? -1 : 1;
  for (k = 0; k < 32; k++) b->symbol[sym++] = ((b->sync >> (31 - k)) & 1) ? -1 : 1;
  for (k = 0; k < PILOT_LEN; k++) b->symbol[sym++] = 1;
  for (k = 0; k < PAYLOAD; k++) {
    b->bit[k] = (int)(rng_next(rng) & 1);
    b->symbol[sym++] = b->bit[k] ? -1 : 1;
    if ((k + 1) % SPACING == 0 || k == PAYLOAD - 1)
      for (int p = 0; p < PILOT_LEN; p++) b->symbol[sym++] = 1;
  }
  b->nsym = sym;

  /* Stop transmitting at a data symbol that leaves room for the lock bound before the last block */
  b->stop_index = sym;
  b->stop_block = -1;
  if (shape.stop) {
    int room = SEGMENTS - shape.lock_bound - 2, segment, j;
    if (room < 1) room = 1;
    segment = 1 + (int)(rng_next(rng) % (uint64_t)room);
    j = (segment - 1) * SPACING + (int)(rng_next(rng) % (uint64_t)SPACING);
    b->stop_index = LEAD + 32 + PILOT_LEN + j + (segment - 1) * PILOT_LEN;
    b->stop_block = segment;
  }
  b->max_frames = (sym - LEAD + 40) * SPS;
  b->last_issue = -1000000;
  b->end_code = -1;
}

/* Channel sample at a frame offset from the first data frame */
static uint32_t channel_sample(struct burst *b, int offset) {
  double ts = SPS * (1.0 + b->drift), rel = offset - b->toff, acc = 0.0, rel_s, phase, re, im;
  int kc = (int)floor(rel / ts - 0.5);
  for (int k = kc - SPAN; k <= kc + SPAN + 1; k++) {
    int index = k + LEAD;
    if (index >= 0 && index < b->stop_index) acc += b->symbol[index] * pulse(b->rolloff, (rel - (k + 0.5) * ts) / ts);
  }
  rel_s = rel / FS;
  phase = b->theta + 2.0 * M_PI * (b->freq * rel_s + 0.5 * b->rate * rel_s * rel_s);
  re = b->amp * acc * cos(phase) + b->sigma * gauss(&b->rng);
  im = b->amp * acc * sin(phase) + b->sigma * gauss(&b->rng);
  return ((uint32_t)(uint16_t)sat16(im) << 16) | (uint16_t)sat16(re);
}

/* Token fields, layout of plk_defs.vh */
static uint64_t field(const uint32_t *tok, int lsb, int width) {
  uint64_t value = 0;
  for (int got = 0; got < width;) {
    int pos = lsb + got, bit = pos & 31, take = 32 - bit;
    if (take > width - got) take = width - got;
    value |= (((uint64_t)tok[pos >> 5] >> bit) & (take == 32 ? 0xffffffffull : (1ull << take) - 1)) << got;
    got += take;
  }
  return value;
}

static void set_field(uint32_t *tok, int lsb, int width, uint64_t value) {
  for (int done = 0; done < width;) {
    int pos = lsb + done, bit = pos & 31, take = 32 - bit;
    if (take > width - done) take = width - done;
    tok[pos >> 5] |= (uint32_t)(((value >> done) & (take == 32 ? 0xffffffffull : (1ull << take) - 1)) << bit);
    done += take;
  }
}

static void make_token(uint32_t *tok, int kind, int id, uint32_t frame) {
  memset(tok, 0, PLK_TOK_WORDS * sizeof(uint32_t));
  set_field(tok, 0, 2, (uint64_t)kind);
  set_field(tok, 2, 6, (uint64_t)id);
  set_field(tok, 8, 5, (uint64_t)(id & 31));
  set_field(tok, 13, 32, frame);
}

static void queue_push(struct token_queue *queue, const uint32_t *tok) {
  if (queue->size == 0) {
    queue->size = QUEUE_SIZE;
    queue->items = calloc((size_t)queue->size, sizeof *queue->items);
  }
  if (queue->count == queue->size) {
    fprintf(stderr, "chain_ber: expected-token queue overflow\n");
    exit(2);
  }
  memcpy(queue->items[(queue->head + queue->count) % queue->size], tok, PLK_TOK_WORDS * sizeof(uint32_t));
  queue->count++;
}

/* Burst symbol whose last pilot completes block k */
static int block_last_symbol(int k) {
  int symbol = 32 + PILOT_LEN - 1;
  for (int i = 1; i <= k; i++) symbol += (i < SEGMENTS ? SPACING : PAYLOAD - (SEGMENTS - 1) * SPACING) + PILOT_LEN;
  return symbol;
}

/* Keep the spread of the applied rate about the burst's own rate, from block 2 up to the first block of noise */
static void note_rate(struct burst *b, int k, int32_t rate_word) {
  double applied = rate_word * RATE_UNIT_HZ_S, error = applied - b->rate;
  if (k < 2 || (b->stop_block >= 0 && k >= b->stop_block)) return;
  if (run.rates == 0 || applied < run.rate_min) run.rate_min = applied;
  if (run.rates == 0 || applied > run.rate_max) run.rate_max = applied;
  if (fabs(error) > run.rate_err_max) run.rate_err_max = fabs(error);
  run.rate_err_sq += error * error;
  run.rates++;
}

/*
 * Check that pilot block k was completed by the strobe of its last symbol, by index and by time. The
 * token carrying the strobe has a frame 20.5 x 2^r - 3 channel samples after the symbol's centre, give
 * or take half a sample period, because the frame does not show the interpolation fraction. A strobe
 * more than half a symbol plus that half sample from its symbol has left the grid.
 */
static void check_block(struct burst *b, uint32_t block_frame, int32_t rate_word, long cycle) {
  int k = b->blocks++, symbol = block_last_symbol(k), index = -1;
  double centre, deviation;
  if (k < MAX_SEGMENTS + 2) b->block_frame[k] = block_frame;
  note_rate(b, k, rate_word);
  if (b->stop_block >= 0 && k >= b->stop_block) return;
  for (int i = 0; i < STROBE_RING; i++)
    if (strobe_frame[b->id][i] == block_frame && strobe_index[b->id][i] >= 0) index = strobe_index[b->id][i];
  centre = b->toff + (symbol + 0.5) * SPS * (1.0 + b->drift);
  deviation = ((double)(uint32_t)(block_frame - b->f0) - centre - (20.5 * (1 << RATE_CODE) - 3.0)) / SPS;
  run.blocks_checked++;
  if (fabs(deviation) > run.grid_worst) run.grid_worst = fabs(deviation);
  if (index != symbol + 8 || fabs(deviation) >= 0.625) {
    run.grid_failures++;
    if (run.grid_failures <= 8)
      printf("  grid: burst %ld block %d completed by strobe %d at %+.2f symbol, expected strobe %d (cycle %ld)\n",
             b->number, k, index, deviation, symbol + 8, cycle);
  }
}

/* Follow what a token leaving a stage tells about its burst */
static void observe(int stage, const uint32_t *tok, long cycle) {
  int kind = (int)field(tok, 0, 2), id = (int)field(tok, 2, 6);
  struct burst *b = burst_of_id[id];
  if (stage == PLK_STAGE_TIM && kind == 1) {
    for (int i = 0; i < STROBE_RING; i++) strobe_index[id][i] = -1;
  }
  if (stage == PLK_STAGE_TIM && kind == 2 && field(tok, 45 + 32, 1)) {
    strobe_head[id] = (strobe_head[id] + 1) % STROBE_RING;
    strobe_frame[id][strobe_head[id]] = (uint32_t)field(tok, 13, 32);
    strobe_index[id][strobe_head[id]] = (int)field(tok, 45 + 33, 16);
  }
  if (stage == PLK_STAGE_LLR && b != NULL && kind == 2) {
    int llr = (int8_t)field(tok, 45, 8);
    if (b->llrs < PAYLOAD && (llr < 0) != (b->bit[b->llrs] != 0)) {
      b->errors++;
      b->segment_errors[b->llrs / SPACING]++;
    }
    b->llrs++;
  }
  if (stage == PLK_STAGE_LLR && b != NULL && kind == 3) b->out_closed = 1;
  (void)cycle;
}

static void end_seen(int id, uint32_t frame, int code) {
  struct burst *b = burst_of_id[id];
  if (b == NULL || b->ended) return;
  b->ended = 1;
  b->end_frame = frame;
  b->end_code = code;
  if (code == END_TRUNC_LOCK)
    run.lock_ends++;
  else if (code == END_TRUNC_SYNC)
    run.sync_ends++;
  else if (code != 0)
    run.other_ends++;
}

/*
 * Count the blocks of noise that a stopped burst took to end, up to and including the deciding one. An end
 * before the first block of noise is a false end and fails.
 */
static void check_stop(struct burst *b) {
  int k = -1, lag;
  if (b->stop_block < 0) return;
  run.stops++;
  for (int i = 0; i < b->blocks && i < MAX_SEGMENTS + 2; i++)
    if (b->ended && b->block_frame[i] == b->end_frame) k = i;
  lag = k < 0 ? SEGMENTS + 1 - b->stop_block : k - b->stop_block + 1;
  if (b->end_code == END_TRUNC_LOCK && k >= 0 && lag >= 1 && lag <= shape.lock_bound) run.stops_in_bound++;
  if (lag > run.worst_lag) run.worst_lag = lag;
  run.lag_sum += lag;
  if (b->end_code != END_TRUNC_LOCK || k < 0 || lag < 1 || lag > shape.lock_bound || run.verbose)
    printf("    burst %ld stopped before block %d of %d: end code %d at block %d, %d blocks of noise\n", b->number,
           b->stop_block, SEGMENTS, b->end_code, k, lag);
}

/* Move what the model emitted into the expected queues, or straight to the observers */
static void collect_model(long cycle) {
  uint32_t tok[PLK_TOK_WORDS];
  for (int stage = 0; stage < PLK_NUM_STAGES; stage++) {
    int count = plk_stage_out_count(stage);
    for (int i = 0; i < count; i++) {
      plk_stage_out_tok(stage, i, tok);
      if (!run.rtl)
        observe(stage, tok, cycle);
      else if (stage < PLK_STAGE_CPI)
        queue_push(&expected_stage[stage], tok);
      else
        queue_push(&expected_ctx[stage - PLK_STAGE_CPI][field(tok, 2, 6)], tok);
    }
    plk_stage_out_clear(stage);
  }
  if (!run.rtl) {
    while (model_upd_done < plk_upd_count()) {
      int id, freq, rate;
      uint32_t frame;
      plk_upd_get(model_upd_done++, &id, &frame, &freq, &rate);
      if (burst_of_id[id] != NULL) check_block(burst_of_id[id], frame - LAMBDA, rate, cycle);
    }
    while (model_end_done < plk_end_count()) {
      int id, code;
      uint32_t frame;
      plk_end_get(model_end_done++, &id, &frame, &code);
      end_seen(id, frame, code);
    }
  }
}

static void finish_burst(struct burst *b) {
  long errors;
  if (shape.stop) {
    check_stop(b);
    run.finished++;
    if (run.finished % 8 == 0 || run.finished == run.bursts)
      printf("  %ld of %ld bursts, %ld ended by loss of lock within %d blocks of noise\n", run.finished, run.bursts,
             run.stops_in_bound, shape.lock_bound);
    fflush(stdout);
    return;
  }
  errors = b->errors + (b->llrs < PAYLOAD ? PAYLOAD - b->llrs : 0);
  if (b->end_code == 0 && b->llrs == PAYLOAD) run.complete++;
  if (errors > run.burst_error_limit || run.verbose)
    printf("    burst %ld (id %d, roll-off %s, %s): %ld bit errors, %d LLRs, end code %d\n", b->number, b->id,
           b->rolloff ? "0.35" : "0.25", b->interp ? "quadratic" : "linear", errors, b->llrs, b->end_code);
  if (errors > run.burst_error_limit) {
    printf("      residual %.1f Hz, rate %.0f Hz/s, drift %.2e, t_sync %.2f samples after F_0, sync word %08x\n",
           b->freq - (double)(int32_t)b->acq_word * FS / 4294967296.0, b->rate, b->drift, b->toff, b->sync);
    printf("      errors by segment:");
    for (int k = 0; k < SEGMENTS; k++) printf(" %d", b->segment_errors[k]);
    printf("\n");
  }
  if (errors > run.worst_burst_errors) run.worst_burst_errors = errors;
  run.errors += errors;
  run.bits += PAYLOAD;
  run.finished++;
  if (run.finished % 21 == 0 || run.finished == run.bursts)
    printf("  %ld of %ld bursts, %ld bits, %ld errors so far\n", run.finished, run.bursts, run.bits, run.errors);
  fflush(stdout);
}

/* Retire finished bursts and start new ones in free slots */
static void refill(void) {
  for (int s = 0; s < run.slots; s++) {
    struct burst *b = &slot_burst[s];
    if (b->started && b->closed && b->out_closed) {
      finish_burst(b);
      burst_of_id[b->id] = NULL;
      free_ids[(free_head + free_count) % NUM_CTX] = b->id;
      free_count++;
      b->started = 0;
    }
    if (!b->started && run.started < run.bursts && free_count > 0) {
      make_burst(b, run.started++);
      b->id = free_ids[free_head];
      free_head = (free_head + 1) % NUM_CTX;
      free_count--;
      b->next = -1;
      b->started = 1;
      burst_of_id[b->id] = b;
    }
  }
}

static int all_done(void) {
  if (run.finished < run.bursts) return 0;
  for (int s = 0; s < 4; s++)
    if (expected_stage[s].count) return 0;
  for (int id = 0; id < NUM_CTX; id++)
    if (expected_ctx[0][id].count || expected_ctx[1][id].count) return 0;
  return 1;
}

/* Next token of a burst, as the context manager would issue it */
static void next_token(struct burst *b, uint32_t *tok) {
  uint32_t frame = b->f0 + (uint32_t)b->next;
  if (b->next < 0) {
    uint32_t cfg = RATE_CODE | (uint32_t)(b->rolloff << 2) | ((PILOT_LEN == 16 ? 1u : 0u) << 3) | (uint32_t)(b->interp << 4) |
                   ((uint32_t)SPACING << 8) | ((uint32_t)PAYLOAD << 20);
    make_token(tok, 1, b->id, b->f0);
    set_field(tok, 45, 32, cfg);
    set_field(tok, 45 + 32, 32, b->sync);
    set_field(tok, 45 + 72, 8, (uint64_t)b->tfrac);
    set_field(tok, 45 + 80, 32, b->acq_word);
    set_field(tok, 45 + 128, 32, b->f0 + (32u << RATE_CODE));
    b->out_closed = 0;
    for (int i = 0; i < STROBE_RING; i++) strobe_index[b->id][i] = -1;
  } else if ((b->ended && (int32_t)(frame - b->end_frame) > 0) || b->next >= b->max_frames) {
    make_token(tok, 3, b->id, b->ended ? b->end_frame : frame - 1);
    set_field(tok, 45, 8, 0x40);
    b->closed = 1;
  } else {
    make_token(tok, 2, b->id, frame);
    set_field(tok, 45, 32, channel_sample(b, b->next));
  }
  b->next++;
}

static void setup_common(int rtl, double ebn0_db, long symbols, int slots, uint64_t seed, int verbose,
                         long max_burst_errors) {
  memset(&run, 0, sizeof run);
  run.rtl = rtl;
  run.max_burst_errors = max_burst_errors;
  run.ebn0_db = ebn0_db;
  run.esn0 = pow(10.0, ebn0_db / 10.0);
  run.bursts = (symbols + PAYLOAD - 1) / PAYLOAD;
  run.slots = slots < 1 ? 1 : slots > MAX_SLOTS ? MAX_SLOTS : slots;
  run.seed = seed;
  run.verbose = verbose;
  run.last_global = -1000;
  run.burst_error_limit = PAYLOAD / 16;
  for (int a = 0; a < 2; a++)
    for (int i = 0; i <= 2 * SPAN * TABLE_STEPS + 1; i++)
      pulse_table[a][i] = rrc((double)i / TABLE_STEPS - SPAN, a ? 0.35 : 0.25);
  for (int id = 0; id < NUM_CTX; id++) {
    free_ids[id] = id;
    burst_of_id[id] = NULL;
  }
  free_head = 0;
  free_count = NUM_CTX;
  memset(slot_burst, 0, sizeof slot_burst);
  model_upd_done = 0;
  model_end_done = 0;
  if (plk_model_config(32, NUM_CTX, 512, 512, 2048) != 0) {
    fprintf(stderr, "model: %s\n", plk_model_error());
    exit(1);
  }
  plk_chain_reset();
  printf("%s of the rot-to-llr chain%s: %d ksym/s, %d pilots every %d symbols, Eb/N0 %.2f dB, %ld bursts of %d bits, "
         "%d at once, seed %llu\n",
         shape.stop ? "Stopped bursts" : shape.check_rate ? "Rate estimate" : "BER",
         run.rtl ? " through the RTL" : " in the reference model", 160 >> RATE_CODE, PILOT_LEN, SPACING, ebn0_db,
         run.bursts, PAYLOAD, run.slots, (unsigned long long)seed);
  refill();
}

/* Issue at most one token in this cycle; returns 1 with the token, 0 for none, -1 when everything is done */
static int issue(long cycle, uint32_t *tok) {
  refill();
  if (all_done()) return -1;
  if (cycle - run.last_global < TOKEN_GAP) return 0;
  for (int i = 0; i < run.slots; i++) {
    int s = (run.rr + i) % run.slots;
    struct burst *b = &slot_burst[s];
    if (!b->started || b->closed || cycle - b->last_issue < CTX_REVISIT) continue;
    next_token(b, tok);
    b->last_issue = cycle;
    run.last_global = cycle;
    run.rr = s + 1;
    if (plk_chain_push_tok(tok) < 0) {
      fprintf(stderr, "model: %s\n", plk_model_error());
      exit(1);
    }
    collect_model(cycle);
    return 1;
  }
  return 0;
}

static int report(long cycles) {
  int passed = 0, failed = 0;
  double ber = run.bits ? (double)run.errors / (double)run.bits : 1.0;
  double rate_rms = run.rates ? sqrt(run.rate_err_sq / (double)run.rates) : 0.0;
  if (!shape.stop)
    printf("  Eb/N0 %.2f dB: BER %.3e over %ld bits, %ld of %ld bursts complete, %ld cycles\n", run.ebn0_db, ber,
           run.bits, run.complete, run.bursts, cycles);
  printf("  end reports: %ld loss of lock, %ld sync word not found, %ld other truncations\n", run.lock_ends,
         run.sync_ends, run.other_ends);
  printf("  applied rate from block 2: %ld updates, %.0f to %.0f Hz/s, error about the burst's rate %.0f Hz/s rms, "
         "%.0f Hz/s at most\n",
         run.rates, run.rate_min, run.rate_max, rate_rms, run.rate_err_max);
  if (shape.stop)
    printf("  stopped bursts: %ld of %ld ended by loss of lock within %d blocks of noise, mean %.2f, worst %ld\n",
           run.stops_in_bound, run.stops, shape.lock_bound, run.stops ? run.lag_sum / (double)run.stops : 0.0,
           run.worst_lag);
  printf("  pilot grid: %ld blocks checked, worst timing %.3f symbol, %ld off the grid\n", run.blocks_checked,
         run.grid_worst, run.grid_failures);

#define CHECK(ok, ...)            \
  do {                            \
    if (ok) {                     \
      passed++;                   \
      printf("  pass  ");         \
    } else {                      \
      failed++;                   \
      printf("  FAIL  ");         \
    }                             \
    printf(__VA_ARGS__);          \
    printf("\n");                 \
  } while (0)

  if (run.ebn0_db > 7.0 && !shape.stop && !shape.check_rate) {
    CHECK(ber <= 1e-3, "BER %.3e at %.2f dB (theory + 0.6 dB) is at most 1e-3", ber, run.ebn0_db);
    CHECK(run.lock_ends == 0, "no burst ended by loss of lock (%ld false ends in %ld bursts)", run.lock_ends,
          run.bursts);
  }
  if (shape.check_rate) {
    CHECK(run.rates > 0 && run.rate_min >= -RATE_RANGE_HZ_S && run.rate_max <= RATE_RANGE_HZ_S,
          "every applied rate inside +/-1 kHz/s (%.0f to %.0f Hz/s)", run.rate_min, run.rate_max);
    CHECK(run.rates > 0 && rate_rms <= RATE_RANGE_HZ_S,
          "spread of the applied rate about the burst's rate within 1 kHz/s (%.0f Hz/s rms)", rate_rms);
    CHECK(run.lock_ends == 0 && run.sync_ends == 0, "no burst truncated (%ld loss of lock, %ld sync)",
          run.lock_ends, run.sync_ends);
  }
  if (shape.stop)
    CHECK(run.stops == run.bursts && run.stops_in_bound == run.stops,
          "every stopped burst ended by loss of lock within %d blocks of noise (%ld of %ld)", shape.lock_bound,
          run.stops_in_bound, run.stops);
  if (run.max_burst_errors >= 0)
    CHECK(run.worst_burst_errors <= run.max_burst_errors && run.complete == run.bursts,
          "every burst complete with at most %ld bit errors (worst %ld)", run.max_burst_errors,
          run.worst_burst_errors);
  if (!shape.stop)
    CHECK(run.grid_failures == 0 && run.blocks_checked > 0, "every pilot block on the grid (%ld blocks)",
        run.blocks_checked);
  if (run.rtl) {
    CHECK(run.mismatches == 0, "every token, update and end report equals the model (%ld mismatches)", run.mismatches);
  }
  printf("%d passed, %d failed\n", passed, failed);
  fflush(stdout);
  return failed;
#undef CHECK
}

#ifdef CHAIN_BER_MAIN

int main(int argc, char **argv) {
  long symbols = argc > 1 ? atol(argv[1]) : 300000;
  double ebn0_db = argc > 2 ? atof(argv[2]) : 10.0 * log10(4.7748) + 0.6;
  uint64_t seed = argc > 3 ? strtoull(argv[3], NULL, 0) : 1;
  int slots = argc > 4 ? atoi(argv[4]) : 21;
  uint32_t tok[PLK_TOK_WORDS];
  long cycle = 0;
  int failed;

  long max_burst_errors = argc > 5 ? atol(argv[5]) : -1;

  if (argc > 12)
    chain_ber_shape(atoi(argv[6]), atoi(argv[7]), atoi(argv[8]), atoi(argv[9]), atoi(argv[10]), atoi(argv[11]),
                    atoi(argv[12]));
  setup_common(0, ebn0_db, symbols, slots, seed, getenv("CHAIN_BER_VERBOSE") != NULL, max_burst_errors);
  while (issue(cycle, tok) >= 0) cycle++;
  failed = report(cycle);
  return failed != 0;
}

#else

/* DPI-C entry points of plk_chain_ber_tb */

static const uint32_t *queue_pop(struct token_queue *queue) {
  const uint32_t *tok;
  if (queue->count == 0) return NULL;
  tok = queue->items[queue->head];
  queue->head = (queue->head + 1) % queue->size;
  queue->count--;
  return tok;
}

static const char *stage_name(int stage) {
  static const char *names[] = {"rot", "mf", "tim", "pil", "cpi", "llr"};
  return names[stage];
}

static void mismatch(long cycle, const char *what) {
  run.mismatches++;
  if (run.mismatches <= 12) printf("  mismatch at cycle %ld: %s\n", cycle, what);
}

int chain_ber_setup(double ebn0_db, int symbols, int slots, long long seed, int verbose, int max_burst_errors) {
  setup_common(1, ebn0_db, symbols, slots, (uint64_t)seed, verbose, max_burst_errors);
  return 0;
}

int chain_ber_issue(long long cycle, uint32_t *tok) { return issue((long)cycle, tok); }

void chain_ber_seen(int stage, long long cycle, const uint32_t *tok) {
  struct token_queue *queue;
  const uint32_t *want;
  int id = (int)field(tok, 2, 6);
  queue = stage < PLK_STAGE_CPI ? &expected_stage[stage] : &expected_ctx[stage - PLK_STAGE_CPI][id];
  want = queue_pop(queue);
  if (want == NULL) {
    char text[160];
    snprintf(text, sizeof text, "%s token type %d id %d frame %u with nothing expected", stage_name(stage),
             (int)field(tok, 0, 2), id, (uint32_t)field(tok, 13, 32));
    mismatch((long)cycle, text);
  } else if (memcmp(want, tok, (PLK_TOK_WORDS - 1) * sizeof(uint32_t)) != 0 ||
             (want[PLK_TOK_WORDS - 1] & 0x1fff) != (tok[PLK_TOK_WORDS - 1] & 0x1fff)) {
    char text[200];
    snprintf(text, sizeof text, "%s token type %d id %d frame %u differs from the model (expected type %d frame %u)",
             stage_name(stage), (int)field(tok, 0, 2), id, (uint32_t)field(tok, 13, 32), (int)field(want, 0, 2),
             (uint32_t)field(want, 13, 32));
    mismatch((long)cycle, text);
  }
  observe(stage, tok, (long)cycle);
}

void chain_ber_update(long long cycle, int id, unsigned frame, unsigned freq, unsigned rate) {
  int mid, mfreq, mrate;
  uint32_t mframe;
  run.upd_seen++;
  if (model_upd_done >= plk_upd_count()) {
    mismatch((long)cycle, "update with nothing expected");
  } else {
    plk_upd_get(model_upd_done++, &mid, &mframe, &mfreq, &mrate);
    if (mid != id || mframe != frame || (unsigned)mfreq != freq || (unsigned)mrate != rate) {
      char text[200];
      snprintf(text, sizeof text, "update id %d frame %u freq %08x rate %08x, expected id %d frame %u freq %08x rate %08x",
               id, frame, freq, rate, mid, mframe, (unsigned)mfreq, (unsigned)mrate);
      mismatch((long)cycle, text);
    }
  }
  if (burst_of_id[id] != NULL) check_block(burst_of_id[id], frame - LAMBDA, (int32_t)rate, (long)cycle);
}

void chain_ber_end(long long cycle, int id, unsigned frame, int code) {
  int mid, mcode;
  uint32_t mframe;
  run.end_seen++;
  if (model_end_done >= plk_end_count()) {
    mismatch((long)cycle, "end report with nothing expected");
  } else {
    plk_end_get(model_end_done++, &mid, &mframe, &mcode);
    if (mid != id || mframe != frame || mcode != code) {
      char text[160];
      snprintf(text, sizeof text, "end report id %d frame %u code %d, expected id %d frame %u code %d", id, frame,
               code, mid, mframe, mcode);
      mismatch((long)cycle, text);
    }
  }
  end_seen(id, frame, code);
}

int chain_ber_finish(long long cycle) {
  if (model_upd_done != plk_upd_count() || model_end_done != plk_end_count())
    mismatch((long)cycle, "updates or end reports of the model never seen");
  return report((long)cycle);
}

#endif
