/* Record output model */

#include <stdlib.h>
#include <string.h>

#include "plk_model_chain.h"

struct out_row {
  uint64_t start_word0;
  uint64_t word3;
  int32_t count;
  int8_t llrs[4096];
};

struct out_record {
  int32_t words;
  uint64_t *data;
};

static struct out_row out_rows[PLK_MAX_NUM_CTX];
static struct out_record *out_records;
static int32_t out_count, out_size;

void plk_out_reset(void) {
  for (int32_t r = 0; r < out_count; r++) free(out_records[r].data);
  out_count = 0;
  memset(out_rows, 0, sizeof out_rows);
}

/* Take one token from plk_llr, returns 1 when it completes a record */
int32_t plk_out_push(int32_t kind, int32_t id, int32_t channel, uint32_t frame, const uint32_t *arg) {
  struct out_row *row;
  (void)frame;
  if (id < 0 || id >= PLK_MAX_NUM_CTX) return plk_fail("context %d out of range", id);
  row = &out_rows[id];

  if (kind == PLK_TOK_START) {
    row->start_word0 = (uint64_t)(channel & 0xff) | ((uint64_t)id << 8) |
                       (plk_arg_get(arg, ARG_EPOCH_LSB, 8) << 24);
    row->word3 = plk_arg_get(arg, ARG_TSYNC_LSB, 32) | (plk_arg_get(arg, ARG_TFRAC_LSB, 8) << 32) |
                 (plk_arg_get(arg, ARG_METRIC_LSB, 16) << 48);
    row->count = 0;
    return 0;
  }
  if (kind == PLK_TOK_DATA) {
    if (plk_arg_get(arg, ARG_PRESENT_BIT, 1) && row->count < plk_cfg.max_payload)
      row->llrs[row->count++] = (int8_t)plk_arg_get(arg, ARG_LLR_LSB, 8);
    return 0;
  }
  if (kind != PLK_TOK_CLOSE) return 0;

  /* Assemble the header and the packed LLR words */
  {
    struct out_record *rec;
    int32_t words = 4 + (row->count + 7) / 8;
    if (out_count == out_size) {
      out_size = out_size ? 2 * out_size : 256;
      out_records = realloc(out_records, (size_t)out_size * sizeof *out_records);
    }
    rec = &out_records[out_count++];
    rec->words = words;
    rec->data = calloc((size_t)words, sizeof(uint64_t));
    rec->data[0] = row->start_word0 | (plk_arg_get(arg, ARG_STATUS_LSB, 8) << 16) |
                   ((uint64_t)row->count << 32) | (plk_arg_get(arg, ARG_SNR_LSB, 16) << 48);
    rec->data[1] = plk_arg_get(arg, ARG_TS_LSB, 64);
    rec->data[2] = plk_arg_get(arg, ARG_FEST_LSB, 32) | (plk_arg_get(arg, ARG_REST_LSB, 32) << 32);
    rec->data[3] = row->word3;
    for (int32_t k = 0; k < row->count; k++)
      rec->data[4 + k / 8] |= (uint64_t)(uint8_t)row->llrs[k] << (8 * (k % 8));
  }
  return 1;
}

int32_t plk_out_rec_count(void) { return out_count; }

int32_t plk_out_rec_words(int32_t record) {
  if (record < 0 || record >= out_count) return plk_fail("no record %d", record);
  return out_records[record].words;
}

uint64_t plk_out_rec_word(int32_t record, int32_t word) {
  if (record < 0 || record >= out_count || word < 0 || word >= out_records[record].words) return 0;
  return out_records[record].data[word];
}

/* tkeep of a record word */
int32_t plk_out_rec_keep(int32_t record, int32_t word) {
  int32_t count, last;
  if (record < 0 || record >= out_count) return 0;
  count = (int32_t)((out_records[record].data[0] >> 32) & 0xffff);
  last = out_records[record].words - 1;
  if (word != last || word < 4 || count % 8 == 0) return 0xff;
  return (1 << (count % 8)) - 1;
}
