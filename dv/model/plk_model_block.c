/* Whole-block transaction-level model */

#include <stdlib.h>
#include <string.h>

#include "plk_model_chain.h"

#define MAX_EVENTS 65536
#define MAX_RECORDS 16384
#define MAX_SEGMENTS 80
#define HELD_FRAMES(acq) (11 * PLK_CHIRP_N + 2 * (acq))
#define CFG_RESET 0x1000800Cu
#define SYNC_RESET 0x1ACFFC1Du

struct event {
  uint32_t frame;
  int32_t kind;
  uint32_t arg[3];
  int32_t order;
};

struct commit {
  int32_t valid;
  uint32_t frame;
  uint32_t cfg;
  uint32_t sync;
  uint32_t epoch;
};

struct record {
  int32_t channel;
  int32_t context;
  uint32_t tsync_frame;
  uint32_t end_frame;
  int32_t alt_status;
  uint64_t header[4];
  int32_t llr_count;
  int8_t *llrs;
  int32_t segments;
  uint32_t segment_frame[MAX_SEGMENTS];
  int32_t segment_llrs[MAX_SEGMENTS];
};

struct context {
  int32_t active;
  int32_t channel;
  uint32_t first_frame;
  uint32_t preamble_frame;
  uint32_t tsync_frame;
  uint32_t next_frame;
  int32_t ended;
  uint32_t end_frame;
  int32_t end_code;
  int32_t aborted;
  uint32_t abort_frame;
  uint64_t timestamp;
  int32_t record;
};

static struct {
  int32_t ready;
  struct event *events;
  int32_t event_count;
  int32_t event_next;
  int32_t event_order;

  /* Registers */
  uint32_t ctrl;
  uint32_t ch_enable;
  uint32_t disable_frame[PLK_MAX_NUM_CH];
  uint32_t shadow_cfg[PLK_MAX_NUM_CH];
  uint32_t shadow_sync[PLK_MAX_NUM_CH];
  struct commit commits[PLK_MAX_NUM_CH][2];
  uint32_t epoch[PLK_MAX_NUM_CH];
  uint32_t thresh[3];

  /* Front end and frames */
  uint32_t frame;
  int32_t frame_started;
  uint64_t *tag_time;
  uint8_t *tag_swap;
  uint8_t *tag_ovr;
  uint32_t *ring;
  uint32_t swap_count;
  uint32_t ovr_count;
  uint32_t ovr_prev;
  uint32_t *swap_frames;
  int32_t swap_frame_count;
  uint32_t *ovr_frames;
  int32_t ovr_frame_count;
  uint64_t last_time;

  /* Contexts and records */
  struct context contexts[PLK_MAX_NUM_CTX];
  struct record *records;
  int32_t record_count;
  int32_t *closed;
  int32_t closed_count;
  uint32_t counters[PLK_NUM_CNT];
  int32_t acq_seen;
} blk;

static uint32_t frames_mask(void) { return (uint32_t)plk_cfg.ring_depth - 1; }

void plk_block_reset(void) {
  for (int32_t r = 0; r < blk.record_count; r++) free(blk.records[r].llrs);
  if (!blk.ready) {
    blk.events = malloc(MAX_EVENTS * sizeof *blk.events);
    blk.records = malloc(MAX_RECORDS * sizeof *blk.records);
    blk.closed = malloc(MAX_RECORDS * sizeof *blk.closed);
    blk.swap_frames = malloc(65536 * sizeof(uint32_t));
    blk.ovr_frames = malloc(65536 * sizeof(uint32_t));
    blk.ready = 1;
  }
  free(blk.tag_time);
  free(blk.tag_swap);
  free(blk.tag_ovr);
  free(blk.ring);
  blk.tag_time = calloc((size_t)plk_cfg.ring_depth, sizeof(uint64_t));
  blk.tag_swap = calloc((size_t)plk_cfg.ring_depth, 1);
  blk.tag_ovr = calloc((size_t)plk_cfg.ring_depth, 1);
  blk.ring = calloc((size_t)plk_cfg.ring_depth * PLK_MAX_NUM_CH, sizeof(uint32_t));
  blk.event_count = 0;
  blk.event_next = 0;
  blk.event_order = 0;
  blk.ctrl = 0xA0;
  blk.ch_enable = 0;
  memset(blk.disable_frame, 0, sizeof blk.disable_frame);
  for (int32_t c = 0; c < PLK_MAX_NUM_CH; c++) {
    blk.shadow_cfg[c] = CFG_RESET;
    blk.shadow_sync[c] = SYNC_RESET;
    blk.epoch[c] = 0;
    memset(blk.commits[c], 0, sizeof blk.commits[c]);
  }
  blk.thresh[0] = 0x100;
  blk.thresh[1] = 0xC0;
  blk.thresh[2] = 0xC0;
  blk.frame = 0;
  blk.frame_started = 0;
  blk.swap_count = 0;
  blk.ovr_count = 0;
  blk.ovr_prev = 0;
  blk.swap_frame_count = 0;
  blk.ovr_frame_count = 0;
  blk.last_time = 0;
  memset(blk.contexts, 0, sizeof blk.contexts);
  blk.record_count = 0;
  blk.closed_count = 0;
  memset(blk.counters, 0, sizeof blk.counters);
  blk.acq_seen = 0;
  plk_in_reset();
  plk_chz_reset();
  plk_acq_reset();
  plk_acq_thresholds(0x100, 0xC0, 0xC0);
  plk_acq_channel_enable(0);
  plk_chain_reset();
}

