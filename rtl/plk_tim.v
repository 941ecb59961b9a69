// Symbol timing recovery

module plk_tim (
    clk,
    rst_n,
    mf_tok_valid,
    mf_tok,
    tim_tok_valid,
    tim_tok
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"

  localparam LATENCY = 10;
  localparam POS_W = 20;
  localparam MU_W = 12;
  localparam PHASE_W = 14;
  localparam LINE_W = 36;
  localparam SQ_W = 24;
  localparam HIST_W = 3 * CPLX_W;
  localparam STATE_W = HIST_W + 1 + ARG_SYMIDX_W + 2;
  localparam ACC_ROW_W = 2 * LINE_W;
  localparam WRITE_STAGE = 23;
  localparam START_POS = 20 * 4096;
  localparam LEAK = 1;
  localparam signed [PHASE_W-1:0] STEP_LIMIT = 14'sd4096;

  input clk;
  input rst_n;

  input mf_tok_valid;
  input [TOK_W-1:0] mf_tok;

  output tim_tok_valid;
  output [TOK_W-1:0] tim_tok;

  // Input fields
  wire [TOK_TYPE_W-1:0] in_type = mf_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] in_ctx = mf_tok[TOK_ID_LSB+:CTX_W];
  wire in_present = mf_tok[TOK_ARG_LSB+ARG_PRESENT_BIT];
  wire in_sample = mf_tok_valid && (in_type == TOK_DATA) && in_present;
  wire in_start = mf_tok_valid && (in_type == TOK_START);

  reg sample_s1;
  reg start_s1;
  reg [CTX_W-1:0] ctx_s1;
  reg [CPLX_W-1:0] smp_s1;
  reg [CFG_RATE_W-1:0] rcode_s1;
  reg [TFRAC_W-1:0] tfrac_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s1 <= 1'b0;
      start_s1  <= 1'b0;
    end else begin
      sample_s1 <= in_sample;
      start_s1  <= in_start;
    end
  end

  always @(posedge clk) begin
    ctx_s1   <= in_ctx;
    smp_s1   <= mf_tok[TOK_ARG_LSB+ARG_SMP_LSB+:CPLX_W];
    rcode_s1 <= mf_tok[TOK_ARG_LSB+ARG_CFG_LSB+CFG_RATE_LSB+:CFG_RATE_W];
    tfrac_s1 <= mf_tok[TOK_ARG_LSB+ARG_TFRAC_LSB+:TFRAC_W];
  end

  // State rows: history and counters, line accumulators, strobe position
  wire [STATE_W-1:0] state_s1;
  reg state_wen_s2;
  reg [CTX_W-1:0] state_waddr_s2;
  reg [STATE_W-1:0] state_wdata_s2;

  plk_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CTX)
  ) u_state (
      .clk  (clk),
      .wen  (state_wen_s2),
      .waddr(state_waddr_s2),
      .wdata(state_wdata_s2),
      .ren  (in_sample),
      .raddr(in_ctx),
      .rdata(state_s1)
  );

  wire [POS_W-1:0] pos_s1;
  reg pos_wen;
  reg [CTX_W-1:0] pos_waddr;
  reg [POS_W-1:0] pos_wdata;

  plk_ram_1r1w #(
      .WIDTH(POS_W),
      .DEPTH(NUM_CTX)
  ) u_pos (
      .clk  (clk),
      .wen  (pos_wen),
      .waddr(pos_waddr),
      .wdata(pos_wdata),
      .ren  (in_sample),
      .raddr(in_ctx),
      .rdata(pos_s1)
  );

  // State fields
  wire [1:0] quarter_s1 = state_s1[1:0];
  wire [ARG_SYMIDX_W-1:0] symidx_s1 = state_s1[2+:ARG_SYMIDX_W];
  wire line_on_s1 = state_s1[2+ARG_SYMIDX_W];
  wire [HIST_W-1:0] hist_s1 = state_s1[3+ARG_SYMIDX_W+:HIST_W];
  wire [CPLX_W-1:0] prev1_s1 = hist_s1[0*CPLX_W+:CPLX_W];
  wire [CPLX_W-1:0] prev2_s1 = hist_s1[1*CPLX_W+:CPLX_W];
  wire [CPLX_W-1:0] prev3_s1 = hist_s1[2*CPLX_W+:CPLX_W];

  // Strobe test, next strobe within [n-2, n-1)
  wire signed [POS_W-1:0] pos_signed_s1 = pos_s1;
  wire strobe_s1 = sample_s1 && (pos_s1[POS_W-1:MU_W] == {{(POS_W - MU_W - 1) {1'b1}}, 1'b0});
  wire [MU_W-1:0] mu_s1 = pos_s1[MU_W-1:0];
  wire block_end_s1 = strobe_s1 && line_on_s1 && (symidx_s1[5:0] == 6'd7);
  wire line_start_s1 = strobe_s1 && (symidx_s1 == 16'd7);

  // Strobe phase modulo one symbol, for the unwrap
  wire [PHASE_W-1:0] strobe_phase_s1 = pos_s1[PHASE_W-1:0] + {quarter_s1, {MU_W{1'b0}}};

  // Initial position from the t_sync fraction
  wire signed [PHASE_W-1:0] frac_offset_s1 = $signed({2'b00, tfrac_s1, 4'd0}) - 14'sd8192;
  wire signed [PHASE_W-1:0] frac_scaled_s1 = frac_offset_s1 >>> rcode_s1;
  wire signed [POS_W-1:0] start_pos_s1 = START_POS + {{(POS_W - PHASE_W) {frac_scaled_s1[PHASE_W-1]}}, frac_scaled_s1};

  // Advance the position by one sample, or by one symbol less a sample on a strobe
  wire signed [POS_W-1:0] pos_step_s1 = strobe_s1 ? pos_signed_s1 + 20'sd12288 : pos_signed_s1 - 20'sd4096;

  // Write back history and counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_wen_s2 <= 1'b0;
    end else begin
      state_wen_s2 <= sample_s1 | start_s1;
    end
  end

  always @(posedge clk) begin
    state_waddr_s2 <= ctx_s1;
    if (start_s1) begin
      state_wdata_s2 <= {STATE_W{1'b0}};
    end else begin
      state_wdata_s2 <= {
        prev2_s1,
        prev1_s1,
        smp_s1,
        line_on_s1 | line_start_s1,
        symidx_s1 + {{(ARG_SYMIDX_W - 1) {1'b0}}, strobe_s1},
        quarter_s1 + 2'd1
      };
    end
  end

  // Interpolate I and Q
  wire [SMP_W-1:0] sym_i_s9;
  wire [SMP_W-1:0] sym_q_s9;

  plk_tim_farrow u_farrow_i (
      .clk  (clk),
      .in_a (prev3_s1[0+:SMP_W]),
      .in_b (prev2_s1[0+:SMP_W]),
      .in_c (prev1_s1[0+:SMP_W]),
      .in_d (smp_s1[0+:SMP_W]),
      .in_mu(mu_s1),
      .out_y(sym_i_s9)
  );

  plk_tim_farrow u_farrow_q (
      .clk  (clk),
      .in_a (prev3_s1[SMP_W+:SMP_W]),
      .in_b (prev2_s1[SMP_W+:SMP_W]),
      .in_c (prev1_s1[SMP_W+:SMP_W]),
      .in_d (smp_s1[SMP_W+:SMP_W]),
      .in_mu(mu_s1),
      .out_y(sym_q_s9)
  );

  // Square the magnitude
  wire signed [SMP_W-1:0] x_i_s1 = smp_s1[0+:SMP_W];
  wire signed [SMP_W-1:0] x_q_s1 = smp_s1[SMP_W+:SMP_W];
  reg signed [2*SMP_W-1:0] sq_i_s2;
  reg signed [2*SMP_W-1:0] sq_q_s2;
  reg [1:0] quarter_s2;
  reg line_en_s2;

  always @(posedge clk) begin
    sq_i_s2 <= x_i_s1 * x_i_s1;
    sq_q_s2 <= x_q_s1 * x_q_s1;
    quarter_s2 <= quarter_s1;
    line_en_s2 <= sample_s1 && line_on_s1;
  end

  // Place the squared magnitude on the spectral line
  /* verilator lint_off UNUSEDSIGNAL */
  // The low 8 bits of the power are dropped
  wire [2*SMP_W-1:0] power_s2 = sq_i_s2 + sq_q_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SQ_W:0] power_pos_s2 = {1'b0, power_s2[2*SMP_W-1:8]};
  reg signed [SQ_W:0] delta_re_s3;
  reg signed [SQ_W:0] delta_im_s3;

  always @(posedge clk) begin
    delta_re_s3 <= {(SQ_W + 1) {1'b0}};
    delta_im_s3 <= {(SQ_W + 1) {1'b0}};
    if (line_en_s2) begin
      case (quarter_s2)
        2'd0: delta_re_s3 <= power_pos_s2;
        2'd1: delta_im_s3 <= -power_pos_s2;
        2'd2: delta_re_s3 <= -power_pos_s2;
        default: delta_im_s3 <= power_pos_s2;
      endcase
    end
  end

  // Per-token control carried down the pipeline
  reg [WRITE_STAGE-1:2] write_pipe;
  reg [WRITE_STAGE-1:2] strobe_pipe;
  reg [WRITE_STAGE-1:2] block_end_pipe;
  reg [3:2] start_pipe;
  reg [CTX_W-1:0] ctx_pipe[2:WRITE_STAGE-1];
  reg [POS_W-1:0] pos_pipe[2:WRITE_STAGE-1];
  reg [PHASE_W-1:0] phase_pipe[2:WRITE_STAGE-1];
  reg [ARG_SYMIDX_W-1:0] symidx_pipe[2:LATENCY-1];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pipe <= {(WRITE_STAGE - 2) {1'b0}};
      strobe_pipe <= {(WRITE_STAGE - 2) {1'b0}};
      block_end_pipe <= {(WRITE_STAGE - 2) {1'b0}};
      start_pipe <= 2'b00;
    end else begin
      write_pipe <= {write_pipe[WRITE_STAGE-2:2], sample_s1 | start_s1};
      strobe_pipe <= {strobe_pipe[WRITE_STAGE-2:2], strobe_s1};
      block_end_pipe <= {block_end_pipe[WRITE_STAGE-2:2], block_end_s1};
      start_pipe <= {start_pipe[2], start_s1};
    end
  end

  always @(posedge clk) begin
    ctx_pipe[2] <= ctx_s1;
    pos_pipe[2] <= start_s1 ? start_pos_s1 : pos_step_s1;
    phase_pipe[2] <= strobe_phase_s1;
    symidx_pipe[2] <= symidx_s1;
    for (stage = 3; stage < WRITE_STAGE; stage = stage + 1) begin
      ctx_pipe[stage]   <= ctx_pipe[stage-1];
      pos_pipe[stage]   <= pos_pipe[stage-1];
      phase_pipe[stage] <= phase_pipe[stage-1];
    end
    for (stage = 3; stage < LATENCY; stage = stage + 1) begin
      symidx_pipe[stage] <= symidx_pipe[stage-1];
    end
  end

  // Accumulate the line, reading the row two stages late
  wire [ACC_ROW_W-1:0] line_s3;
  reg line_wen_s4;
  reg [CTX_W-1:0] line_waddr_s4;
  reg [ACC_ROW_W-1:0] line_wdata_s4;
  reg signed [LINE_W-1:0] line_re_s4;
  reg signed [LINE_W-1:0] line_im_s4;

  plk_ram_1r1w #(
      .WIDTH(ACC_ROW_W),
      .DEPTH(NUM_CTX)
  ) u_line (
      .clk  (clk),
      .wen  (line_wen_s4),
      .waddr(line_waddr_s4),
      .wdata(line_wdata_s4),
      .ren  (write_pipe[2]),
      .raddr(ctx_pipe[2]),
      .rdata(line_s3)
  );

  wire signed [LINE_W-1:0] line_re_s3 = line_s3[0+:LINE_W];
  wire signed [LINE_W-1:0] line_im_s3 = line_s3[LINE_W+:LINE_W];
  wire signed [LINE_W-1:0] sum_re_s3 = line_re_s3 + {{(LINE_W - SQ_W - 1) {delta_re_s3[SQ_W]}}, delta_re_s3};
  wire signed [LINE_W-1:0] sum_im_s3 = line_im_s3 + {{(LINE_W - SQ_W - 1) {delta_im_s3[SQ_W]}}, delta_im_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wen_s4 <= 1'b0;
    end else begin
      line_wen_s4 <= write_pipe[3];
    end
  end

  always @(posedge clk) begin
    line_waddr_s4 <= ctx_pipe[3];
    line_re_s4 <= sum_re_s3;
    line_im_s4 <= sum_im_s3;
    if (start_pipe[3]) begin
      line_wdata_s4 <= {ACC_ROW_W{1'b0}};
    end else if (block_end_pipe[3]) begin
      // Keep half the line so that each estimate also weighs the earlier blocks
      line_wdata_s4 <= {sum_im_s3 - (sum_im_s3 >>> LEAK), sum_re_s3 - (sum_re_s3 >>> LEAK)};
    end else begin
      line_wdata_s4 <= {sum_im_s3, sum_re_s3};
    end
  end

  // Angle of the line
  wire [15:0] angle_s21;

  plk_tim_cordic u_cordic (
      .clk(clk),
      .in_re(line_re_s4),
      .in_im(line_im_s4),
      .out_angle(angle_s21)
  );

  // Unwrap the estimate against the strobe phase
  /* verilator lint_off UNUSEDSIGNAL */
  // Two angle bits lie below the 1/4096-sample grid
  wire [15:0] angle_neg_s21 = -angle_s21;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] estimate_s21 = angle_neg_s21[15:2];
  wire [PHASE_W-1:0] offset_s21 = estimate_s21 - phase_pipe[WRITE_STAGE-2];
  reg signed [PHASE_W-1:0] correction_s22;

  // Limit each step to a quarter symbol. A noisy block could otherwise move the grid far enough
  // for the next estimate to unwrap onto the neighbouring symbol.
  always @(posedge clk) begin
    case (offset_s21[PHASE_W-1-:2])
      2'b01:   correction_s22 <= STEP_LIMIT;
      2'b10:   correction_s22 <= -STEP_LIMIT;
      default: correction_s22 <= offset_s21;
    endcase
  end

  // Write the strobe position back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_wen <= 1'b0;
    end else begin
      pos_wen <= write_pipe[WRITE_STAGE-1];
    end
  end

  always @(posedge clk) begin
    pos_waddr <= ctx_pipe[WRITE_STAGE-1];
    if (block_end_pipe[WRITE_STAGE-1]) begin
      pos_wdata <= pos_pipe[WRITE_STAGE-1] + {{(POS_W - PHASE_W) {correction_s22[PHASE_W-1]}}, correction_s22};
    end else begin
      pos_wdata <= pos_pipe[WRITE_STAGE-1];
    end
  end

  // Delay the token and attach the symbol
  wire delay_valid;
  wire [TOK_W-1:0] delay_tok;

  plk_rot_tok_delay #(
      .TOK_BITS(TOK_W),
      .LATENCY(LATENCY - 1),
      .DEPTH(4)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mf_tok_valid),
      .in_tok(mf_tok),
      .out_valid(delay_valid),
      .out_tok(delay_tok)
  );

  wire is_data_out = (delay_tok[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_DATA);
  wire [TOK_ARG_W-1:0] strobe_arg = {
    {(TOK_ARG_W - ARG_SYMIDX_LSB - ARG_SYMIDX_W) {1'b0}},
    symidx_pipe[LATENCY-1],
    1'b1,
    sym_q_s9,
    sym_i_s9
  };

  reg tim_tok_valid_q;
  reg [TOK_W-1:0] tim_tok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_tok_valid_q <= 1'b0;
    end else begin
      tim_tok_valid_q <= delay_valid;
    end
  end

  always @(posedge clk) begin
    if (strobe_pipe[LATENCY-1]) begin
      tim_tok_q <= {strobe_arg, delay_tok[TOK_ARG_LSB-1:0]};
    end else if (is_data_out) begin
      tim_tok_q <= {{TOK_ARG_W{1'b0}}, delay_tok[TOK_ARG_LSB-1:0]};
    end else begin
      tim_tok_q <= delay_tok;
    end
  end

  assign tim_tok_valid = tim_tok_valid_q;
  assign tim_tok = tim_tok_q;

endmodule
