/* Demodulation chain framework */

#include <stdlib.h>
#include <string.h>

#include "plk_model_chain.h"

struct tok_queue {
  struct plk_tok *items;
  int32_t count;
  int32_t size;
};

struct feedback {
  int32_t id;
  uint32_t frame;
  int32_t first;
  int32_t second;
};

static struct tok_queue stage_out[PLK_NUM_STAGES];
static struct feedback *updates;
static int32_t update_count, update_size;
static struct feedback *ends;
static int32_t end_count, end_size;

static const plk_stage_fn stage_fns[PLK_NUM_STAGES] = {
    plk_rot_token, plk_mf_token, plk_tim_token, plk_pil_token, plk_cpi_token, plk_llr_token};

uint64_t plk_arg_get(const uint32_t *arg, int32_t lsb, int32_t width) {
  uint64_t value = 0;
  for (int32_t got = 0; got < width;) {
    int32_t pos = lsb + got, bit = pos & 31, take = 32 - bit;
    if (take > width - got) take = width - got;
    uint64_t mask = take == 32 ? 0xffffffffull : (1ull << take) - 1;
    value |= (((uint64_t)arg[pos >> 5] >> bit) & mask) << got;
    got += take;
  }
  return value;
}

void plk_arg_set(uint32_t *arg, int32_t lsb, int32_t width, uint64_t value) {
  for (int32_t done = 0; done < width;) {
    int32_t pos = lsb + done, bit = pos & 31, take = 32 - bit;
    if (take > width - done) take = width - done;
    uint64_t mask = take == 32 ? 0xffffffffull : (1ull << take) - 1;
    arg[pos >> 5] = (uint32_t)((arg[pos >> 5] & ~(mask << bit)) | (((value >> done) & mask) << bit));
    done += take;
  }
}

/* Token layout: type [1:0], id [7:2], channel [12:8], frame [44:13], argument [204:45] */
void plk_tok_unpack(const uint32_t *words, struct plk_tok *tok) {
  tok->kind = (int32_t)plk_arg_get(words, 0, 2);
  tok->id = (int32_t)plk_arg_get(words, 2, 6);
  tok->channel = (int32_t)plk_arg_get(words, 8, 5);
  tok->frame = (uint32_t)plk_arg_get(words, 13, 32);
  for (int32_t w = 0; w < PLK_ARG_WORDS; w++)
    tok->arg[w] = (uint32_t)plk_arg_get(words, 45 + 32 * w, 32);
}

void plk_tok_pack(const struct plk_tok *tok, uint32_t *words) {
  memset(words, 0, PLK_TOK_WORDS * sizeof(uint32_t));
  plk_arg_set(words, 0, 2, (uint64_t)tok->kind);
  plk_arg_set(words, 2, 6, (uint64_t)tok->id);
  plk_arg_set(words, 8, 5, (uint64_t)tok->channel);
  plk_arg_set(words, 13, 32, tok->frame);
  for (int32_t w = 0; w < PLK_ARG_WORDS; w++) plk_arg_set(words, 45 + 32 * w, 32, tok->arg[w]);
}

static void queue_push(struct tok_queue *queue, const struct plk_tok *tok) {
  if (queue->count == queue->size) {
    queue->size = queue->size ? 2 * queue->size : 1024;
    queue->items = realloc(queue->items, (size_t)queue->size * sizeof *queue->items);
  }
  queue->items[queue->count++] = *tok;
}

static void feedback_push(struct feedback **list, int32_t *count, int32_t *size,
                          struct feedback item) {
  if (*count == *size) {
    *size = *size ? 2 * *size : 256;
    *list = realloc(*list, (size_t)*size * sizeof **list);
  }
  (*list)[(*count)++] = item;
}

void plk_chain_note_update(int32_t id, uint32_t frame, int32_t freq, int32_t rate) {
  struct feedback item = {id, frame, freq, rate};
  feedback_push(&updates, &update_count, &update_size, item);
  plk_rot_update(id, frame, freq, rate);
}

void plk_chain_note_end(int32_t id, uint32_t frame, int32_t code) {
  struct feedback item = {id, frame, code, 0};
  feedback_push(&ends, &end_count, &end_size, item);
}

void plk_chain_clear_logs(void) {
  update_count = 0;
  end_count = 0;
}

