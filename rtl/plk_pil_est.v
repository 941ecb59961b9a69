// Pilot phase, frequency and rate estimation

module plk_pil_est (
    clk,
    rst_n,
    in_valid,
    in_tok,
    in_block,
    in_blk,
    in_len,
    in_plen,
    in_decide,
    in_code,
    in_rate,
    in_pl16,
    in_interp,
    in_f0,
    in_ftok,
    in_phic,
    in_pi,
    in_pq,
    in_e,
    in_si,
    in_sq,
    in_qi,
    in_qq,
    pend_wr,
    pend_wr_ctx,
    pend_wr_data,
    pil_tok_valid,
    pil_tok,
    pil_upd_valid,
    pil_upd_id,
    pil_upd_frame,
    pil_upd_freq,
    pil_upd_rate,
    pil_end_valid,
    pil_end_id,
    pil_end_frame,
    pil_end_code
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  /* verilator lint_off UNUSEDPARAM */
  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "plk_bitlen.vh"

  localparam PW = 21;
  localparam E_W = 28;
  localparam SW = 56;
  localparam BLK_W = 8;
  localparam LEN_W = 10;
  localparam PSI_W = 32;
  localparam NU_W = 24;
  localparam CURV_W = 20;
  localparam M_W = 24;
  localparam PEND_W = FRAME_W + FREQ_W + RATE_W;
  localparam BROW_W = PSI_W + NU_W + M_W + E_W + 1 + FREQ_W + RATE_W + 1;

  // Rate limit, 1 kHz/s in rotator units, and the widest smoothing shift
  localparam signed [RATE_W+1:0] RATE_MAX = 34'sd687194;
  localparam signed [RATE_W+1:0] RATE_MIN = -34'sd687194;
  localparam G_W = 4;
  localparam LOW_W = 15;

  // Squared pilot magnitude and the block noise energy in its scale
  localparam MSQ_W = 2 * M_W;
  localparam NOISE_W = MSQ_W + 2;

  // Delay from the CORDIC inputs to its outputs
  localparam CORDIC_LAT = 17;

  // Reciprocals of the sync-word spacing, REC[20] and REC[24]
  localparam [21:0] REC_D0_PL8 = 22'd104858;
  localparam [21:0] REC_D0_PL16 = 22'd87381;

  // Side band slots, written at e0. The early part is read up to q12 and the
  // late part at q13.
  localparam SLOT_W = 4;
  localparam EARLY_SLOT_W = 3;
  localparam EARLY_SLOTS = 1 << EARLY_SLOT_W;
  localparam RES_SLOT_W = 2;
  localparam RES_SLOTS = 1 << RES_SLOT_W;

  // Internal argument fields towards plk_cpi
  localparam A_PHS_LSB = 35;
  localparam A_NU_LSB = 51;
  localparam A_CURV_LSB = 75;
  localparam A_MSUM_LSB = 95;
  localparam A_ESUM_LSB = 119;

  input clk;
  input rst_n;

  input in_valid;
  input [TOK_W-1:0] in_tok;
  input in_block;
  input [BLK_W-1:0] in_blk;
  input [LEN_W-1:0] in_len;
  input [LEN_W-1:0] in_plen;
  input in_decide;
  input [END_CODE_W-1:0] in_code;
  input [CFG_RATE_W-1:0] in_rate;
  input in_pl16;
  input in_interp;
  input [FREQ_W-1:0] in_f0;
  input [FREQ_W-1:0] in_ftok;
  input [15:0] in_phic;
  input signed [PW-1:0] in_pi;
  input signed [PW-1:0] in_pq;
  input [E_W-1:0] in_e;
  input signed [SW-1:0] in_si;
  input signed [SW-1:0] in_sq;
  input signed [32:0] in_qi;
  input signed [32:0] in_qq;

  output pend_wr;
  output [CTX_W-1:0] pend_wr_ctx;
  output [PEND_W-1:0] pend_wr_data;

  output reg pil_tok_valid;
  output reg [TOK_W-1:0] pil_tok;

  output reg pil_upd_valid;
  output reg [ID_W-1:0] pil_upd_id;
  output reg [FRAME_W-1:0] pil_upd_frame;
  output reg [FREQ_W-1:0] pil_upd_freq;
  output reg [RATE_W-1:0] pil_upd_rate;

  output reg pil_end_valid;
  output reg [ID_W-1:0] pil_end_id;
  output reg [FRAME_W-1:0] pil_end_frame;
  output reg [END_CODE_W-1:0] pil_end_code;

  // Side band carried past the CORDIC
  localparam EARLY_W = CTX_W + BLK_W + 2 * LEN_W + CFG_RATE_W + 1 + FREQ_W + 16 + 1 + E_W;
  localparam LATE_W = TOK_W + 1 + BLK_W + 1 + END_CODE_W + CFG_RATE_W + 1 + FREQ_W + E_W;

  // ---------------------------------------------------------------------
  // Stage e0: choose and scale the frequency vector
  // ---------------------------------------------------------------------

  reg e0_valid;
  reg [SLOT_W-1:0] e0_slot;
  reg [SLOT_W-1:0] slot_next;
  reg signed [PW-1:0] e0_pi;
  reg signed [PW-1:0] e0_pq;
  reg signed [SW-1:0] e0_bi;
  reg signed [SW-1:0] e0_bq;

  wire in_zero = (in_si == {SW{1'b0}}) && (in_sq == {SW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid  <= 1'b0;
      slot_next <= {SLOT_W{1'b0}};
    end else begin
      e0_valid <= in_valid;
      if (in_valid) slot_next <= slot_next + {{(SLOT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Park the side band until it is needed. Tokens come at least TOKEN_GAP cycles
  // apart and q12 reads an early slot 30 cycles after e0, so eight early slots
  // are never overwritten too soon. A longer estimator needs more slots.
  reg [EARLY_W-1:0] early_slot[0:EARLY_SLOTS-1];
  wire [LATE_W-1:0] q13_late;
  wire late_rd;
  wire [SLOT_W-1:0] late_raddr;

  plk_ram_1r1w #(
      .WIDTH(LATE_W),
      .DEPTH(1 << SLOT_W)
  ) u_late (
      .clk  (clk),
      .wen  (in_valid),
      .waddr(slot_next),
      .wdata({in_e, in_f0, in_interp, in_rate, in_code, in_decide, in_blk, in_block, in_tok}),
      .ren  (late_rd),
      .raddr(late_raddr),
      .rdata(q13_late)
  );

  // Early side band of a stage
  function automatic [EARLY_W-1:0] early_at;
    input [EARLY_SLOT_W-1:0] slot;
    begin
      early_at = early_slot[slot];
    end
  endfunction

  always @(posedge clk) begin
    e0_slot <= slot_next;
    if (in_valid)
      early_slot[slot_next[EARLY_SLOT_W-1:0]] <= {
        in_e,
        in_zero,
        in_phic,
        in_ftok,
        in_pl16,
        in_rate,
        in_plen,
        in_len,
        in_blk,
        in_tok[TOK_ID_LSB+:CTX_W]
      };
    e0_pi <= in_pi;
    e0_pq <= in_pq;
    if (in_blk == {BLK_W{1'b0}}) begin
      e0_bi <= {{(SW - 33) {in_qi[32]}}, in_qi};
      e0_bq <= {{(SW - 33) {in_qq[32]}}, in_qq};
    end else begin
      e0_bi <= in_si;
      e0_bq <= in_sq;
    end
  end

  wire [SW-1:0] e0_bi_mag = e0_bi[SW-1] ? ~e0_bi : e0_bi;
  wire [SW-1:0] e0_bq_mag = e0_bq[SW-1] ? ~e0_bq : e0_bq;
  wire [6:0] e0_blen = bitlen({{(64 - SW) {1'b0}}, e0_bi_mag | e0_bq_mag});
  wire [6:0] e0_bshift = (e0_blen > 7'd23) ? e0_blen - 7'd23 : 7'd0;
  /* verilator lint_off UNUSEDSIGNAL */
  // The scaled vector fits in 24 bits
  wire signed [SW-1:0] e0_bi_s = e0_bi >>> e0_bshift;
  wire signed [SW-1:0] e0_bq_s = e0_bq >>> e0_bshift;
  /* verilator lint_on UNUSEDSIGNAL */

  // CORDIC inputs
  reg signed [23:0] e1_ai;
  reg signed [23:0] e1_aq;
  reg signed [23:0] e1_bi;
  reg signed [23:0] e1_bq;

  always @(posedge clk) begin
    e1_ai <= {{(24 - PW) {e0_pi[PW-1]}}, e0_pi};
    e1_aq <= {{(24 - PW) {e0_pq[PW-1]}}, e0_pq};
    e1_bi <= e0_bi_s[23:0];
    e1_bq <= e0_bq_s[23:0];
  end

  wire [15:0] cordic_a_angle;
  /* verilator lint_off UNUSEDSIGNAL */
  // The pilot magnitude fits in 24 bits and the frequency magnitude is not needed
  wire [25:0] cordic_a_mag;
  wire [15:0] cordic_b_angle;
  wire [25:0] cordic_b_mag;
  /* verilator lint_on UNUSEDSIGNAL */

  plk_pil_cordic u_cordic_pilot (
      .clk(clk),
      .x_in(e1_ai),
      .y_in(e1_aq),
      .angle(cordic_a_angle),
      .magnitude(cordic_a_mag)
  );

  plk_pil_cordic u_cordic_freq (
      .clk(clk),
      .x_in(e1_bi),
      .y_in(e1_bq),
      .angle(cordic_b_angle),
      .magnitude(cordic_b_mag)
  );

  // Carry the slot number alongside
  reg [SLOT_W-1:0] slot_q[0:CORDIC_LAT];
  reg [CORDIC_LAT:0] side_valid_q;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) side_valid_q <= {(CORDIC_LAT + 1) {1'b0}};
    else side_valid_q <= {side_valid_q[CORDIC_LAT-1:0], e0_valid};
  end

  always @(posedge clk) begin
    slot_q[0] <= e0_slot;
    for (k = 1; k <= CORDIC_LAT; k = k + 1) slot_q[k] <= slot_q[k-1];
  end

  // ---------------------------------------------------------------------
  // Stage q0: CORDIC results, block row read
  // ---------------------------------------------------------------------

  wire q0_valid = side_valid_q[CORDIC_LAT];
  wire [SLOT_W-1:0] q0_slot = slot_q[CORDIC_LAT];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the context id is needed here
  wire [EARLY_W-1:0] q0_early = early_at(q0_slot[EARLY_SLOT_W-1:0]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CTX_W-1:0] q0_ctx = q0_early[0+:CTX_W];

  wire brow_wr;
  wire [CTX_W-1:0] brow_wr_ctx;
  wire [BROW_W-1:0] brow_wdata;
  wire [BROW_W-1:0] brow_rdata;

  plk_ram_1r1w #(
      .WIDTH(BROW_W),
      .DEPTH(NUM_CTX)
  ) u_brow (
      .clk  (clk),
      .wen  (brow_wr),
      .waddr(brow_wr_ctx),
      .wdata(brow_wdata),
      .ren  (q0_valid),
      .raddr(q0_ctx),
      .rdata(brow_rdata)
  );

  reg q1_valid;
  reg [SLOT_W-1:0] q1_slot;
  reg [15:0] q1_theta;
  reg [M_W-1:0] q1_mag;
  reg [15:0] q1_beta;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) q1_valid <= 1'b0;
    else q1_valid <= q0_valid;
  end

  always @(posedge clk) begin
    q1_slot  <= q0_slot;
    q1_theta <= cordic_a_angle;
    q1_mag   <= cordic_a_mag[M_W-1:0];
    q1_beta  <= cordic_b_angle;
  end

  // ---------------------------------------------------------------------
  // Stage q1: prediction and table lookups
  // ---------------------------------------------------------------------

  wire [EARLY_W-1:0] q1_early = early_at(q1_slot[EARLY_SLOT_W-1:0]);
  /* verilator lint_off UNUSEDSIGNAL */
  // The context id is used at q0
  wire [CTX_W-1:0] q1_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BLK_W-1:0] q1_blk;
  wire [LEN_W-1:0] q1_len;
  wire [LEN_W-1:0] q1_plen;
  wire [CFG_RATE_W-1:0] q1_rate;
  wire q1_pl16;
  wire [FREQ_W-1:0] q1_ftok;
  wire [15:0] q1_phic;
  wire q1_zero;
  /* verilator lint_off UNUSEDSIGNAL */
  // The block energy is used at q5
  wire [E_W-1:0] q1_e;
  /* verilator lint_on UNUSEDSIGNAL */

  assign {q1_e, q1_zero, q1_phic, q1_ftok, q1_pl16, q1_rate, q1_plen, q1_len, q1_blk, q1_ctx} = q1_early;


  wire [10:0] q1_pl = q1_pl16 ? 11'd16 : 11'd8;
  wire [10:0] q1_delta = {1'b0, q1_len} + q1_pl;
  wire [10:0] q1_delta_prev = {1'b0, q1_plen} + q1_pl;
  wire [10:0] q1_delta_sum = q1_delta + q1_delta_prev;
  wire [21:0] q1_rec_d0 = q1_pl16 ? REC_D0_PL16 : REC_D0_PL8;
  wire [15:0] q1_w = q1_theta + q1_phic;
  wire signed [31:0] q1_nu_sq = q1_zero ? 32'sd0 : {{12{q1_beta[15]}}, q1_beta, 4'd0};
  wire [2:0] q1_fshift = 3'd6 - {1'b0, q1_rate};
  wire signed [31:0] q1_nu_pred = ($signed(q1_ftok) >>> q1_fshift) + q1_nu_sq;

  // Share one reciprocal table, Delta in q1 and the spacing sum in q2. Tokens
  // come at least TOKEN_GAP cycles apart, so the two stages never hold a token
  // in the same cycle.
  reg q2_valid;
  reg [10:0] q2_delta_sum;
  wire [21:0] rec_value;

  plk_pil_rec u_rec (
      .index(q2_valid ? q2_delta_sum : q1_delta),
      .value(rec_value)
  );

  reg [SLOT_W-1:0] q2_slot;
  reg [15:0] q2_w;
  reg [M_W-1:0] q2_mag;
  reg [BROW_W-1:0] q2_brow;
  reg signed [31:0] q2_mul1_a;
  reg signed [23:0] q2_mul1_b;
  reg [21:0] q2_rec_delta;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) q2_valid <= 1'b0;
    else q2_valid <= q1_valid;
  end

  always @(posedge clk) begin
    q2_slot <= q1_slot;
    q2_w <= q1_w;
    q2_mag <= q1_mag;
    q2_brow <= brow_rdata;
    q2_delta_sum <= q1_delta_sum;
    q2_rec_delta <= rec_value;
    if (q1_blk == {BLK_W{1'b0}}) begin
      q2_mul1_a <= {{16{q1_beta[15]}}, q1_beta};
      q2_mul1_b <= {2'b00, q1_rec_d0};
    end else begin
      q2_mul1_a <= q1_nu_pred;
      q2_mul1_b <= {13'd0, q1_delta};
    end
  end

  // ---------------------------------------------------------------------
  // Stages q2 to q13: three two-stage products, each followed by a
  // rounding stage and a stage that uses the rounded value
  // ---------------------------------------------------------------------

  // Block row, magnitude, phase and reciprocal parked from q2 to q13. Four
  // tokens take at least 16 cycles, longer than the 10 cycles a slot is held.
  localparam RES_W = BROW_W + M_W + 16 + 22;
  localparam LAST = 13;

  reg [RES_W-1:0] res_slot[0:RES_SLOTS-1];
  reg [SLOT_W-1:0] carry_slot[3:LAST];
  reg [LAST:3] carry_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) carry_valid <= {(LAST - 2) {1'b0}};
    else carry_valid <= {carry_valid[LAST-1:3], q2_valid};
  end

  always @(posedge clk) begin
    if (q2_valid) res_slot[q2_slot[RES_SLOT_W-1:0]] <= {rec_value, q2_w, q2_mag, q2_brow};
    carry_slot[3] <= q2_slot;
    for (k = 4; k <= LAST; k = k + 1) carry_slot[k] <= carry_slot[k-1];
  end

  // Parked results of a stage

  function automatic [RES_W-1:0] res_at;
    input [RES_SLOT_W-1:0] slot;
    begin
      res_at = res_slot[slot];
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Each stage uses part of the side band and of the parked results
  wire [EARLY_W-1:0] q5_early = early_at(carry_slot[5][EARLY_SLOT_W-1:0]);
  wire [  RES_W-1:0] q5_res = res_at(carry_slot[5][RES_SLOT_W-1:0]);
  wire [EARLY_W-1:0] q8_early = early_at(carry_slot[8][EARLY_SLOT_W-1:0]);
  wire [  RES_W-1:0] q9_res = res_at(carry_slot[9][RES_SLOT_W-1:0]);
  wire [EARLY_W-1:0] q11_early = early_at(carry_slot[11][EARLY_SLOT_W-1:0]);
  wire [EARLY_W-1:0] q12_early = early_at(carry_slot[12][EARLY_SLOT_W-1:0]);
  wire [  RES_W-1:0] q12_res = res_at(carry_slot[12][RES_SLOT_W-1:0]);
  /* verilator lint_on UNUSEDSIGNAL */

  // Read the late side band for q13
  assign late_rd = carry_valid[LAST-1];
  assign late_raddr = carry_slot[LAST-1];

  wire signed [55:0] mul1_p;
  wire signed [55:0] mul2_p;
  wire signed [55:0] mul3_p;

  plk_pil_mul #(
      .AW(32),
      .BW(24)
  ) u_mul1 (
      .clk(clk),
      .a  (q2_mul1_a),
      .b  (q2_mul1_b),
      .p  (mul1_p)
  );

  // Square the pilot magnitude for the energy test
  wire signed [MSQ_W-1:0] mul4_p;

  plk_pil_mul #(
      .AW(M_W),
      .BW(M_W)
  ) u_mul4 (
      .clk(clk),
      .a  (q2_mag),
      .b  (q2_mag),
      .p  (mul4_p)
  );

  // Delta reciprocal for the second product
  reg [21:0] q3_rec_delta;
  reg [21:0] q4_rec_delta;
  reg [21:0] q5_rec_delta;
  always @(posedge clk) begin
    q3_rec_delta <= q2_rec_delta;
    q4_rec_delta <= q3_rec_delta;
    q5_rec_delta <= q4_rec_delta;
  end

  // Round the first product
  /* verilator lint_off UNUSEDSIGNAL */
  // Both rounded products fit their targets
  wire signed [55:0] q4_p1_rnd8 = (mul1_p + 56'sd128) >>> 8;
  wire signed [55:0] q4_p1_rnd13 = (mul1_p + 56'sd4096) >>> 13;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [PSI_W-1:0] q5_step;
  reg signed [NU_W-1:0] q5_nu0;
  always @(posedge clk) begin
    q5_step <= q4_p1_rnd8[PSI_W-1:0];
    q5_nu0  <= q4_p1_rnd13[NU_W-1:0];
  end

  // Scale the block energy to the quiet threshold, 320 x PL x E
  wire [E_W-1:0] q5_e = q5_early[EARLY_W-1-:E_W];
  wire q5_pl16 = q5_early[CTX_W+BLK_W+2*LEN_W+CFG_RATE_W];
  wire [MSQ_W-1:0] q5_e_ext = {{(MSQ_W - E_W) {1'b0}}, q5_e};
  wire [MSQ_W-1:0] q5_ethr = q5_pl16 ? (q5_e_ext << 12) + (q5_e_ext << 10) : (q5_e_ext << 11) + (q5_e_ext << 9);

  reg [MSQ_W-1:0] q5_msq;
  reg [MSQ_W-1:0] q6_msq;
  reg [MSQ_W-1:0] q6_ethr;
  reg q7_quiet;
  reg q8_quiet;

  always @(posedge clk) begin
    q5_msq   <= mul4_p;
    q6_msq   <= q5_msq;
    q6_ethr  <= q5_ethr;
    q7_quiet <= (q6_msq < q6_ethr);
    q8_quiet <= q7_quiet;
  end

  // Form the block noise energy, 694 x PL x E - M^2
  wire [NOISE_W-1:0] q5_e_wide = {{(NOISE_W - E_W) {1'b0}}, q5_e};

  reg [NOISE_W-1:0] q6_e_hi;
  reg [NOISE_W-1:0] q6_e_lo;
  reg q6_pl16;
  reg signed [NOISE_W-1:0] q7_noise;
  reg [MSQ_W-1:0] q7_msq;
  reg q7_pl16;

  always @(posedge clk) begin
    q6_e_hi <= (q5_e_wide << 9) + (q5_e_wide << 7) + (q5_e_wide << 5);
    q6_e_lo <= (q5_e_wide << 4) + (q5_e_wide << 2) + (q5_e_wide << 1);
    q6_pl16 <= q5_pl16;
    if (q6_pl16) q7_noise <= $signed((q6_e_hi << 4) + (q6_e_lo << 4) - {2'b00, q6_msq});
    else q7_noise <= $signed((q6_e_hi << 3) + (q6_e_lo << 3) - {2'b00, q6_msq});
    q7_msq  <= q6_msq;
    q7_pl16 <= q6_pl16;
  end

  // Estimate the pilot SNR in octaves and turn it into a shift offset
  wire [6:0] q7_msq_digits = bitlen({{(64 - MSQ_W) {1'b0}}, q7_msq});
  wire [6:0] q7_noise_digits = bitlen({{(64 - NOISE_W) {1'b0}}, q7_noise});
  wire q7_noise_pos = !q7_noise[NOISE_W-1] && (q7_noise != {NOISE_W{1'b0}});

  reg signed [7:0] q8_snr;
  reg q8_pl16;
  reg signed [7:0] q9_adj;
  reg signed [7:0] q10_adj;
  reg signed [7:0] q11_adj;

  always @(posedge clk) begin
    if (q7_noise_pos) q8_snr <= $signed({1'b0, q7_msq_digits}) - $signed({1'b0, q7_noise_digits});
    else q8_snr <= 8'sd31;
    q8_pl16 <= q7_pl16;
    q9_adj  <= (q8_snr + (q8_pl16 ? -8'sd3 : -8'sd5)) >>> 1;
    q10_adj <= q9_adj;
    q11_adj <= q10_adj;
  end

  // Unwrap the block phase against the prediction
  wire [15:0] q5_w = q5_res[BROW_W+M_W+:16];
  wire [BLK_W-1:0] q5_blk = q5_early[CTX_W+:BLK_W];
  wire signed [PSI_W-1:0] q5_psi_prev = q5_res[0+:PSI_W];
  wire signed [PSI_W-1:0] q5_psi_hat = q5_psi_prev + q5_step;
  wire signed [15:0] q5_err = q5_w - q5_psi_hat[15:0];
  wire signed [PSI_W-1:0] q5_err_ext = {{(PSI_W - 16) {q5_err[15]}}, q5_err};
  wire signed [PSI_W-1:0] q5_psi0 = {{(PSI_W - 16) {q5_w[15]}}, q5_w};
  wire q5_first = (q5_blk == {BLK_W{1'b0}});

  reg [15:0] q6_err;
  reg signed [PSI_W-1:0] q6_psi;
  reg signed [NU_W-1:0] q6_nu0;
  reg signed [31:0] q6_mul2_a;
  reg signed [23:0] q6_mul2_b;

  always @(posedge clk) begin
    q6_err <= q5_err;
    q6_psi <= q5_first ? q5_psi0 : q5_psi_hat + q5_err_ext;
    q6_nu0 <= q5_nu0;
    q6_mul2_a <= q5_step + q5_err_ext;
    q6_mul2_b <= {2'b00, q5_rec_delta};
  end

  plk_pil_mul #(
      .AW(32),
      .BW(24)
  ) u_mul2 (
      .clk(clk),
      .a  (q6_mul2_a),
      .b  (q6_mul2_b),
      .p  (mul2_p)
  );

  reg [15:0] q7_err;
  reg [15:0] q8_err;
  reg signed [PSI_W-1:0] q7_psi;
  reg signed [PSI_W-1:0] q8_psi;
  reg signed [NU_W-1:0] q7_nu0;
  reg signed [NU_W-1:0] q8_nu0;

  always @(posedge clk) begin
    q7_err <= q6_err;
    q8_err <= q7_err;
    q7_psi <= q6_psi;
    q8_psi <= q7_psi;
    q7_nu0 <= q6_nu0;
    q8_nu0 <= q7_nu0;
  end

  // Round and limit the segment frequency
  wire signed [55:0] q8_p2_rnd = (mul2_p + 56'sd4096) >>> 13;
  wire q8_p2_hi = (q8_p2_rnd > 56'sd8388607);
  wire q8_p2_lo = (q8_p2_rnd < -56'sd8388608);
  wire [BLK_W-1:0] q8_blk = q8_early[CTX_W+:BLK_W];
  wire signed [15:0] q8_err_s = q8_err;

  reg signed [NU_W-1:0] q9_nu;
  reg signed [PSI_W-1:0] q9_psi;
  reg q9_bad;

  always @(posedge clk) begin
    if (q8_blk == {BLK_W{1'b0}}) q9_nu <= q8_nu0;
    else if (q8_p2_hi) q9_nu <= 24'sh7FFFFF;
    else if (q8_p2_lo) q9_nu <= 24'sh800000;
    else q9_nu <= q8_p2_rnd[NU_W-1:0];
    q9_psi <= q8_psi;
    q9_bad <= (q8_err_s > 16'sd16384) || (q8_err_s < -16'sd16384) || q8_quiet;
  end

  // Frequency change for the curvature and the rate
  wire signed [NU_W-1:0] q9_nu_prev = q9_res[PSI_W+:NU_W];
  wire signed [NU_W:0] q9_dnu = {q9_nu[NU_W-1], q9_nu} - {q9_nu_prev[NU_W-1], q9_nu_prev};
  wire [21:0] q9_rec_sum = q9_res[BROW_W+M_W+16+:22];

  reg signed [NU_W-1:0] q10_nu;
  reg signed [PSI_W-1:0] q10_psi;
  reg q10_bad;
  reg signed [31:0] q10_mul3_a;
  reg signed [23:0] q10_mul3_b;

  always @(posedge clk) begin
    q10_nu <= q9_nu;
    q10_psi <= q9_psi;
    q10_bad <= q9_bad;
    q10_mul3_a <= {{(32 - NU_W - 1) {q9_dnu[NU_W]}}, q9_dnu};
    q10_mul3_b <= {2'b00, q9_rec_sum};
  end

  plk_pil_mul #(
      .AW(32),
      .BW(24)
  ) u_mul3 (
      .clk(clk),
      .a  (q10_mul3_a),
      .b  (q10_mul3_b),
      .p  (mul3_p)
  );

  reg signed [NU_W-1:0] q11_nu;
  reg signed [NU_W-1:0] q12_nu;
  reg signed [PSI_W-1:0] q11_psi;
  reg signed [PSI_W-1:0] q12_psi;
  reg q11_bad;
  reg q12_bad;

  always @(posedge clk) begin
    q11_nu  <= q10_nu;
    q12_nu  <= q11_nu;
    q11_psi <= q10_psi;
    q12_psi <= q11_psi;
    q11_bad <= q10_bad;
    q12_bad <= q11_bad;
  end

  // Choose the rate smoothing shift from the rate code and the spacing sum
  wire [LEN_W-1:0] q11_len = q11_early[CTX_W+BLK_W+:LEN_W];
  wire [LEN_W-1:0] q11_plen = q11_early[CTX_W+BLK_W+LEN_W+:LEN_W];
  wire [CFG_RATE_W-1:0] q11_rate = q11_early[CTX_W+BLK_W+2*LEN_W+:CFG_RATE_W];
  wire q11_pl16 = q11_early[CTX_W+BLK_W+2*LEN_W+CFG_RATE_W];
  wire [10:0] q11_delta_sum = {1'b0, q11_len} + {1'b0, q11_plen} + (q11_pl16 ? 11'd32 : 11'd16);
  wire [6:0] q11_digits = bitlen({53'd0, q11_delta_sum});
  wire signed [8:0] q11_shift = 9'sd25 - $signed(
      {6'd0, q11_rate, 1'b0}
  ) - $signed(
      {1'b0, q11_digits, 1'b0}
  ) - {q11_adj[7], q11_adj};

  reg [G_W-1:0] q12_g;
  always @(posedge clk) begin
    if (q11_shift < 9'sd1) q12_g <= 4'd1;
    else if (q11_shift > 9'sd15) q12_g <= 4'd15;
    else q12_g <= q11_shift[G_W-1:0];
  end

  // Split the previous rate word at the shift. With the low parts compared in
  // q13, R + ((Rm - R) >> g) becomes (R - (R >> g) - 1) + (Rm >> g) + carry,
  // one add after the measured rate is known.
  wire [BROW_W-1:0] q12_brow = q12_res[0+:BROW_W];
  wire q12_updv = q12_brow[BROW_W-1];
  wire signed [RATE_W-1:0] q12_rlast = q12_brow[BROW_W-2-:RATE_W];
  wire signed [RATE_W+1:0] q12_rprev = q12_updv ? {{2{q12_rlast[RATE_W-1]}}, q12_rlast} : 34'sd0;
  wire signed [RATE_W+1:0] q12_rprev_sh = q12_rprev >>> q12_g;
  wire [LOW_W-1:0] q12_mask = ~({LOW_W{1'b1}} << q12_g);

  reg signed [RATE_W+1:0] q13_rkeep;
  reg [LOW_W-1:0] q13_rlow;
  reg [LOW_W-1:0] q13_mask;
  reg [G_W-1:0] q13_g;

  always @(posedge clk) begin
    q13_rkeep <= q12_rprev - q12_rprev_sh - 34'sd1;
    q13_rlow <= q12_rprev[LOW_W-1:0] & q12_mask;
    q13_mask <= q12_mask;
    q13_g <= q12_g;
  end

  // Round and limit the curvature and the measured rate
  wire [CFG_RATE_W-1:0] q12_rate = q12_early[CTX_W+BLK_W+2*LEN_W+:CFG_RATE_W];
  wire signed [55:0] q12_c_rnd = (mul3_p + 56'sd4096) >>> 13;
  wire q12_c_hi = (q12_c_rnd > 56'sd524287);
  wire q12_c_lo = (q12_c_rnd < -56'sd524288);
  wire [3:0] q12_rshift = {1'b0, q12_rate, 1'b0};
  wire signed [55:0] q12_rhalf = (q12_rate == 2'd0) ? 56'sd0 : (56'sd1 <<< (q12_rshift - 4'd1));
  wire signed [55:0] q12_r_rnd = (mul3_p + q12_rhalf) >>> q12_rshift;
  wire q12_r_hi = (q12_r_rnd > 56'sd2147483647);
  wire q12_r_lo = (q12_r_rnd < -56'sd2147483648);

  reg signed [CURV_W-1:0] q13_c_sat;
  reg signed [RATE_W-1:0] q13_rmeas;
  reg signed [NU_W-1:0] q13_nu;
  reg signed [PSI_W-1:0] q13_psi;
  reg q13_bad;

  always @(posedge clk) begin
    if (q12_c_hi) q13_c_sat <= 20'sh7FFFF;
    else if (q12_c_lo) q13_c_sat <= 20'sh80000;
    else q13_c_sat <= q12_c_rnd[CURV_W-1:0];
    if (q12_r_hi) q13_rmeas <= 32'sh7FFFFFFF;
    else if (q12_r_lo) q13_rmeas <= 32'sh80000000;
    else q13_rmeas <= q12_r_rnd[RATE_W-1:0];
    q13_nu  <= q12_nu;
    q13_psi <= q12_psi;
    q13_bad <= q12_bad;
  end

  wire q13_valid = carry_valid[LAST];
  /* verilator lint_off UNUSEDSIGNAL */
  // The reciprocal and the phase are used earlier
  wire [RES_W-1:0] q13_res = res_at(carry_slot[LAST][RES_SLOT_W-1:0]);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BROW_W-1:0] q13_brow = q13_res[0+:BROW_W];
  wire [M_W-1:0] q13_mag = q13_res[BROW_W+:M_W];

  // ---------------------------------------------------------------------
  // Stage q13: rate, update, row write, output
  // ---------------------------------------------------------------------

  wire [TOK_W-1:0] z_tok;
  wire z_block;
  wire [BLK_W-1:0] z_blk;
  wire z_decide;
  wire [END_CODE_W-1:0] z_code;
  wire [CFG_RATE_W-1:0] z_rate;
  wire z_interp;
  wire [FREQ_W-1:0] z_f0;
  wire [E_W-1:0] z_e;

  assign {z_e, z_f0, z_interp, z_rate, z_code, z_decide, z_blk, z_block, z_tok} = q13_late;

  /* verilator lint_off UNUSEDSIGNAL */
  // The block row is unpacked in full, only part of it is used here
  wire signed [PSI_W-1:0] z_psi_prev;
  wire signed [NU_W-1:0] z_nu_prev;
  wire [M_W-1:0] z_mag_prev;
  wire [E_W-1:0] z_e_prev;
  wire z_lock_prev;
  wire [FREQ_W-1:0] z_flast;
  wire [RATE_W-1:0] z_rlast;
  wire z_updv;

  assign {z_updv, z_rlast, z_flast, z_lock_prev, z_e_prev, z_mag_prev, z_nu_prev, z_psi_prev} =
      /* verilator lint_on UNUSEDSIGNAL */
      q13_brow;

  wire [TOK_TYPE_W-1:0] z_type = z_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] z_ctx = z_tok[TOK_ID_LSB+:CTX_W];
  wire [FRAME_W-1:0] z_frame = z_tok[TOK_FRAME_LSB+:FRAME_W];
  wire z_data = q13_valid && (z_type == TOK_DATA);
  wire z_start = q13_valid && (z_type == TOK_START);
  wire z_close = q13_valid && (z_type == TOK_CLOSE);
  wire z_blk_tok = z_data && z_block;
  wire z_first = (z_blk == {BLK_W{1'b0}});
  wire z_second = (z_blk == {{(BLK_W - 1) {1'b0}}, 1'b1});

  wire signed [CURV_W-1:0] z_curv = (z_interp && !z_first && !z_second) ? q13_c_sat : {CURV_W{1'b0}};

  // Smooth the rate and limit it to the specified range
  wire signed [RATE_W+1:0] z_rmeas_ext = {{2{q13_rmeas[RATE_W-1]}}, q13_rmeas};
  wire signed [RATE_W+1:0] z_rmeas_sh = z_rmeas_ext >>> q13_g;
  wire z_borrow = (q13_rmeas[LOW_W-1:0] & q13_mask) < q13_rlow;
  wire signed [RATE_W+1:0] z_carry = {{(RATE_W + 1) {1'b0}}, !z_borrow};
  wire signed [RATE_W+1:0] z_rsum = q13_rkeep + z_rmeas_sh + z_carry;
  wire z_rsum_hi = (z_rsum > RATE_MAX);
  wire z_rsum_lo = (z_rsum < RATE_MIN);
  reg [RATE_W-1:0] z_rate_word;

  always @(*) begin
    if (z_first || z_second) z_rate_word = {RATE_W{1'b0}};
    else if (z_rsum_hi) z_rate_word = RATE_MAX[RATE_W-1:0];
    else if (z_rsum_lo) z_rate_word = RATE_MIN[RATE_W-1:0];
    else z_rate_word = z_rsum[RATE_W-1:0];
  end

  wire [2:0] z_fshift = 3'd6 - {1'b0, z_rate};
  wire signed [FREQ_W-1:0] z_nu_ext = {{(FREQ_W - NU_W) {q13_nu[NU_W-1]}}, q13_nu};
  wire [FREQ_W-1:0] z_fnew = z_nu_ext <<< z_fshift;

  // End flags
  reg [NUM_CTX-1:0] ended;
  wire z_ended = ended[z_ctx];
  wire z_lock_end = z_blk_tok && !z_first && !z_second && q13_bad && z_lock_prev;
  wire z_end = z_data && !z_ended && (z_decide || z_lock_end);
  wire [END_CODE_W-1:0] z_end_code = z_decide ? z_code : END_TRUNC_LOCK;
  wire z_upd = z_blk_tok && !z_ended;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ended <= {NUM_CTX{1'b0}};
    end else begin
      if (z_start) ended[z_ctx] <= 1'b0;
      if (z_end) ended[z_ctx] <= 1'b1;
    end
  end

  // Block row
  assign brow_wr = z_start || z_blk_tok;
  assign brow_wr_ctx = z_ctx;
  assign brow_wdata = z_start ? {BROW_W{1'b0}} : {
    1'b1, z_rate_word, z_fnew, q13_bad && !z_first, z_e, q13_mag, q13_nu, q13_psi
  };

  // Pending shadow update
  wire [FRAME_W-1:0] z_bend = 32'd20 << z_rate;
  assign pend_wr = z_upd;
  assign pend_wr_ctx = z_ctx;
  assign pend_wr_data = {z_rate_word, z_fnew, z_frame + LAMBDA[FRAME_W-1:0] + z_bend};

  // Output argument
  wire [TOK_ARG_W-1:0] z_arg = z_tok[TOK_ARG_LSB+:TOK_ARG_W];
  wire [M_W-1:0] z_msum = z_mag_prev + q13_mag;
  wire [E_W:0] z_esum = {1'b0, z_e_prev} + {1'b0, z_e};
  wire [FREQ_W-1:0] z_fest = z_f0 + (z_updv ? z_flast : {FREQ_W{1'b0}});
  wire [RATE_W-1:0] z_rest = z_updv ? z_rlast : {RATE_W{1'b0}};

  reg [TOK_ARG_W-1:0] z_arg_out;
  always @(*) begin
    z_arg_out = z_arg;
    if (z_blk_tok && !z_first) begin
      z_arg_out[A_PHS_LSB+:16] = z_psi_prev[15:0];
      z_arg_out[A_NU_LSB+:NU_W] = q13_nu;
      z_arg_out[A_CURV_LSB+:CURV_W] = z_curv;
      z_arg_out[A_MSUM_LSB+:M_W] = z_msum;
      z_arg_out[A_ESUM_LSB+:E_W+1] = z_esum;
    end
    if (z_close) begin
      z_arg_out[ARG_FEST_LSB+:FREQ_W] = z_fest;
      z_arg_out[ARG_REST_LSB+:RATE_W] = z_rest;
    end
  end

  // Register the outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_tok_valid <= 1'b0;
      pil_upd_valid <= 1'b0;
      pil_end_valid <= 1'b0;
    end else begin
      pil_tok_valid <= q13_valid && !(z_data && z_ended);
      pil_upd_valid <= z_upd;
      pil_end_valid <= z_end;
    end
  end

  always @(posedge clk) begin
    pil_tok <= {z_arg_out, z_tok[TOK_ARG_LSB-1:0]};
    pil_upd_id <= {{(ID_W - CTX_W) {1'b0}}, z_ctx};
    pil_upd_frame <= z_frame + LAMBDA[FRAME_W-1:0];
    pil_upd_freq <= z_f0 + z_fnew;
    pil_upd_rate <= z_rate_word;
    pil_end_id <= {{(ID_W - CTX_W) {1'b0}}, z_ctx};
    pil_end_frame <= z_frame;
    pil_end_code <= z_end_code;
  end

endmodule