static int compare_events(const void *a, const void *b) {
  const struct event *x = a, *y = b;
  int32_t d = (int32_t)(x->frame - y->frame);
  if (d != 0) return d < 0 ? -1 : 1;
  return x->order < y->order ? -1 : 1;
}

int32_t plk_block_event(uint32_t frame, int32_t kind, uint32_t arg0, uint32_t arg1,
                        uint32_t arg2) {
  struct event *e;
  if (!blk.ready) plk_block_reset();
  if (blk.event_count >= MAX_EVENTS) return plk_fail("too many events");
  if (kind < PLK_EV_SHADOW || kind > PLK_EV_THRESH) return plk_fail("no event kind %d", kind);
  if (plk_frame_after(blk.frame, frame))
    return plk_fail("event for frame %u after frame %u has started", frame, blk.frame);
  e = &blk.events[blk.event_count++];
  e->frame = frame;
  e->kind = kind;
  e->arg[0] = arg0;
  e->arg[1] = arg1;
  e->arg[2] = arg2;
  e->order = blk.event_order++;
  qsort(blk.events + blk.event_next, (size_t)(blk.event_count - blk.event_next),
        sizeof *blk.events, compare_events);
  return 0;
}

static uint32_t effective_enable(void) {
  uint32_t mask = plk_cfg.num_ch >= 32 ? 0xffffffffu : ((1u << plk_cfg.num_ch) - 1);
  return (blk.ctrl & 1) ? (blk.ch_enable & mask) : 0;
}

/* Snapshot of the channel's committed bank for a preamble starting at frame p */
static void snapshot(int32_t channel, uint32_t p, uint32_t *cfg, uint32_t *sync, uint32_t *epoch) {
  struct commit *current = &blk.commits[channel][0];
  struct commit *previous = &blk.commits[channel][1];
  *cfg = CFG_RESET;
  *sync = SYNC_RESET;
  *epoch = 0;
  if (current->valid && (int32_t)(p - current->frame) >= 0) {
    *cfg = current->cfg;
    *sync = current->sync;
    *epoch = current->epoch;
  } else if (previous->valid) {
    *cfg = previous->cfg;
    *sync = previous->sync;
    *epoch = previous->epoch;
  }
}

static void close_context(int32_t id);

static void abort_channels(uint32_t falling) {
  uint32_t newest = blk.frame - 1;

  /* Stamp the disable for the held confirmations that acquisition passes on later */
  for (int32_t c = 0; c < plk_cfg.num_ch; c++)
    if ((falling >> c) & 1) blk.disable_frame[c] = newest;

  /* A burst that plk_pil ended recently may still be in flight in the block */
  for (int32_t r = 0; r < blk.record_count; r++) {
    struct record *rec = &blk.records[r];
    uint32_t status = (uint32_t)(rec->header[0] >> 16) & 0xff;
    if (!((falling >> rec->channel) & 1) || rec->end_frame == 0xffffffffu) continue;
    if ((status & 3) == 2 || plk_frame_after(rec->end_frame, newest)) continue;
    if (newest - rec->end_frame < (uint32_t)plk_cfg.ring_depth) rec->alt_status = (int32_t)((status & ~3u) | 2u);
  }

  for (int32_t id = 0; id < plk_cfg.num_ctx; id++) {
    struct context *ctx = &blk.contexts[id];
    if (!ctx->active || !((falling >> ctx->channel) & 1)) continue;
    ctx->aborted = 1;
    ctx->abort_frame = newest;
    close_context(id);
  }
}

