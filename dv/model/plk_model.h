/* Polokwane-RX reference model */

#ifndef PLK_MODEL_H
#define PLK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Build parameters */
#define PLK_NUM_TAPS 12
#define PLK_CHIRP_N 512
#define PLK_MAX_NUM_CH 32
#define PLK_MAX_NUM_CTX 64
#define PLK_ARG_WORDS 5
#define PLK_TOK_WORDS 7

/* Token types */
#define PLK_TOK_NONE 0
#define PLK_TOK_START 1
#define PLK_TOK_DATA 2
#define PLK_TOK_CLOSE 3

/* Chain stages */
#define PLK_STAGE_ROT 0
#define PLK_STAGE_MF 1
#define PLK_STAGE_TIM 2
#define PLK_STAGE_PIL 3
#define PLK_STAGE_CPI 4
#define PLK_STAGE_LLR 5
#define PLK_NUM_STAGES 6

/* Register events for the block model, with their arguments */
#define PLK_EV_SHADOW 0    /* channel, SHADOW_CFG, SHADOW_SYNC */
#define PLK_EV_COMMIT 1    /* channel set */
#define PLK_EV_CH_ENABLE 2 /* CH_ENABLE */
#define PLK_EV_CTRL 3      /* CTRL */
#define PLK_EV_COEF 4      /* coefficient index, value */
#define PLK_EV_SWAP 5      /* none */
#define PLK_EV_THRESH 6    /* pre, detection and confirmation thresholds */

/* Block counters */
#define PLK_CNT_CONFIRM 0
#define PLK_CNT_DROP 1
#define PLK_CNT_DUPLICATE 2
#define PLK_CNT_RING_TRUNC 3
#define PLK_CNT_RECORD 4
#define PLK_CNT_OVERRUN 5
#define PLK_CNT_COMMIT 6
#define PLK_CNT_ABORT 7
#define PLK_NUM_CNT 8

/*
 * Setup and diagnostics. A function that fails returns a negative value
 * and leaves its reason for plk_model_error().
 */
int32_t plk_model_config(int32_t num_ch, int32_t num_ctx, int32_t acq_n,
                         int32_t max_pilot_spacing, int32_t max_payload);
const char *plk_model_error(void);
void plk_model_verbose(int32_t level);

/* Deterministic random numbers */
void plk_rng_seed(uint64_t seed);
uint64_t plk_rng_u64(void);
double plk_rng_uniform(void);
double plk_rng_gauss(void);

/* Prototype filter for the filter bank */
int32_t plk_coef_design(int32_t variant);
int32_t plk_coef(int32_t index);

/*
 * Burst scene. Times are in input samples at NUM_CH x 320 ksps from the
 * first generated sample, start is the first sample of the preamble and
 * may be fractional, offset_hz is relative to the channel centre, and
 * amplitude and sigma (per rail) are in input LSB. A burst keeps its
 * format from the channel defaults until plk_burst_format is called.
 */
void plk_scene_clear(uint64_t seed);
void plk_scene_noise(double sigma);
int32_t plk_scene_burst(int32_t channel, double offset_hz, double rate_hz_s,
                        double start, double amplitude);
int32_t plk_scene_burst_abs(double freq_hz, double rate_hz_s, double start,
                            double amplitude);
int32_t plk_scene_chirp(int32_t channel, double offset_hz, double start,
                        double amplitude, int32_t count);
int32_t plk_burst_format(int32_t burst, int32_t rate_code, int32_t rolloff,
                         int32_t pilot_len, int32_t pilot_spacing,
                         int32_t payload_len, uint32_t sync_word);
int32_t plk_burst_cfg(int32_t burst, uint32_t cfg, uint32_t sync_word);
int32_t plk_burst_phase(int32_t burst, double theta0);
int32_t plk_burst_clock(int32_t burst, double ppm);
int32_t plk_burst_payload_seed(int32_t burst, uint64_t seed);
int32_t plk_burst_payload_bit(int32_t burst, int32_t index, int32_t value);
int32_t plk_burst_get_bit(int32_t burst, int32_t index);
int32_t plk_burst_symbols(int32_t burst);
double plk_burst_tsync(int32_t burst);
double plk_snr_amplitude(double snr_db, double sigma);
uint32_t plk_scene_sample(uint64_t index);
uint32_t plk_scene_next(void);

/* Ingest DC removal */
void plk_dc_reset(void);
void plk_in_reset(void);
uint64_t plk_in_stamp(int32_t lost, int32_t frame_end, uint64_t time_base);
uint32_t plk_dc_step(uint32_t sample, int32_t shift, int32_t bypass);
int32_t plk_dc_accumulator(int32_t component);

