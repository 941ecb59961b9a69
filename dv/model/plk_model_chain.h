/* Demodulation chain internals */

#ifndef PLK_MODEL_CHAIN_H
#define PLK_MODEL_CHAIN_H

#include "plk_model_int.h"

/* Argument bit positions from plk_defs.vh */
#define ARG_CFG_LSB 0
#define ARG_EPOCH_LSB 64
#define ARG_TFRAC_LSB 72
#define ARG_FREQ_LSB 80
#define ARG_METRIC_LSB 112
#define ARG_TSYNC_LSB 128
#define ARG_SMP_LSB 0
#define ARG_PRESENT_BIT 32
#define ARG_SYMIDX_LSB 33
#define ARG_LLR_LSB 0
#define ARG_STATUS_LSB 0
#define ARG_TS_LSB 8
#define ARG_FEST_LSB 72
#define ARG_REST_LSB 104
#define ARG_SNR_LSB 136

struct plk_tok {
  int32_t kind;
  int32_t id;
  int32_t channel;
  uint32_t frame;
  uint32_t arg[PLK_ARG_WORDS];
};

#define PLK_STAGE_MAX_OUT 1200

uint64_t plk_arg_get(const uint32_t *arg, int32_t lsb, int32_t width);
void plk_arg_set(uint32_t *arg, int32_t lsb, int32_t width, uint64_t value);
void plk_tok_unpack(const uint32_t *words, struct plk_tok *tok);
void plk_tok_pack(const struct plk_tok *tok, uint32_t *words);

typedef int32_t (*plk_stage_fn)(const struct plk_tok *in, struct plk_tok *out);

int32_t plk_rot_token(const struct plk_tok *in, struct plk_tok *out);
int32_t plk_mf_token(const struct plk_tok *in, struct plk_tok *out);
int32_t plk_tim_token(const struct plk_tok *in, struct plk_tok *out);
int32_t plk_pil_token(const struct plk_tok *in, struct plk_tok *out);
int32_t plk_cpi_token(const struct plk_tok *in, struct plk_tok *out);
int32_t plk_llr_token(const struct plk_tok *in, struct plk_tok *out);

void plk_rot_reset(void);
void plk_mf_reset(void);
void plk_tim_reset(void);
void plk_pil_reset(void);
void plk_cpi_reset(void);
void plk_llr_reset(void);

/* Feedback raised by plk_pil while a token is processed */
void plk_chain_note_update(int32_t id, uint32_t frame, int32_t freq, int32_t rate);
void plk_chain_clear_logs(void);
void plk_chain_note_end(int32_t id, uint32_t frame, int32_t code);

#endif