static void apply_event(const struct event *e) {
  uint32_t before = effective_enable();
  switch (e->kind) {
    case PLK_EV_SHADOW:
      if (e->arg[0] < (uint32_t)plk_cfg.num_ch) {
        blk.shadow_cfg[e->arg[0]] = e->arg[1];
        blk.shadow_sync[e->arg[0]] = e->arg[2];
      }
      break;
    case PLK_EV_COMMIT: {
      uint32_t set = e->arg[0] & (plk_cfg.num_ch >= 32 ? 0xffffffffu : ((1u << plk_cfg.num_ch) - 1));
      int32_t refused = 0;

      /* Refuse the whole set while any named channel is held */
      for (int32_t c = 0; c < plk_cfg.num_ch; c++)
        if (((set >> c) & 1) && blk.commits[c][0].valid &&
            (int32_t)((e->frame - 1) - blk.commits[c][0].frame) < HELD_FRAMES(plk_cfg.acq_n))
          refused = 1;
      if (refused) {
        plk_note(1, "block: commit 0x%08x at frame %u refused", set, e->frame);
        break;
      }
      for (int32_t c = 0; c < plk_cfg.num_ch; c++) {
        if (!((set >> c) & 1)) continue;
        blk.commits[c][1] = blk.commits[c][0];
        if (!blk.commits[c][1].valid) {
          blk.commits[c][1].valid = 1;
          blk.commits[c][1].frame = e->frame - 0x80000000u;
          blk.commits[c][1].cfg = CFG_RESET;
          blk.commits[c][1].sync = SYNC_RESET;
          blk.commits[c][1].epoch = 0;
        }
        blk.epoch[c] = (blk.epoch[c] + 1) & 0xff;
        blk.commits[c][0].valid = 1;
        blk.commits[c][0].frame = e->frame;
        blk.commits[c][0].cfg = blk.shadow_cfg[c];
        blk.commits[c][0].sync = blk.shadow_sync[c];
        blk.commits[c][0].epoch = blk.epoch[c];
      }
      if (set) blk.counters[PLK_CNT_COMMIT]++;
      break;
    }
    case PLK_EV_CH_ENABLE:
      blk.ch_enable = e->arg[0];
      break;
    case PLK_EV_CTRL:
      if (((e->arg[0] >> 4) & 15) >= 4) blk.ctrl = e->arg[0] & 0xf3;
      break;
    case PLK_EV_COEF:
      if (!plk_chz_swap_pending()) plk_chz_coef_write((int32_t)e->arg[0], (int32_t)(int16_t)e->arg[1]);
      break;
    case PLK_EV_SWAP:
      plk_chz_swap();
      break;
    case PLK_EV_THRESH:
      blk.thresh[0] = e->arg[0] & 0xffff;
      blk.thresh[1] = e->arg[1] & 0xffff;
      blk.thresh[2] = e->arg[2] & 0xffff;
      plk_acq_thresholds((int32_t)blk.thresh[0], (int32_t)blk.thresh[1], (int32_t)blk.thresh[2]);
      break;
    default:
      break;
  }
  plk_acq_channel_enable(effective_enable());
  if (before & ~effective_enable()) abort_channels(before & ~effective_enable());
}

static void start_frame(void) {
  while (blk.event_next < blk.event_count &&
         !plk_frame_after(blk.events[blk.event_next].frame, blk.frame)) {
    apply_event(&blk.events[blk.event_next]);
    blk.event_next++;
  }
  blk.frame_started = 1;
}

