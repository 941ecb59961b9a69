// Pilot, interpolator and soft-bit stages

plk_pil #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_pil (
    .clk(clk),
    .rst_n(rst_n),
    .tim_tok_valid(pil_in_valid),
    .tim_tok(pil_in_tok),
    .pil_tok_valid(pil_tok_valid),
    .pil_tok(pil_tok),
    .pil_upd_valid(pil_upd_valid),
    .pil_upd_id(pil_upd_id),
    .pil_upd_frame(pil_upd_frame),
    .pil_upd_freq(pil_upd_freq),
    .pil_upd_rate(pil_upd_rate),
    .pil_end_valid(pil_end_valid),
    .pil_end_id(pil_end_id),
    .pil_end_frame(pil_end_frame),
    .pil_end_code(pil_end_code)
);

plk_cpi #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_cpi (
    .clk(clk),
    .rst_n(rst_n),
    .pil_tok_valid(pil_tok_valid),
    .pil_tok(pil_tok),
    .cpi_tok_valid(cpi_tok_valid),
    .cpi_tok(cpi_tok)
);

plk_llr #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_llr (
    .clk(clk),
    .rst_n(rst_n),
    .cpi_tok_valid(cpi_tok_valid),
    .cpi_tok(cpi_tok),
    .llr_tok_valid(llr_tok_valid),
    .llr_tok(llr_tok)
);