void plk_chain_reset(void) {
  for (int32_t s = 0; s < PLK_NUM_STAGES; s++) stage_out[s].count = 0;
  update_count = 0;
  end_count = 0;
  plk_rot_reset();
  plk_mf_reset();
  plk_tim_reset();
  plk_pil_reset();
  plk_cpi_reset();
  plk_llr_reset();
}

static int32_t run_stage(int32_t stage, const struct plk_tok *in, int32_t cascade) {
  static struct plk_tok out[PLK_NUM_STAGES][PLK_STAGE_MAX_OUT];
  int32_t count;
  if (stage < 0 || stage >= PLK_NUM_STAGES) return plk_fail("no stage %d", stage);
  if (in->id < 0 || in->id >= plk_cfg.num_ctx) return plk_fail("context %d out of range", in->id);
  count = stage_fns[stage](in, out[stage]);
  if (count < 0) return count;
  for (int32_t k = 0; k < count; k++) {
    queue_push(&stage_out[stage], &out[stage][k]);
    if (cascade && stage + 1 < PLK_NUM_STAGES) {
      if (run_stage(stage + 1, &out[stage][k], 1) < 0) return -1;
    }
  }
  return count;
}

int32_t plk_stage_push(int32_t stage, int32_t kind, int32_t id, int32_t channel,
                       uint32_t frame, const uint32_t *arg) {
  struct plk_tok tok;
  tok.kind = kind;
  tok.id = id;
  tok.channel = channel;
  tok.frame = frame;
  memcpy(tok.arg, arg, sizeof tok.arg);
  return run_stage(stage, &tok, 0);
}

int32_t plk_chain_push(int32_t kind, int32_t id, int32_t channel, uint32_t frame,
                       const uint32_t *arg) {
  struct plk_tok tok;
  tok.kind = kind;
  tok.id = id;
  tok.channel = channel;
  tok.frame = frame;
  memcpy(tok.arg, arg, sizeof tok.arg);
  return run_stage(PLK_STAGE_ROT, &tok, 1);
}

int32_t plk_stage_push_tok(int32_t stage, const uint32_t *token) {
  struct plk_tok tok;
  plk_tok_unpack(token, &tok);
  return run_stage(stage, &tok, 0);
}

int32_t plk_chain_push_tok(const uint32_t *token) {
  struct plk_tok tok;
  plk_tok_unpack(token, &tok);
  return run_stage(PLK_STAGE_ROT, &tok, 1);
}

int32_t plk_stage_out_count(int32_t stage) {
  if (stage < 0 || stage >= PLK_NUM_STAGES) return plk_fail("no stage %d", stage);
  return stage_out[stage].count;
}

int32_t plk_stage_out_get(int32_t stage, int32_t index, int32_t *kind, int32_t *id,
                          int32_t *channel, uint32_t *frame, uint32_t *arg) {
  const struct plk_tok *tok;
  if (stage < 0 || stage >= PLK_NUM_STAGES) return plk_fail("no stage %d", stage);
  if (index < 0 || index >= stage_out[stage].count) return plk_fail("no output %d", index);
  tok = &stage_out[stage].items[index];
  *kind = tok->kind;
  *id = tok->id;
  *channel = tok->channel;
  *frame = tok->frame;
  memcpy(arg, tok->arg, sizeof tok->arg);
  return 0;
}

int32_t plk_stage_out_tok(int32_t stage, int32_t index, uint32_t *token) {
  if (stage < 0 || stage >= PLK_NUM_STAGES) return plk_fail("no stage %d", stage);
  if (index < 0 || index >= stage_out[stage].count) return plk_fail("no output %d", index);
  plk_tok_pack(&stage_out[stage].items[index], token);
  return 0;
}

void plk_stage_out_clear(int32_t stage) {
  if (stage >= 0 && stage < PLK_NUM_STAGES) stage_out[stage].count = 0;
}

int32_t plk_upd_count(void) { return update_count; }

int32_t plk_upd_get(int32_t index, int32_t *id, uint32_t *frame, int32_t *freq, int32_t *rate) {
  if (index < 0 || index >= update_count) return plk_fail("no update %d", index);
  *id = updates[index].id;
  *frame = updates[index].frame;
  *freq = updates[index].first;
  *rate = updates[index].second;
  return 0;
}

int32_t plk_end_count(void) { return end_count; }

int32_t plk_end_get(int32_t index, int32_t *id, uint32_t *frame, int32_t *code) {
  if (index < 0 || index >= end_count) return plk_fail("no end report %d", index);
  *id = ends[index].id;
  *frame = ends[index].frame;
  *code = ends[index].first;
  return 0;
}
