/* Parts of the model still to be written */

#include "plk_model_int.h"

#define NOT_YET(what) plk_fail("%s is not modelled", what)

void plk_block_reset(void) {}
int32_t plk_block_event(uint32_t frame, int32_t kind, uint32_t arg0, uint32_t arg1,
                        uint32_t arg2) {
  (void)frame;
  (void)kind;
  (void)arg0;
  (void)arg1;
  (void)arg2;
  return NOT_YET("block");
}
int32_t plk_block_push(uint32_t sample, uint64_t time_base) {
  (void)sample;
  (void)time_base;
  return NOT_YET("block");
}
int32_t plk_block_finish(void) { return NOT_YET("block"); }
uint32_t plk_block_counter(int32_t which) {
  (void)which;
  return 0;
}
int32_t plk_rec_count(void) { return 0; }
int32_t plk_rec_words(int32_t record) {
  (void)record;
  return NOT_YET("block");
}
uint64_t plk_rec_word(int32_t record, int32_t word) {
  (void)record;
  (void)word;
  return 0;
}
int32_t plk_rec_llr_count(int32_t record) {
  (void)record;
  return NOT_YET("block");
}
int32_t plk_rec_llr(int32_t record, int32_t index) {
  (void)record;
  (void)index;
  return 0;
}
int32_t plk_rec_find(int32_t channel, uint32_t tsync_frame) {
  (void)channel;
  (void)tsync_frame;
  return NOT_YET("block");
}
