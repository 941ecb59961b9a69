// Sync search and pilot grid

module plk_pil (
    clk,
    rst_n,
    tim_tok_valid,
    tim_tok,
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

  // Sync search
  localparam [15:0] SYNC_FIRST = 16'd31;
  localparam [15:0] SYNC_LAST = 16'd63;
  localparam [4:0] SYNC_THRESH = 5'd28;

  // Search modes
  localparam MODE_W = 2;
  localparam [MODE_W-1:0] MODE_SEARCH = 2'd0;
  localparam [MODE_W-1:0] MODE_RUN = 2'd1;
  localparam [MODE_W-1:0] MODE_DONE = 2'd2;

  // Field widths
  localparam HW = 22;
  localparam PW = 21;
  localparam EACC_W = 36;
  localparam E_W = 28;
  localparam ZW = 24;
  localparam SW = 56;
  localparam BLK_W = 8;
  localparam LEN_W = 10;
  localparam REM_W = 12;
  localparam VW = 48;
  localparam SBUF_AW = CTX_W + 5;

  // State row layout from bit 0
  localparam O_PL16 = CFG_RATE_W;
  localparam O_INTERP = O_PL16 + 1;
  localparam O_PS = O_INTERP + 1;
  localparam O_PAY = O_PS + LEN_W;
  localparam O_SYNC = O_PAY + REM_W;
  localparam O_F0 = O_SYNC + 32;
  localparam O_MODE = O_F0 + FREQ_W;
  localparam O_H = O_MODE + MODE_W;
  localparam O_YPREV = O_H + 31;
  localparam O_RCNT = O_YPREV + CPLX_W;
  localparam O_NS = O_RCNT + 5;
  localparam O_S = O_NS + 5 + 4 * HW + 1 + BLK_W + 3 * LEN_W + REM_W + 2 * PW + EACC_W + 4 * ZW + 4;
  localparam O_PHI = O_S + 2 * SW + 16;
  localparam O_V = O_PHI + 32;
  localparam O_R = O_V + VW;
  localparam ROW_W = O_R + RATE_W;
  localparam PEND_W = FRAME_W + FREQ_W + RATE_W;

  input clk;
  input rst_n;

  input tim_tok_valid;
  input [TOK_W-1:0] tim_tok;

  output pil_tok_valid;
  output [TOK_W-1:0] pil_tok;

  output pil_upd_valid;
  output [ID_W-1:0] pil_upd_id;
  output [FRAME_W-1:0] pil_upd_frame;
  output [FREQ_W-1:0] pil_upd_freq;
  output [RATE_W-1:0] pil_upd_rate;

  output pil_end_valid;
  output [ID_W-1:0] pil_end_id;
  output [FRAME_W-1:0] pil_end_frame;
  output [END_CODE_W-1:0] pil_end_code;

  // Magnitude bits of a signed value, ~v for negative v
  function automatic [63:0] magbits;
    input signed [63:0] value;
    begin
      magbits = value[63] ? ~value : value;
    end
  endfunction

  // Right shift that brings four signed values into 16 bits
  function automatic [6:0] shift16;
    input signed [63:0] value_a;
    input signed [63:0] value_b;
    input signed [63:0] value_c;
    input signed [63:0] value_d;
    reg [6:0] length;
    begin
      length  = bitlen(magbits(value_a) | magbits(value_b) | magbits(value_c) | magbits(value_d));
      shift16 = (length > 7'd15) ? length - 7'd15 : 7'd0;
    end
  endfunction

  // Input fields
  wire [CTX_W-1:0] in_ctx = tim_tok[TOK_ID_LSB+:CTX_W];

  // Pending shadow updates from the estimator
  wire pend_wr;
  wire [CTX_W-1:0] pend_wr_ctx;
  wire [PEND_W-1:0] pend_wr_data;
  wire [PEND_W-1:0] pend_rdata;
  reg [NUM_CTX-1:0] pend_valid;
  reg pend_byp_q;
  reg [CTX_W-1:0] pend_byp_ctx_q;
  reg [PEND_W-1:0] pend_byp_data_q;

  plk_ram_1r1w #(
      .WIDTH(PEND_W),
      .DEPTH(NUM_CTX)
  ) u_pend (
      .clk  (clk),
      .wen  (pend_wr),
      .waddr(pend_wr_ctx),
      .wdata(pend_wr_data),
      .ren  (tim_tok_valid),
      .raddr(in_ctx),
      .rdata(pend_rdata)
  );

  // State rows
  wire row_wr;
  wire [CTX_W-1:0] row_wr_ctx;
  wire [ROW_W-1:0] row_wdata;
  wire [ROW_W-1:0] row_rdata;

  plk_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_CTX)
  ) u_row (
      .clk  (clk),
      .wen  (row_wr),
      .waddr(row_wr_ctx),
      .wdata(row_wdata),
      .ren  (tim_tok_valid),
      .raddr(in_ctx),
      .rdata(row_rdata)
  );

  // Sync buffer
  reg s1_valid;
  reg [TOK_W-1:0] s1_tok;
  wire sbuf_wr;
  wire [SBUF_AW-1:0] sbuf_waddr;
  wire sbuf_rd;
  wire [SBUF_AW-1:0] sbuf_raddr;
  wire [CPLX_W-1:0] sbuf_rdata;

  plk_ram_1r1w #(
      .WIDTH(CPLX_W),
      .DEPTH(NUM_CTX * 32)
  ) u_sbuf (
      .clk  (clk),
      .wen  (sbuf_wr),
      .waddr(sbuf_waddr),
      .wdata(s1_tok[TOK_ARG_LSB+ARG_SMP_LSB+:CPLX_W]),
      .ren  (sbuf_rd),
      .raddr(sbuf_raddr),
      .rdata(sbuf_rdata)
  );

  // ---------------------------------------------------------------------
  // Stage 1: row read, shadow oscillator, symbol products
  // ---------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= tim_tok_valid;
  end

  always @(posedge clk) begin
    s1_tok <= tim_tok;
  end

  // Bypass a pending write that landed in the read cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_byp_q <= 1'b0;
    else pend_byp_q <= pend_wr && tim_tok_valid && (pend_wr_ctx == in_ctx);
  end

  always @(posedge clk) begin
    pend_byp_data_q <= pend_wr_data;
    pend_byp_ctx_q  <= pend_wr_ctx;
  end

  wire [TOK_TYPE_W-1:0] s1_type = s1_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] s1_ctx = s1_tok[TOK_ID_LSB+:CTX_W];
  wire [FRAME_W-1:0] s1_frame = s1_tok[TOK_FRAME_LSB+:FRAME_W];
  wire [TOK_ARG_W-1:0] s1_arg = s1_tok[TOK_ARG_LSB+:TOK_ARG_W];
  wire s1_data = s1_valid && (s1_type == TOK_DATA);
  wire s1_start = s1_valid && (s1_type == TOK_START);
  wire s1_strobe = s1_data && s1_arg[ARG_PRESENT_BIT];
  wire signed [SMP_W-1:0] s1_yi = s1_arg[ARG_SMP_LSB+:SMP_W];
  wire signed [SMP_W-1:0] s1_yq = s1_arg[ARG_SMP_LSB+SMP_W+:SMP_W];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low bits of the index address the sync buffer
  wire [15:0] s1_symidx = s1_arg[ARG_SYMIDX_LSB+:ARG_SYMIDX_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Row fields needed before stage 3
  wire [MODE_W-1:0] r_mode = row_rdata[O_MODE+:MODE_W];
  wire [CPLX_W-1:0] r_yprev = row_rdata[O_YPREV+:CPLX_W];
  wire [4:0] r_rcnt = row_rdata[O_RCNT+:5];
  wire [4:0] r_ns = row_rdata[O_NS+:5];
  wire [31:0] r_phi = row_rdata[O_PHI+:32];
  wire [VW-1:0] r_v = row_rdata[O_V+:VW];
  wire [RATE_W-1:0] r_r = row_rdata[O_R+:RATE_W];

  // Pending update, with the bypass
  wire [PEND_W-1:0] s1_pend = (pend_byp_q && (pend_byp_ctx_q == s1_ctx)) ? pend_byp_data_q : pend_rdata;
  wire [FRAME_W-1:0] s1_pend_frame = s1_pend[0+:FRAME_W];
  wire [FREQ_W-1:0] s1_pend_freq = s1_pend[FRAME_W+:FREQ_W];
  wire [RATE_W-1:0] s1_pend_rate = s1_pend[FRAME_W+FREQ_W+:RATE_W];
  wire s1_apply = s1_data && pend_valid[s1_ctx] && (s1_pend_frame == s1_frame);

  // Advance the shadow oscillator
  wire [VW-1:0] s1_v_use = s1_apply ? {s1_pend_freq, 16'd0} : r_v;
  wire [RATE_W-1:0] s1_r_use = s1_apply ? s1_pend_rate : r_r;
  wire [FREQ_W-1:0] s1_ftok = s1_v_use[VW-1-:FREQ_W];
  wire [31:0] s1_phi_next = r_phi + s1_ftok;
  wire [VW-1:0] s1_v_next = s1_v_use + {{(VW - RATE_W) {s1_r_use[RATE_W-1]}}, s1_r_use};

  // Keep pending valid bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= {NUM_CTX{1'b0}};
    end else begin
      if (s1_start || s1_apply) pend_valid[s1_ctx] <= 1'b0;
      if (pend_wr) pend_valid[pend_wr_ctx] <= 1'b1;
    end
  end

  // Register the symbol products. The search needs the products with the
  // previous symbol and the pilot grid the squares, never both on one token.
  wire signed [SMP_W-1:0] s1_ypi = r_yprev[0+:SMP_W];
  wire signed [SMP_W-1:0] s1_ypq = r_yprev[SMP_W+:SMP_W];
  wire s1_search = (r_mode == MODE_SEARCH);
  wire signed [SMP_W-1:0] s1_mi = s1_search ? s1_ypi : s1_yi;
  wire signed [SMP_W-1:0] s1_mq = s1_search ? s1_ypq : s1_yq;
  reg signed [31:0] s2_m_ii;
  reg signed [31:0] s2_m_qq;
  /* verilator lint_off UNUSEDSIGNAL */
  // The low bits of I times Q fall below the squared-symbol scale
  reg signed [31:0] s2_m_iq;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    s2_m_ii <= s1_yi * s1_mi;
    s2_m_qq <= s1_yq * s1_mq;
    s2_m_iq <= s1_yi * s1_yq;
  end

  // Write searched symbols, read back the sync word two at a time
  wire s1_replay = s1_data && (r_mode == MODE_RUN) && (r_rcnt < 5'd16);
  reg s2_replay;
  reg [SBUF_AW-1:0] s2_sbuf_raddr;
  wire [4:0] s1_rd_slot = r_ns + 5'd1 + {r_rcnt[3:0], 1'b0};

  assign sbuf_wr = s1_strobe && (r_mode == MODE_SEARCH);
  assign sbuf_waddr = {s1_ctx, s1_symidx[4:0]};
  assign sbuf_rd = s1_replay || s2_replay;
  assign sbuf_raddr = s2_replay ? s2_sbuf_raddr : {s1_ctx, s1_rd_slot};

  // Carry the row and the oscillator
  reg s2_valid;
  reg [TOK_W-1:0] s2_tok;
  reg [ROW_W-1:0] s2_row;
  reg [31:0] s2_phitok;
  reg [FREQ_W-1:0] s2_ftok;
  reg [31:0] s2_phi_next;
  reg [VW-1:0] s2_v_next;
  reg [RATE_W-1:0] s2_r_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid  <= 1'b0;
      s2_replay <= 1'b0;
    end else begin
      s2_valid  <= s1_valid;
      s2_replay <= s1_replay;
    end
  end

  always @(posedge clk) begin
    s2_tok <= s1_tok;
    s2_row <= row_rdata;
    s2_phitok <= r_phi;
    s2_ftok <= s1_ftok;
    s2_phi_next <= s1_phi_next;
    s2_v_next <= s1_v_next;
    s2_r_next <= s1_r_use;
    s2_sbuf_raddr <= {s1_ctx, s1_rd_slot + 5'd1};
  end

  // ---------------------------------------------------------------------
  // Stage 2: differential decision, metric, squares
  // ---------------------------------------------------------------------

  wire [29:0] s2_r_h = s2_row[O_H+:30];
  wire [31:0] s2_r_sync = s2_row[O_SYNC+:32];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the sign of the differential product is used
  wire signed [32:0] s2_d = {s2_m_ii[31], s2_m_ii} + {s2_m_qq[31], s2_m_qq};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [30:0] s2_h_next = {s2_r_h[29:0], s2_d[32]};
  wire [30:0] s2_pattern = s2_r_sync[30:0] ^ s2_r_sync[31:1];

  // Count the older agreements alongside the product, add the newest after it
  wire [29:0] s2_agree_old = ~(s2_r_h ^ s2_pattern[30:1]);
  wire s2_agree_new = ~(s2_d[32] ^ s2_pattern[0]);

  reg [4:0] s2_count_old;
  integer b;
  always @(*) begin
    s2_count_old = 5'd0;
    for (b = 0; b < 30; b = b + 1) s2_count_old = s2_count_old + {4'd0, s2_agree_old[b]};
  end

  wire [4:0] s2_metric = s2_count_old + {4'd0, s2_agree_new};

  /* verilator lint_off UNUSEDSIGNAL */
  // The low bits fall below the squared-symbol scale
  wire signed [32:0] s2_diff = {s2_m_ii[31], s2_m_ii} - {s2_m_qq[31], s2_m_qq};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [20:0] s2_zi = s2_diff[32:12];
  wire signed [20:0] s2_zq = s2_m_iq[31:11];
  wire [31:0] s2_pow = s2_m_ii + s2_m_qq;

  reg s3_valid;
  reg [TOK_W-1:0] s3_tok;
  reg [ROW_W-1:0] s3_row;
  reg [4:0] s3_metric;
  reg [30:0] s3_h_next;
  reg signed [20:0] s3_zi;
  reg signed [20:0] s3_zq;
  reg [31:0] s3_pow;
  reg [CPLX_W-1:0] s3_rep_a;
  reg s3_replay;
  reg [31:0] s3_phitok;
  reg [FREQ_W-1:0] s3_ftok;
  reg [31:0] s3_phi_next;
  reg [VW-1:0] s3_v_next;
  reg [RATE_W-1:0] s3_r_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_replay <= 1'b0;
    end else begin
      s3_valid  <= s2_valid;
      s3_replay <= s2_replay;
    end
  end

  always @(posedge clk) begin
    s3_tok <= s2_tok;
    s3_row <= s2_row;
    s3_metric <= s2_metric;
    s3_h_next <= s2_h_next;
    s3_zi <= s2_zi;
    s3_zq <= s2_zq;
    s3_pow <= s2_pow;
    s3_rep_a <= sbuf_rdata;
    s3_phitok <= s2_phitok;
    s3_ftok <= s2_ftok;
    s3_phi_next <= s2_phi_next;
    s3_v_next <= s2_v_next;
    s3_r_next <= s2_r_next;
  end

  // ---------------------------------------------------------------------
  // Stage 3: search decision, sync read-back, pilot grid
  // ---------------------------------------------------------------------

  wire [CFG_RATE_W-1:0] q_rate;
  wire q_pl16;
  wire q_interp;
  wire [LEN_W-1:0] q_ps;
  wire [REM_W-1:0] q_pay;
  wire [31:0] q_sync;
  wire [FREQ_W-1:0] q_f0;
  wire [MODE_W-1:0] q_mode;
  wire [30:0] q_h;
  wire [CPLX_W-1:0] q_yprev;
  wire [4:0] q_rcnt;
  wire [4:0] q_ns;
  wire signed [HW-1:0] q_h1i;
  wire signed [HW-1:0] q_h1q;
  wire signed [HW-1:0] q_h2i;
  wire signed [HW-1:0] q_h2q;
  wire q_inpil;
  wire [BLK_W-1:0] q_blk;
  wire [LEN_W-1:0] q_cnt;
  wire [LEN_W-1:0] q_len;
  wire [LEN_W-1:0] q_plen;
  wire [REM_W-1:0] q_rem;
  wire signed [PW-1:0] q_pi;
  wire signed [PW-1:0] q_pq;
  wire [EACC_W-1:0] q_eacc;
  wire signed [ZW-1:0] q_zci;
  wire signed [ZW-1:0] q_zcq;
  wire signed [ZW-1:0] q_zpi;
  wire signed [ZW-1:0] q_zpq;
  wire [2:0] q_sub;
  wire q_zhave;
  wire signed [SW-1:0] q_si;
  wire signed [SW-1:0] q_sq;
  wire [15:0] q_phic;
  wire [31:0] q_phi;
  wire [VW-1:0] q_v;
  wire [RATE_W-1:0] q_r;

  assign {q_r, q_v, q_phi, q_phic, q_sq, q_si, q_zhave, q_sub, q_zpq, q_zpi, q_zcq, q_zci,
          q_eacc, q_pq, q_pi, q_rem, q_plen, q_len, q_cnt, q_blk, q_inpil, q_h2q, q_h2i,
          q_h1q, q_h1i, q_ns, q_rcnt, q_yprev, q_h, q_mode, q_f0, q_sync, q_pay, q_ps,
          q_interp, q_pl16, q_rate} = s3_row;

  wire [TOK_TYPE_W-1:0] s3_type = s3_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [TOK_ARG_W-1:0] s3_arg = s3_tok[TOK_ARG_LSB+:TOK_ARG_W];
  wire s3_data = s3_valid && (s3_type == TOK_DATA);
  wire s3_start = s3_valid && (s3_type == TOK_START);
  wire s3_strobe = s3_data && s3_arg[ARG_PRESENT_BIT];
  wire [CPLX_W-1:0] s3_y = s3_arg[ARG_SMP_LSB+:CPLX_W];
  wire signed [SMP_W-1:0] s3_yi = s3_y[0+:SMP_W];
  wire signed [SMP_W-1:0] s3_yq = s3_y[SMP_W+:SMP_W];
  wire [15:0] s3_symidx = s3_arg[ARG_SYMIDX_LSB+:ARG_SYMIDX_W];
  wire [CPLX_W-1:0] s3_rep_b = sbuf_rdata;

  // Start token fields
  wire [CFG_W-1:0] s3_cfg = s3_arg[ARG_CFG_LSB+:CFG_W];
  wire [FREQ_W-1:0] s3_freq = s3_arg[ARG_FREQ_LSB+:FREQ_W];

  // Sync symbol signs for the read-back pair
  wire [4:0] s3_sym_a = {q_rcnt[3:0], 1'b0};
  wire s3_neg_a = q_sync[5'd31-s3_sym_a];
  wire s3_neg_b = q_sync[5'd30-s3_sym_a];
  wire signed [HW-1:0] s3_rep_ai = {{(HW - SMP_W) {s3_rep_a[SMP_W-1]}}, s3_rep_a[0+:SMP_W]};
  wire signed [HW-1:0] s3_rep_aq = {{(HW - SMP_W) {s3_rep_a[CPLX_W-1]}}, s3_rep_a[SMP_W+:SMP_W]};
  wire signed [HW-1:0] s3_rep_bi = {{(HW - SMP_W) {s3_rep_b[SMP_W-1]}}, s3_rep_b[0+:SMP_W]};
  wire signed [HW-1:0] s3_rep_bq = {{(HW - SMP_W) {s3_rep_b[CPLX_W-1]}}, s3_rep_b[SMP_W+:SMP_W]};
  wire signed [HW-1:0] s3_pair_i = (s3_neg_a ? -s3_rep_ai : s3_rep_ai) + (s3_neg_b ? -s3_rep_bi : s3_rep_bi);
  wire signed [HW-1:0] s3_pair_q = (s3_neg_a ? -s3_rep_aq : s3_rep_aq) + (s3_neg_b ? -s3_rep_bq : s3_rep_bq);

  // Pilot grid quantities
  wire [LEN_W-1:0] s3_pl = q_pl16 ? 10'd16 : 10'd8;
  wire s3_last_pilot = (q_cnt == s3_pl - 10'd1);
  wire s3_mid_pilot = (q_cnt == {1'b0, s3_pl[LEN_W-1:1]});
  wire s3_last_data = (q_cnt == q_len - 10'd1);
  wire [REM_W-1:0] s3_ps_ext = {{(REM_W - LEN_W) {1'b0}}, q_ps};
  wire [REM_W-1:0] s3_next_len = (q_rem < s3_ps_ext) ? q_rem : s3_ps_ext;
  wire s3_in_window = (s3_symidx >= SYNC_FIRST) && (s3_symidx <= SYNC_LAST);
  wire s3_hit = s3_in_window && (s3_metric >= SYNC_THRESH);

  // Symbol sums
  wire signed [PW-1:0] s3_yi_ext = {{(PW - SMP_W) {s3_yi[SMP_W-1]}}, s3_yi};
  wire signed [PW-1:0] s3_yq_ext = {{(PW - SMP_W) {s3_yq[SMP_W-1]}}, s3_yq};
  wire signed [PW-1:0] s3_p_next_i = q_pi + s3_yi_ext;
  wire signed [PW-1:0] s3_p_next_q = q_pq + s3_yq_ext;
  wire [EACC_W-1:0] s3_e_next = q_eacc + {{(EACC_W - 32) {1'b0}}, s3_pow};
  wire signed [ZW-1:0] s3_z_next_i = q_zci + {{(ZW - 21) {s3_zi[20]}}, s3_zi};
  wire signed [ZW-1:0] s3_z_next_q = q_zcq + {{(ZW - 21) {s3_zq[20]}}, s3_zq};

  // Shadow phase at the block centre
  wire [2:0] s3_half_shift = {1'b0, q_rate} + 3'd1;
  wire [31:0] s3_phic_full = s3_phitok - (s3_ftok << s3_half_shift);
  /* verilator lint_off UNUSEDSIGNAL */
  // Phases leave rounded to 16 bits
  wire [31:0] s3_phic_rnd = s3_phic_full + 32'h0000_8000;
  wire [31:0] s3_phs_rnd = s3_phitok + 32'h0000_8000;
  /* verilator lint_on UNUSEDSIGNAL */

  // Next row and the token's own results
  reg [MODE_W-1:0] n_mode;
  reg [30:0] n_h;
  reg [CPLX_W-1:0] n_yprev;
  reg [4:0] n_rcnt;
  reg [4:0] n_ns;
  reg signed [HW-1:0] n_h1i;
  reg signed [HW-1:0] n_h1q;
  reg signed [HW-1:0] n_h2i;
  reg signed [HW-1:0] n_h2q;
  reg n_inpil;
  reg [BLK_W-1:0] n_blk;
  reg [LEN_W-1:0] n_cnt;
  reg [LEN_W-1:0] n_len;
  reg [LEN_W-1:0] n_plen;
  reg [REM_W-1:0] n_rem;
  reg signed [PW-1:0] n_pi;
  reg signed [PW-1:0] n_pq;
  reg [EACC_W-1:0] n_eacc;
  reg signed [ZW-1:0] n_zci;
  reg signed [ZW-1:0] n_zcq;
  reg signed [ZW-1:0] n_zpi;
  reg signed [ZW-1:0] n_zpq;
  reg [2:0] n_sub;
  reg n_zhave;
  reg n_sclear;
  reg [15:0] n_phic;
  reg n_kind_data;
  reg n_block;
  reg n_prod;
  reg n_decide;
  reg [END_CODE_W-1:0] n_code;

  always @(*) begin
    n_mode = q_mode;
    n_h = q_h;
    n_yprev = q_yprev;
    n_rcnt = q_rcnt;
    n_ns = q_ns;
    n_h1i = q_h1i;
    n_h1q = q_h1q;
    n_h2i = q_h2i;
    n_h2q = q_h2q;
    n_inpil = q_inpil;
    n_blk = q_blk;
    n_cnt = q_cnt;
    n_len = q_len;
    n_plen = q_plen;
    n_rem = q_rem;
    n_pi = q_pi;
    n_pq = q_pq;
    n_eacc = q_eacc;
    n_zci = q_zci;
    n_zcq = q_zcq;
    n_zpi = q_zpi;
    n_zpq = q_zpq;
    n_sub = q_sub;
    n_zhave = q_zhave;
    n_sclear = 1'b0;
    n_phic = q_phic;
    n_kind_data = 1'b0;
    n_block = 1'b0;
    n_prod = 1'b0;
    n_decide = 1'b0;
    n_code = END_COMPLETE;

    // Search for the sync word
    if (s3_strobe && (q_mode == MODE_SEARCH)) begin
      n_h = s3_h_next;
      n_yprev = s3_y;
      if (s3_hit) begin
        n_mode = MODE_RUN;
        n_ns = s3_symidx[4:0];
        n_rcnt = 5'd0;
        n_h1i = {HW{1'b0}};
        n_h1q = {HW{1'b0}};
        n_h2i = {HW{1'b0}};
        n_h2q = {HW{1'b0}};
        n_inpil = 1'b1;
        n_blk = {BLK_W{1'b0}};
        n_cnt = {LEN_W{1'b0}};
        n_len = {LEN_W{1'b0}};
        n_plen = {LEN_W{1'b0}};
        n_rem = q_pay;
        clear_sums;
      end else if (s3_symidx == SYNC_LAST) begin
        n_mode   = MODE_DONE;
        n_decide = 1'b1;
        n_code   = END_TRUNC_SYNC;
      end
    end

    // Accumulate the read-back sync symbols
    if (s3_replay) begin
      n_rcnt = q_rcnt + 5'd1;
      if (!q_rcnt[3]) begin
        n_h1i = q_h1i + s3_pair_i;
        n_h1q = q_h1q + s3_pair_q;
      end else begin
        n_h2i = q_h2i + s3_pair_i;
        n_h2q = q_h2q + s3_pair_q;
      end
    end

    // Follow the pilot grid
    if (s3_strobe && (q_mode == MODE_RUN)) begin
      if (q_inpil) begin
        n_pi   = s3_p_next_i;
        n_pq   = s3_p_next_q;
        n_eacc = s3_e_next;
        n_cnt  = q_cnt + 10'd1;
        if (s3_mid_pilot) n_phic = s3_phic_rnd[31:16];
        if (s3_last_pilot) begin
          n_block = 1'b1;
          clear_sums;
          if ((q_blk != {BLK_W{1'b0}}) && (q_rem == {REM_W{1'b0}})) begin
            n_mode   = MODE_DONE;
            n_decide = 1'b1;
            n_code   = END_COMPLETE;
          end else begin
            n_inpil = 1'b0;
            n_cnt   = {LEN_W{1'b0}};
            n_plen  = q_len;
            n_len   = s3_next_len[LEN_W-1:0];
            n_rem   = q_rem - s3_next_len;
            n_blk   = q_blk + {{(BLK_W - 1) {1'b0}}, 1'b1};
          end
        end
      end else begin
        n_kind_data = 1'b1;
        n_cnt = q_cnt + 10'd1;
        n_sub = q_sub + 3'd1;
        n_zci = s3_z_next_i;
        n_zcq = s3_z_next_q;
        if (q_sub == 3'd7) begin
          n_prod  = q_zhave;
          n_zpi   = s3_z_next_i;
          n_zpq   = s3_z_next_q;
          n_zci   = {ZW{1'b0}};
          n_zcq   = {ZW{1'b0}};
          n_zhave = 1'b1;
        end
        if (s3_last_data) begin
          n_inpil = 1'b1;
          n_cnt   = {LEN_W{1'b0}};
        end
      end
    end

    // Start a burst
    if (s3_start) begin
      n_mode = MODE_SEARCH;
      n_h = 31'd0;
      n_yprev = {CPLX_W{1'b0}};
      n_rcnt = 5'd16;
      n_inpil = 1'b1;
      n_blk = {BLK_W{1'b0}};
      n_cnt = {LEN_W{1'b0}};
      n_len = {LEN_W{1'b0}};
      n_plen = {LEN_W{1'b0}};
      n_rem = {REM_W{1'b0}};
      n_sclear = 1'b1;
    end
  end

  // Open the sums of a new segment
  task clear_sums;
    begin
      n_pi = {PW{1'b0}};
      n_pq = {PW{1'b0}};
      n_eacc = {EACC_W{1'b0}};
      n_zci = {ZW{1'b0}};
      n_zcq = {ZW{1'b0}};
      n_sub = 3'd0;
      n_zhave = 1'b0;
      n_sclear = 1'b1;
    end
  endtask

  // Configuration and oscillator for the row write
  wire [CFG_RATE_W-1:0] n_rate = s3_start ? s3_cfg[CFG_RATE_LSB+:CFG_RATE_W] : q_rate;
  wire n_pl16 = s3_start ? s3_cfg[CFG_PLEN_BIT] : q_pl16;
  wire n_interp = s3_start ? s3_cfg[CFG_INTERP_BIT] : q_interp;
  wire [LEN_W-1:0] n_ps = s3_start ? s3_cfg[CFG_PS_LSB+:LEN_W] : q_ps;
  wire [REM_W-1:0] n_pay = s3_start ? s3_cfg[CFG_PAY_LSB+:REM_W] : q_pay;
  wire [31:0] n_sync = s3_start ? s3_cfg[CFG_SYNC_LSB+:CFG_SYNC_W] : q_sync;
  wire [FREQ_W-1:0] n_f0 = s3_start ? s3_freq : q_f0;
  wire s3_osc = s3_data;
  wire [31:0] n_phi = s3_start ? 32'd0 : (s3_osc ? s3_phi_next : q_phi);
  wire [VW-1:0] n_v = s3_start ? {VW{1'b0}} : (s3_osc ? s3_v_next : q_v);
  wire [RATE_W-1:0] n_r = s3_start ? {RATE_W{1'b0}} : (s3_osc ? s3_r_next : q_r);

  // Output argument for tokens that need no estimate
  wire [1:0] s3_kind = n_kind_data ? 2'd1 : ((n_block && (q_blk != {BLK_W{1'b0}})) ? 2'd2 : 2'd0);
  wire [15:0] s3_phs = s3_phs_rnd[31:16];
  wire [TOK_ARG_W-1:0] s3_data_arg = {
    {(TOK_ARG_W - 51) {1'b0}}, n_kind_data ? s3_phs : 16'd0, s3_kind, s3_arg[ARG_PRESENT_BIT], s3_y
  };
  wire [TOK_W-1:0] s3_out_tok = s3_data ? {s3_data_arg, s3_tok[TOK_ARG_LSB-1:0]} : s3_tok;

  // ---------------------------------------------------------------------
  // Stage 4: squared-symbol pair scaling, sync halves
  // ---------------------------------------------------------------------

  reg s4_valid;
  reg [TOK_W-1:0] s4_tok;
  reg [ROW_W-1:0] s4_row;
  reg s4_prod;
  reg s4_sclear;
  reg signed [ZW-1:0] s4_zai;
  reg signed [ZW-1:0] s4_zaq;
  reg signed [ZW-1:0] s4_zbi;
  reg signed [ZW-1:0] s4_zbq;
  reg s4_block;
  reg s4_decide;
  reg [END_CODE_W-1:0] s4_code;
  reg signed [PW-1:0] s4_pi;
  reg signed [PW-1:0] s4_pq;
  reg [E_W-1:0] s4_e;
  reg signed [HW-1:0] s4_h1i;
  reg signed [HW-1:0] s4_h1q;
  reg signed [HW-1:0] s4_h2i;
  reg signed [HW-1:0] s4_h2q;
  reg [FREQ_W-1:0] s4_ftok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= s3_valid;
  end

  always @(posedge clk) begin
    s4_tok <= s3_out_tok;
    s4_row <= {
      n_r,
      n_v,
      n_phi,
      n_phic,
      q_sq,
      q_si,
      n_zhave,
      n_sub,
      n_zpq,
      n_zpi,
      n_zcq,
      n_zci,
      n_eacc,
      n_pq,
      n_pi,
      n_rem,
      n_plen,
      n_len,
      n_cnt,
      n_blk,
      n_inpil,
      n_h2q,
      n_h2i,
      n_h1q,
      n_h1i,
      n_ns,
      n_rcnt,
      n_yprev,
      n_h,
      n_mode,
      n_f0,
      n_sync,
      n_pay,
      n_ps,
      n_interp,
      n_pl16,
      n_rate
    };
    s4_prod <= n_prod;
    s4_sclear <= n_sclear;
    s4_zai <= s3_z_next_i;
    s4_zaq <= s3_z_next_q;
    s4_zbi <= q_zpi;
    s4_zbq <= q_zpq;
    s4_block <= n_block;
    s4_decide <= n_decide;
    s4_code <= n_code;
    s4_pi <= s3_p_next_i;
    s4_pq <= s3_p_next_q;
    s4_e <= s3_e_next[8+:E_W];
    s4_h1i <= q_h1i;
    s4_h1q <= q_h1q;
    s4_h2i <= q_h2i + {s3_p_next_i[PW-1], s3_p_next_i};
    s4_h2q <= q_h2q + {s3_p_next_q[PW-1], s3_p_next_q};
    s4_ftok <= s3_ftok;
  end

  // Scale the squared-symbol pair and the sync halves to 16 bits
  /* verilator lint_off WIDTHEXPAND */
  // The signed arguments are sign-extended to the function's 64 bits
  wire [6:0] s4_zshift = shift16(s4_zai, s4_zaq, s4_zbi, s4_zbq);
  wire [6:0] s4_hshift = shift16(s4_h1i, s4_h1q, s4_h2i, s4_h2q);
  /* verilator lint_on WIDTHEXPAND */

  /* verilator lint_off UNUSEDSIGNAL */
  // The scaled values fit in 16 bits
  wire signed [ZW-1:0] s4_zai_s = s4_zai >>> s4_zshift;
  wire signed [ZW-1:0] s4_zaq_s = s4_zaq >>> s4_zshift;
  wire signed [ZW-1:0] s4_zbi_s = s4_zbi >>> s4_zshift;
  wire signed [ZW-1:0] s4_zbq_s = s4_zbq >>> s4_zshift;
  wire signed [HW-1:0] s4_h1i_s = s4_h1i >>> s4_hshift;
  wire signed [HW-1:0] s4_h1q_s = s4_h1q >>> s4_hshift;
  wire signed [HW-1:0] s4_h2i_s = s4_h2i >>> s4_hshift;
  wire signed [HW-1:0] s4_h2q_s = s4_h2q >>> s4_hshift;
  /* verilator lint_on UNUSEDSIGNAL */

  // The block index in the written row has already moved on, so use the one before
  reg [BLK_W-1:0] s4_blk_old;
  reg [BLK_W-1:0] s5_blk_old;
  reg [LEN_W-1:0] s4_len_old;
  reg [LEN_W-1:0] s5_len_old;
  reg [LEN_W-1:0] s4_plen_old;
  reg [LEN_W-1:0] s5_plen_old;
  reg [15:0] s4_phic;
  reg [15:0] s5_phic;

  always @(posedge clk) begin
    s4_blk_old <= q_blk;
    s5_blk_old <= s4_blk_old;
    s4_len_old <= q_len;
    s5_len_old <= s4_len_old;
    s4_plen_old <= q_plen;
    s5_plen_old <= s4_plen_old;
    s4_phic <= q_phic;
    s5_phic <= s4_phic;
  end

  // Share the four products between the sync halves and the squared-symbol pair.
  // Only the token that completes pilot block 0 needs the sync halves, and it
  // never closes a squared-symbol sub-block.
  wire s4_use_h = s4_block && (s4_blk_old == {BLK_W{1'b0}});
  wire signed [15:0] s4_ai = s4_use_h ? s4_h2i_s[15:0] : s4_zai_s[15:0];
  wire signed [15:0] s4_aq = s4_use_h ? s4_h2q_s[15:0] : s4_zaq_s[15:0];
  wire signed [15:0] s4_bi = s4_use_h ? s4_h1i_s[15:0] : s4_zbi_s[15:0];
  wire signed [15:0] s4_bq = s4_use_h ? s4_h1q_s[15:0] : s4_zbq_s[15:0];

  // ---------------------------------------------------------------------
  // Stage 5: registered products
  // ---------------------------------------------------------------------

  reg s5_valid;
  reg [TOK_W-1:0] s5_tok;
  reg [ROW_W-1:0] s5_row;
  reg s5_prod;
  reg s5_sclear;
  reg [3:0] s5_zshift;
  reg signed [31:0] s5_m_ii;
  reg signed [31:0] s5_m_qq;
  reg signed [31:0] s5_m_qi;
  reg signed [31:0] s5_m_iq;
  reg s5_block;
  reg s5_decide;
  reg [END_CODE_W-1:0] s5_code;
  reg signed [PW-1:0] s5_pi;
  reg signed [PW-1:0] s5_pq;
  reg [E_W-1:0] s5_e;
  reg [FREQ_W-1:0] s5_ftok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s5_valid <= 1'b0;
    else s5_valid <= s4_valid;
  end

  always @(posedge clk) begin
    s5_tok <= s4_tok;
    s5_row <= s4_row;
    s5_prod <= s4_prod;
    s5_sclear <= s4_sclear;
    s5_zshift <= s4_zshift[3:0];
    s5_m_ii <= s4_ai * s4_bi;
    s5_m_qq <= s4_aq * s4_bq;
    s5_m_qi <= s4_aq * s4_bi;
    s5_m_iq <= s4_ai * s4_bq;
    s5_block <= s4_block;
    s5_decide <= s4_decide;
    s5_code <= s4_code;
    s5_pi <= s4_pi;
    s5_pq <= s4_pq;
    s5_e <= s4_e;
    s5_ftok <= s4_ftok;
  end

  // ---------------------------------------------------------------------
  // Stage 6: accumulate S, write the row
  // ---------------------------------------------------------------------

  localparam S_LSB = O_S;

  wire signed [SW-1:0] s5_old_si = s5_row[S_LSB+:SW];
  wire signed [SW-1:0] s5_old_sq = s5_row[S_LSB+SW+:SW];
  wire signed [32:0] s5_p_i = {s5_m_ii[31], s5_m_ii} + {s5_m_qq[31], s5_m_qq};
  wire signed [32:0] s5_p_q = {s5_m_qi[31], s5_m_qi} - {s5_m_iq[31], s5_m_iq};
  wire signed [SW-1:0] s5_p_i_ext = {{(SW - 33) {s5_p_i[32]}}, s5_p_i};
  wire signed [SW-1:0] s5_p_q_ext = {{(SW - 33) {s5_p_q[32]}}, s5_p_q};
  wire [4:0] s5_pshift = {s5_zshift, 1'b0};
  wire signed [SW-1:0] s5_new_si = s5_sclear ? {SW{1'b0}} : (s5_prod ? s5_old_si + (s5_p_i_ext <<< s5_pshift) : s5_old_si);
  wire signed [SW-1:0] s5_new_sq = s5_sclear ? {SW{1'b0}} : (s5_prod ? s5_old_sq + (s5_p_q_ext <<< s5_pshift) : s5_old_sq);

  assign row_wr = s5_valid && (s5_tok[TOK_TYPE_LSB+:TOK_TYPE_W] != TOK_CLOSE);
  assign row_wr_ctx = s5_tok[TOK_ID_LSB+:CTX_W];
  assign row_wdata = {s5_row[ROW_W-1:S_LSB+2*SW], s5_new_sq, s5_new_si, s5_row[S_LSB-1:0]};

  // Hand the block results to the estimator
  wire signed [32:0] s5_q_i = s5_p_i;
  wire signed [32:0] s5_q_q = s5_p_q;

  plk_pil_est #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(s5_valid),
      .in_tok(s5_tok),
      .in_block(s5_block),
      .in_blk(s5_blk_old),
      .in_len(s5_len_old),
      .in_plen(s5_plen_old),
      .in_decide(s5_decide),
      .in_code(s5_code),
      .in_rate(s5_row[0+:CFG_RATE_W]),
      .in_pl16(s5_row[O_PL16]),
      .in_interp(s5_row[O_INTERP]),
      .in_f0(s5_row[O_F0+:FREQ_W]),
      .in_ftok(s5_ftok),
      .in_phic(s5_phic),
      .in_pi(s5_pi),
      .in_pq(s5_pq),
      .in_e(s5_e),
      .in_si(s5_old_si),
      .in_sq(s5_old_sq),
      .in_qi(s5_q_i),
      .in_qq(s5_q_q),
      .pend_wr(pend_wr),
      .pend_wr_ctx(pend_wr_ctx),
      .pend_wr_data(pend_wr_data),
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

endmodule
