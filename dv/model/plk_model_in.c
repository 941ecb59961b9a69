/* Ingest DC removal and frame-end time model */

#include "plk_model_int.h"

#define RUN_TIMES 16

static int32_t dc_acc[2];
static int32_t run_ends;
static uint64_t run_time;

void plk_in_reset(void) {
  run_ends = 0;
  run_time = 0;
  plk_dc_reset();
}

/*
 * Time of an entry. A sample written normally ends the run of lost samples. The first 16 frame ends of a
 * run keep their own arrival time, and every later one takes the time of the 16th.
 */
uint64_t plk_in_stamp(int32_t lost, int32_t frame_end, uint64_t time_base) {
  if (!lost) {
    run_ends = 0;
    return time_base;
  }
  if (!frame_end) return time_base;
  run_ends++;
  if (run_ends <= RUN_TIMES) run_time = time_base;
  return run_time;
}

void plk_dc_reset(void) {
  dc_acc[0] = 0;
  dc_acc[1] = 0;
}

static int32_t dc_component(int32_t *acc, int32_t x, int32_t shift) {
  int32_t estimate = *acc >> shift;
  int32_t d = x - estimate;
  int32_t y = plk_sat(d, 16);
  *acc += d;
  return y;
}

uint32_t plk_dc_step(uint32_t sample, int32_t shift, int32_t bypass) {
  int32_t re, im;

  /* Hold the loop at zero while bypassed */
  if (bypass) {
    plk_dc_reset();
    return sample;
  }
  if (shift < 4 || shift > 15) {
    plk_fail("DC shift %d out of range", shift);
    return sample;
  }
  re = dc_component(&dc_acc[0], plk_iq_re(sample), shift);
  im = dc_component(&dc_acc[1], plk_iq_im(sample), shift);
  return plk_pack_iq(re, im);
}

int32_t plk_dc_accumulator(int32_t component) { return dc_acc[component ? 1 : 0]; }
