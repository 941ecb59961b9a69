/* Pilot, carrier interpolation and LLR stage models */

#include <string.h>

#include "plk_model_chain.h"

void plk_pil_reset(void) {}
void plk_cpi_reset(void) {}
void plk_llr_reset(void) {}

int32_t plk_pil_token(const struct plk_tok *in, struct plk_tok *out) {
  *out = *in;
  return 1;
}

int32_t plk_cpi_token(const struct plk_tok *in, struct plk_tok *out) {
  *out = *in;
  return 1;
}

int32_t plk_llr_token(const struct plk_tok *in, struct plk_tok *out) {
  *out = *in;
  return 1;
}
