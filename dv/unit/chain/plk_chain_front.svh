// Rotator, matched filter and timing stages

plk_rot #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_rot (
    .clk(clk),
    .rst_n(rst_n),
    .chz_tok_valid(chz_tok_valid),
    .chz_tok(chz_tok),
    .pil_upd_valid(pil_upd_valid),
    .pil_upd_id(pil_upd_id),
    .pil_upd_frame(pil_upd_frame),
    .pil_upd_freq(pil_upd_freq),
    .pil_upd_rate(pil_upd_rate),
    .rot_tok_valid(rot_tok_valid),
    .rot_tok(rot_tok)
);

plk_mf #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_mf (
    .clk(clk),
    .rst_n(rst_n),
    .rot_tok_valid(rot_tok_valid),
    .rot_tok(rot_tok),
    .mf_tok_valid(mf_tok_valid),
    .mf_tok(mf_tok)
);

plk_tim #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_tim (
    .clk(clk),
    .rst_n(rst_n),
    .mf_tok_valid(mf_tok_valid),
    .mf_tok(mf_tok),
    .tim_tok_valid(tim_tok_valid),
    .tim_tok(tim_tok)
);
