// Soft-bit scaling and SNR estimate

module plk_llr (
    clk,
    rst_n,
    cpi_tok_valid,
    cpi_tok,
    llr_tok_valid,
    llr_tok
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

  // Internal argument fields from plk_cpi
  localparam RC_W = 18;
  localparam MSUM_LSB = 33;
  localparam MSUM_W = 24;
  localparam ESUM_LSB = 57;
  localparam ESUM_W = 29;
  localparam PL16_BIT = 86;

  // Squared CORDIC gain in 1/4096
  localparam signed [14:0] G2 = 15'sd11108;

  localparam M_W = 20;
  localparam NG_W = 46;
  localparam STAGES = 9;

  input clk;
  input rst_n;

  input cpi_tok_valid;
  input [TOK_W-1:0] cpi_tok;

  output reg llr_tok_valid;
  output reg [TOK_W-1:0] llr_tok;

  // Six bits below the leading one
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [5:0] mantissa6;
    input [63:0] value;
    input [6:0] length;
    reg [63:0] norm;
    begin
      if (length >= 7'd7) norm = value >> (length - 7'd7);
      else norm = value << (7'd7 - length);
      mantissa6 = norm[5:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Token pipeline
  reg [STAGES:0] tv;
  reg [TOK_W-1:0] tq[0:STAGES];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tv <= {(STAGES + 1) {1'b0}};
    else tv <= {tv[STAGES-1:0], cpi_tok_valid};
  end

  always @(posedge clk) begin
    tq[0] <= cpi_tok;
    for (s = 1; s <= STAGES; s = s + 1) tq[s] <= tq[s-1];
  end

  // ---------------------------------------------------------------------
  // Stage 0: amplitude, energy and noise products
  // ---------------------------------------------------------------------

  wire [TOK_ARG_W-1:0] a0 = tq[0][TOK_ARG_LSB+:TOK_ARG_W];
  wire a0_pl16 = a0[PL16_BIT];
  /* verilator lint_off UNUSEDSIGNAL */
  // The pilot sum is divided by 16 or 32 pilots
  wire [MSUM_W-1:0] a0_msum = a0[MSUM_LSB+:MSUM_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ESUM_W-1:0] a0_esum = a0[ESUM_LSB+:ESUM_W];
  wire [M_W-1:0] a0_m = a0_pl16 ? {1'b0, a0_msum[MSUM_W-1:5]} : a0_msum[MSUM_W-1:4];

  wire signed [44:0] eg_p;
  wire signed [41:0] msq_p;

  plk_pil_mul #(
      .AW(30),
      .BW(15)
  ) u_mul_energy (
      .clk(clk),
      .a  ({1'b0, a0_esum}),
      .b  (G2),
      .p  (eg_p)
  );

  plk_pil_mul #(
      .AW(21),
      .BW(21)
  ) u_mul_msq (
      .clk(clk),
      .a  ({1'b0, a0_m}),
      .b  ({1'b0, a0_m}),
      .p  (msq_p)
  );

  reg [M_W-1:0] m1;
  reg [M_W-1:0] m2;
  reg pl1;
  reg pl2;
  reg signed [RC_W-1:0] rc1;
  reg signed [RC_W-1:0] rc2;

  always @(posedge clk) begin
    m1  <= a0_m;
    m2  <= m1;
    pl1 <= a0_pl16;
    pl2 <= pl1;
    rc1 <= a0[0+:RC_W];
    rc2 <= rc1;
  end

  // ---------------------------------------------------------------------
  // Stage 2: noise power
  // ---------------------------------------------------------------------

  wire [44:0] a2_eg_shift = pl2 ? eg_p >>> 9 : eg_p >>> 8;
  wire signed [NG_W-1:0] a2_diff = {1'b0, a2_eg_shift} - {{(NG_W - 42) {1'b0}}, msq_p};
  wire [NG_W-1:0] a2_ng = (a2_diff < $signed(
      {{(NG_W - 1) {1'b0}}, 1'b1}
  )) ? {{(NG_W - 1) {1'b0}}, 1'b1} : a2_diff;

  reg [NG_W-1:0] ng3;
  reg [41:0] msq3;
  reg [M_W-1:0] m3;
  reg signed [RC_W-1:0] rc3;

  always @(posedge clk) begin
    ng3  <= a2_ng;
    msq3 <= msq_p;
    m3   <= m2;
    rc3  <= rc2;
  end

  // ---------------------------------------------------------------------
  // Stage 3: normalize, look up the reciprocal and the logarithms
  // ---------------------------------------------------------------------

  wire [6:0] a3_nlen = bitlen({{(64 - NG_W) {1'b0}}, ng3});
  /* verilator lint_off UNUSEDSIGNAL */
  // The leading one of the mantissa is implied by the table index
  wire [63:0] a3_nmant = (a3_nlen >= 7'd9) ? {{(64 - NG_W) {1'b0}}, ng3} >> (a3_nlen - 7'd9) :
      {{(64 - NG_W) {1'b0}}, ng3} << (7'd9 - a3_nlen);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] a3_mlen = bitlen({22'd0, msq3});
  wire [9:0] recip;
  wire [9:0] log_m;
  wire [9:0] log_n;

  plk_llr_recip u_recip (
      .index(a3_nmant[7:0]),
      .value(recip)
  );

  plk_llr_log u_log_m (
      .index(mantissa6({22'd0, msq3}, a3_mlen)),
      .value(log_m)
  );

  plk_llr_log u_log_n (
      .index(mantissa6({{(64 - NG_W) {1'b0}}, ng3}, a3_nlen)),
      .value(log_n)
  );

  reg [6:0] nlen4;
  reg [6:0] mlen4;
  reg [9:0] recip4;
  reg [9:0] log_m4;
  reg [9:0] log_n4;
  reg [M_W-1:0] m4;
  reg signed [RC_W-1:0] rc4;

  always @(posedge clk) begin
    nlen4 <= a3_nlen;
    mlen4 <= a3_mlen;
    recip4 <= recip;
    log_m4 <= log_m;
    log_n4 <= log_n;
    m4 <= m3;
    rc4 <= rc3;
  end

  // ---------------------------------------------------------------------
  // Stage 4: SNR and the scale product
  // ---------------------------------------------------------------------

  // 771 x (length - 1), written as shifts
  wire [17:0] a4_lm = {11'd0, mlen4 - 7'd1};
  wire [17:0] a4_ln = {11'd0, nlen4 - 7'd1};
  wire [17:0] a4_log_m = (a4_lm << 9) + (a4_lm << 8) + (a4_lm << 1) + a4_lm + {8'd0, log_m4};
  wire [17:0] a4_log_n = (a4_ln << 9) + (a4_ln << 8) + (a4_ln << 1) + a4_ln + {8'd0, log_n4};
  wire signed [18:0] a4_snr_full = {1'b0, a4_log_m} - {1'b0, a4_log_n};
  wire a4_snr_hi = (a4_snr_full > 19'sd32767);
  wire a4_snr_lo = (a4_snr_full < -19'sd32768);
  wire [SNR_W-1:0] a4_snr = (m4 == {M_W{1'b0}}) ? 16'h8000 : (a4_snr_hi ? 16'h7FFF : (a4_snr_lo ? 16'h8000 : a4_snr_full[SNR_W-1:0]));

  wire signed [31:0] scale_p;

  plk_pil_mul #(
      .AW(21),
      .BW(11)
  ) u_mul_scale (
      .clk(clk),
      .a  ({1'b0, m4}),
      .b  ({1'b0, recip4}),
      .p  (scale_p)
  );

  reg [6:0] nlen5;
  reg [6:0] nlen6;
  reg [SNR_W-1:0] snr5;
  reg [SNR_W-1:0] snr6;
  reg signed [RC_W-1:0] rc5;
  reg signed [RC_W-1:0] rc6;

  always @(posedge clk) begin
    nlen5 <= nlen4;
    nlen6 <= nlen5;
    snr5  <= a4_snr;
    snr6  <= snr5;
    rc5   <= rc4;
    rc6   <= rc5;
  end

  // ---------------------------------------------------------------------
  // Stage 6: LLR product
  // ---------------------------------------------------------------------

  wire signed [49:0] llr_p;

  plk_pil_mul #(
      .AW(32),
      .BW(RC_W)
  ) u_mul_llr (
      .clk(clk),
      .a  (scale_p),
      .b  (rc6),
      .p  (llr_p)
  );

  reg [6:0] nlen7;
  reg [6:0] nlen8;
  reg [SNR_W-1:0] snr7;
  reg [SNR_W-1:0] snr8;

  always @(posedge clk) begin
    nlen7 <= nlen6;
    nlen8 <= nlen7;
    snr7  <= snr6;
    snr8  <= snr7;
  end

  // ---------------------------------------------------------------------
  // Stage 8: round
  // ---------------------------------------------------------------------

  wire [6:0] a8_shift = nlen8 + 7'd5;
  wire signed [49:0] a8_half = 50'sd1 <<< (a8_shift - 7'd1);
  wire signed [49:0] a8_rnd = (llr_p + a8_half) >>> a8_shift;

  reg signed [49:0] rnd9;
  reg [SNR_W-1:0] snr9;
  always @(posedge clk) begin
    rnd9 <= a8_rnd;
    snr9 <= snr8;
  end

  // ---------------------------------------------------------------------
  // Stage 9: saturate, SNR register and output
  // ---------------------------------------------------------------------

  wire a8_hi = (rnd9 > 50'sd127);
  wire a8_lo = (rnd9 < -50'sd127);
  wire [LLR_W-1:0] a8_llr = a8_hi ? 8'sd127 : (a8_lo ? -8'sd127 : rnd9[LLR_W-1:0]);

  wire [TOK_W-1:0] a8_tok = tq[STAGES];
  wire [TOK_TYPE_W-1:0] a8_type = a8_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] a8_ctx = a8_tok[TOK_ID_LSB+:CTX_W];
  wire a8_valid = tv[STAGES];
  wire a8_data = a8_valid && (a8_type == TOK_DATA);
  wire a8_start = a8_valid && (a8_type == TOK_START);
  wire a8_close = a8_valid && (a8_type == TOK_CLOSE);

  reg [SNR_W-1:0] snr_reg[0:NUM_CTX-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < NUM_CTX; s = s + 1) snr_reg[s] <= 16'h8000;
    end else if (a8_start) begin
      snr_reg[a8_ctx] <= 16'h8000;
    end else if (a8_data) begin
      snr_reg[a8_ctx] <= snr9;
    end
  end

  reg [TOK_ARG_W-1:0] a8_arg;
  always @(*) begin
    a8_arg = a8_tok[TOK_ARG_LSB+:TOK_ARG_W];
    if (a8_data) begin
      a8_arg = {TOK_ARG_W{1'b0}};
      a8_arg[ARG_LLR_LSB+:LLR_W] = a8_llr;
      a8_arg[ARG_PRESENT_BIT] = 1'b1;
    end
    if (a8_close) a8_arg[ARG_SNR_LSB+:SNR_W] = snr_reg[a8_ctx];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) llr_tok_valid <= 1'b0;
    else llr_tok_valid <= a8_valid;
  end

  always @(posedge clk) begin
    llr_tok <= {a8_arg, a8_tok[TOK_ARG_LSB-1:0]};
  end

endmodule