/* Route the chain's output to the context's record */
static void collect(void) {
  int32_t count = plk_stage_out_count(PLK_STAGE_LLR);
  for (int32_t i = 0; i < count; i++) {
    int32_t kind, id, channel;
    uint32_t frame, arg[PLK_ARG_WORDS];
    struct context *ctx;
    struct record *rec;
    plk_stage_out_get(PLK_STAGE_LLR, i, &kind, &id, &channel, &frame, arg);
    ctx = &blk.contexts[id];
    if (ctx->record < 0) continue;
    rec = &blk.records[ctx->record];
    if (kind == PLK_TOK_DATA && plk_arg_get(arg, ARG_PRESENT_BIT, 1)) {
      if (rec->llr_count < plk_cfg.max_payload) rec->llrs[rec->llr_count++] = (int8_t)arg[0];
      if (rec->segments == 0 || rec->segment_frame[rec->segments - 1] != frame) {
        if (rec->segments < MAX_SEGMENTS) rec->segments++;
        rec->segment_frame[rec->segments - 1] = frame;
      }
      rec->segment_llrs[rec->segments - 1] = rec->llr_count;
    } else if (kind == PLK_TOK_CLOSE) {
      rec->header[0] |= (uint64_t)plk_arg_get(arg, ARG_STATUS_LSB, 8) << 16;
      rec->header[0] |= (uint64_t)rec->llr_count << 32;
      rec->header[0] |= plk_arg_get(arg, ARG_SNR_LSB, 16) << 48;
      rec->header[1] = plk_arg_get(arg, ARG_TS_LSB, 64);
      rec->header[2] = plk_arg_get(arg, ARG_FEST_LSB, 32) | (plk_arg_get(arg, ARG_REST_LSB, 32) << 32);
    }
  }
  plk_stage_out_clear(PLK_STAGE_ROT);
  plk_stage_out_clear(PLK_STAGE_MF);
  plk_stage_out_clear(PLK_STAGE_TIM);
  plk_stage_out_clear(PLK_STAGE_PIL);
  plk_stage_out_clear(PLK_STAGE_CPI);
  plk_stage_out_clear(PLK_STAGE_LLR);
  plk_chain_clear_logs();
}

/* An event frame in (after, upto] */
static int32_t frame_between(const uint32_t *frames, int32_t count, uint32_t after, uint32_t upto) {
  for (int32_t i = count - 1; i >= 0; i--)
    if (plk_frame_after(frames[i], after) && !plk_frame_after(frames[i], upto)) return 1;
  return 0;
}

static void close_context(int32_t id) {
  struct context *ctx = &blk.contexts[id];
  struct record *rec = &blk.records[ctx->record];
  uint32_t arg[PLK_ARG_WORDS] = {0};
  uint32_t end = ctx->aborted ? ctx->abort_frame : ctx->end_frame;
  int32_t reason = 0, cause = 0, ts_valid;
  uint64_t status;

  if (ctx->aborted) {
    reason = 2;
    blk.counters[PLK_CNT_ABORT]++;
  } else if (ctx->end_code == 1) {
    reason = 1;
    cause = 0;
  } else if (ctx->end_code == 2) {
    reason = 1;
    cause = 1;
  }

  rec->alt_status = -1;
  ts_valid = !plk_frame_after(ctx->tsync_frame, end);
  status = (uint64_t)reason | ((uint64_t)cause << 2);
  if (frame_between(blk.swap_frames, blk.swap_frame_count, ctx->preamble_frame, end)) status |= 1u << 4;
  if (frame_between(blk.ovr_frames, blk.ovr_frame_count, ctx->preamble_frame, end)) status |= 1u << 5;
  if (ts_valid) status |= 1u << 6;

  plk_arg_set(arg, ARG_STATUS_LSB, 8, status);
  if (ts_valid) plk_arg_set(arg, ARG_TS_LSB, 64, ctx->timestamp);
  plk_chain_push(PLK_TOK_CLOSE, id, ctx->channel, end, arg);
  collect();
  rec->end_frame = end;
  blk.closed[blk.closed_count++] = ctx->record;
  blk.counters[PLK_CNT_RECORD]++;
  ctx->active = 0;
  ctx->record = -1;
}

/* Issue the context's data tokens up to the newest frame */
static void run_context(int32_t id) {
  struct context *ctx = &blk.contexts[id];
  while (ctx->active && !plk_frame_after(ctx->next_frame, blk.frame)) {
    uint32_t arg[PLK_ARG_WORDS] = {0};
    uint32_t f = ctx->next_frame;
    if (ctx->ended && plk_frame_after(f, ctx->end_frame)) break;
    if (f == ctx->tsync_frame) ctx->timestamp = blk.tag_time[f & frames_mask()];
    plk_arg_set(arg, ARG_SMP_LSB, 32, blk.ring[(size_t)(f & frames_mask()) * PLK_MAX_NUM_CH + (size_t)ctx->channel]);
    plk_chain_push(PLK_TOK_DATA, id, ctx->channel, f, arg);
    ctx->next_frame++;
    for (int32_t e = 0; e < plk_end_count(); e++) {
      int32_t end_id, code;
      uint32_t end_frame;
      plk_end_get(e, &end_id, &end_frame, &code);
      if (end_id == id && !ctx->ended) {
        ctx->ended = 1;
        ctx->end_frame = end_frame;
        ctx->end_code = code;
      }
    }
    collect();
  }
  if (ctx->active && ctx->ended) close_context(id);
}