/* Filter bank, one frame per NUM_CH/2 pushed samples */
void plk_chz_reset(void);
int32_t plk_chz_coef_write(int32_t index, int32_t value);
int32_t plk_chz_swap(void);
int32_t plk_chz_push(uint32_t sample);
uint32_t plk_chz_out(int32_t channel);
uint32_t plk_chz_frame(void);
int32_t plk_chz_swap_count(void);
int32_t plk_chz_swap_pending(void);

/* Acquisition, fed one frame of NUM_CH channel samples at a time */
void plk_acq_reset(void);
void plk_acq_thresholds(int32_t pre, int32_t det, int32_t conf);
void plk_acq_channel_enable(uint32_t mask);
int32_t plk_acq_push_frame_sample(int32_t channel, uint32_t sample);
int32_t plk_acq_end_frame(void);
int32_t plk_acq_conf_count(void);
int32_t plk_acq_conf_get(int32_t index, int32_t *channel, uint32_t *tsync_frame,
                         int32_t *tsync_frac, int32_t *freq, int32_t *metric);
int32_t plk_acq_conf_disabled(int32_t index);
int32_t plk_acq_dup_count(void);
int32_t plk_acq_discard_count(void);
int32_t plk_acq_chirp(int32_t index, int32_t imag);
int32_t plk_acq_twiddle(int32_t index, int32_t imag);

/* Demodulation chain tables */
int32_t plk_rot_sine(int32_t index);
int32_t plk_tim_angle(int64_t re, int64_t im);
int32_t plk_llr_table(int32_t which, int32_t index);

/* Demodulation chain, one token at a time */
void plk_chain_reset(void);
int32_t plk_stage_push(int32_t stage, int32_t kind, int32_t id, int32_t channel,
                       uint32_t frame, const uint32_t *arg);
int32_t plk_chain_push(int32_t kind, int32_t id, int32_t channel,
                       uint32_t frame, const uint32_t *arg);
int32_t plk_stage_out_count(int32_t stage);
int32_t plk_stage_out_get(int32_t stage, int32_t index, int32_t *kind,
                          int32_t *id, int32_t *channel, uint32_t *frame,
                          uint32_t *arg);
void plk_stage_out_clear(int32_t stage);

/* Same, with a token packed as in plk_defs.vh (TOK_W bits in 7 words) */
int32_t plk_stage_push_tok(int32_t stage, const uint32_t *token);
int32_t plk_chain_push_tok(const uint32_t *token);
int32_t plk_stage_out_tok(int32_t stage, int32_t index, uint32_t *token);
int32_t plk_rot_update(int32_t id, uint32_t frame, int32_t freq, int32_t rate);
int32_t plk_upd_count(void);
int32_t plk_upd_get(int32_t index, int32_t *id, uint32_t *frame, int32_t *freq,
                    int32_t *rate);
int32_t plk_end_count(void);
int32_t plk_end_get(int32_t index, int32_t *id, uint32_t *frame,
                    int32_t *code);

/* Record assembly from plk_llr tokens */
void plk_out_reset(void);
int32_t plk_out_push(int32_t kind, int32_t id, int32_t channel, uint32_t frame,
                     const uint32_t *arg);
int32_t plk_out_rec_count(void);
int32_t plk_out_rec_words(int32_t record);
uint64_t plk_out_rec_word(int32_t record, int32_t word);
int32_t plk_out_rec_keep(int32_t record, int32_t word);

/*
 * Whole block. An event takes effect before the next sample pushed while
 * its frame is being filled, that is while FRAME reads one less. Only
 * closed records are listed, in the order the model closes them, which
 * need not be the order at m_axis.
 */
void plk_block_reset(void);
int32_t plk_block_event(uint32_t frame, int32_t kind, uint32_t arg0,
                        uint32_t arg1, uint32_t arg2);
int32_t plk_block_push(uint32_t sample, uint64_t time_base);
int32_t plk_block_overrun(uint64_t time_base);
int32_t plk_block_finish(void);
uint32_t plk_block_frame(void);
uint32_t plk_block_counter(int32_t which);
int32_t plk_rec_count(void);
int32_t plk_rec_words(int32_t record);
uint64_t plk_rec_word(int32_t record, int32_t word);
int32_t plk_rec_llr_count(int32_t record);
int32_t plk_rec_llr(int32_t record, int32_t index);
int32_t plk_rec_find(int32_t channel, uint32_t tsync_frame);
int32_t plk_rec_closed(int32_t record);
uint32_t plk_rec_end_frame(int32_t record);
int32_t plk_rec_alt_status(int32_t record);
int32_t plk_rec_cut_count(int32_t record, uint32_t end_frame);

#ifdef __cplusplus
}
#endif

#endif