static void allocate(int32_t channel, uint32_t tsync_frame, int32_t frac, int32_t freq,
                     int32_t metric, int32_t disabled) {
  int32_t id = -1;
  uint32_t cfg, sync, epoch, arg[PLK_ARG_WORDS] = {0};
  struct context *ctx;
  struct record *rec;

  blk.counters[PLK_CNT_CONFIRM]++;
  for (int32_t i = 0; i < plk_cfg.num_ctx && id < 0; i++)
    if (!blk.contexts[i].active) id = i;
  if (id < 0 || blk.record_count >= MAX_RECORDS) {
    blk.counters[PLK_CNT_DROP]++;
    return;
  }

  ctx = &blk.contexts[id];
  memset(ctx, 0, sizeof *ctx);
  ctx->active = 1;
  ctx->channel = channel;
  ctx->tsync_frame = tsync_frame;
  ctx->preamble_frame = tsync_frame - 10u * PLK_CHIRP_N;
  snapshot(channel, ctx->preamble_frame, &cfg, &sync, &epoch);
  ctx->first_frame = tsync_frame - (32u << (cfg & 3));
  ctx->next_frame = ctx->first_frame;
  ctx->record = blk.record_count++;

  /* A confirmation passed on by a disable ends as aborted at the channel's disable frame */
  if (disabled) {
    ctx->ended = 1;
    ctx->end_frame = blk.disable_frame[channel];
    ctx->aborted = 1;
    ctx->abort_frame = blk.disable_frame[channel];
  }

  rec = &blk.records[ctx->record];
  memset(rec, 0, sizeof *rec);
  rec->llrs = malloc((size_t)plk_cfg.max_payload);
  rec->channel = channel;
  rec->context = id;
  rec->tsync_frame = tsync_frame;
  rec->end_frame = 0xffffffffu;
  rec->header[0] = (uint64_t)channel | ((uint64_t)id << 8) | ((uint64_t)epoch << 24);
  rec->header[3] = (uint64_t)tsync_frame | ((uint64_t)(frac & 0xff) << 32) |
                   ((uint64_t)(metric & 0xffff) << 48);

  plk_arg_set(arg, ARG_CFG_LSB, 32, cfg);
  plk_arg_set(arg, ARG_CFG_LSB + 32, 32, sync);
  plk_arg_set(arg, ARG_EPOCH_LSB, 8, epoch);
  plk_arg_set(arg, ARG_TFRAC_LSB, 8, (uint64_t)frac);
  plk_arg_set(arg, ARG_FREQ_LSB, 32, (uint32_t)freq);
  plk_arg_set(arg, ARG_METRIC_LSB, 16, (uint64_t)metric);
  plk_arg_set(arg, ARG_TSYNC_LSB, 32, tsync_frame);
  plk_chain_push(PLK_TOK_START, id, channel, ctx->first_frame, arg);
  collect();
  plk_note(1, "block: context %d on channel %d, t_sync %u, epoch %u", id, channel, tsync_frame, epoch);
}

static void end_frame(uint64_t time_base) {
  uint32_t f = blk.frame;
  uint32_t slot = f & frames_mask();
  int32_t released, total;

  /* Write the frame and its tag */
  for (int32_t c = 0; c < plk_cfg.num_ch; c++) {
    blk.ring[(size_t)slot * PLK_MAX_NUM_CH + (size_t)c] = plk_chz_out(c);
    plk_acq_push_frame_sample(c, plk_chz_out(c));
  }
  blk.tag_time[slot] = time_base;
  if ((uint32_t)plk_chz_swap_count() != (blk.swap_count & 0xff) && blk.swap_frame_count < 65536)
    blk.swap_frames[blk.swap_frame_count++] = f;
  blk.swap_count = (uint32_t)plk_chz_swap_count();
  if ((blk.ovr_count & 0xff) != blk.ovr_prev && blk.ovr_frame_count < 65536)
    blk.ovr_frames[blk.ovr_frame_count++] = f;
  blk.ovr_prev = blk.ovr_count & 0xff;
  blk.tag_swap[slot] = (uint8_t)blk.swap_count;
  blk.tag_ovr[slot] = (uint8_t)blk.ovr_count;

  /* Acquire, allocate and run every context up to this frame */
  released = plk_acq_end_frame();
  total = plk_acq_conf_count();
  for (int32_t i = total - released; i < total; i++) {
    int32_t channel, frac, freq, metric;
    uint32_t tsync;
    plk_acq_conf_get(i, &channel, &tsync, &frac, &freq, &metric);
    allocate(channel, tsync, frac, freq, metric, plk_acq_conf_disabled(i));
  }
  blk.counters[PLK_CNT_DUPLICATE] = (uint32_t)plk_acq_dup_count();
  for (int32_t id = 0; id < plk_cfg.num_ctx; id++)
    if (blk.contexts[id].active) run_context(id);

  blk.frame++;
  blk.frame_started = 0;
}

static int32_t push_sample(uint32_t sample, uint64_t time_base, int32_t lost) {
  int32_t frame_end;
  uint64_t stamp;
  if (!blk.ready) plk_block_reset();
  start_frame();
  blk.last_time = time_base;
  frame_end = plk_chz_push(sample);
  stamp = plk_in_stamp(lost, frame_end, time_base);
  if (frame_end) {
    end_frame(stamp);
    return 1;
  }
  return 0;
}

int32_t plk_block_push(uint32_t sample, uint64_t time_base) {
  uint32_t clean;
  if (!blk.ready) plk_block_reset();
  start_frame();
  clean = plk_dc_step(sample, (int32_t)((blk.ctrl >> 4) & 15), (int32_t)((blk.ctrl >> 1) & 1));
  return push_sample(clean, time_base, 0);
}

/* A lost input sample, replaced by a zero that bypasses DC removal */
int32_t plk_block_overrun(uint64_t time_base) {
  blk.ovr_count++;
  blk.counters[PLK_CNT_OVERRUN]++;
  return push_sample(0, time_base, 1);
}

int32_t plk_block_finish(void) {
  int32_t running = 0;
  for (int32_t id = 0; id < plk_cfg.num_ctx; id++) running += blk.contexts[id].active;
  return running;
}

uint32_t plk_block_counter(int32_t which) {
  if (which < 0 || which >= PLK_NUM_CNT) return 0;
  return blk.counters[which];
}

uint32_t plk_block_frame(void) { return blk.frame; }

/* Records are numbered in the order the model closes them */
static struct record *get_record(int32_t index) {
  if (index < 0 || index >= blk.closed_count) {
    plk_fail("no record %d", index);
    return 0;
  }
  return &blk.records[blk.closed[index]];
}

int32_t plk_rec_count(void) { return blk.closed_count; }

int32_t plk_rec_closed(int32_t record) { return get_record(record) ? 1 : 0; }

int32_t plk_rec_words(int32_t record) {
  struct record *rec = get_record(record);
  if (!rec) return -1;
  return 4 + (rec->llr_count + 7) / 8;
}

uint64_t plk_rec_word(int32_t record, int32_t word) {
  struct record *rec = get_record(record);
  uint64_t value = 0;
  if (!rec) return 0;
  if (word < 4) return rec->header[word];
  for (int32_t b = 0; b < 8; b++) {
    int32_t k = (word - 4) * 8 + b;
    if (k < rec->llr_count) value |= (uint64_t)(uint8_t)rec->llrs[k] << (8 * b);
  }
  return value;
}

int32_t plk_rec_llr_count(int32_t record) {
  struct record *rec = get_record(record);
  return rec ? rec->llr_count : -1;
}

int32_t plk_rec_llr(int32_t record, int32_t index) {
  struct record *rec = get_record(record);
  if (!rec || index < 0 || index >= rec->llr_count) return 0;
  return rec->llrs[index];
}

int32_t plk_rec_find(int32_t channel, uint32_t tsync_frame) {
  for (int32_t r = 0; r < blk.closed_count; r++)
    if (get_record(r)->channel == channel && get_record(r)->tsync_frame == tsync_frame) return r;
  return -1;
}

uint32_t plk_rec_end_frame(int32_t record) {
  struct record *rec = get_record(record);
  return rec ? rec->end_frame : 0;
}

int32_t plk_rec_alt_status(int32_t record) {
  struct record *rec = get_record(record);
  return rec ? rec->alt_status : -1;
}

/* LLRs of the segments that closed at or before a given end frame */
int32_t plk_rec_cut_count(int32_t record, uint32_t end_frame) {
  struct record *rec = get_record(record);
  int32_t count = 0;
  if (!rec) return -1;
  for (int32_t s = 0; s < rec->segments; s++)
    if (!plk_frame_after(rec->segment_frame[s], end_frame)) count = rec->segment_llrs[s];
  return count;
}
