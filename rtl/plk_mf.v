// Root-raised-cosine matched filter

module plk_mf (
    clk,
    rst_n,
    rot_tok_valid,
    rot_tok,
    mf_tok_valid,
    mf_tok
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"

  localparam LATENCY = 11;
  localparam TAPS = 33;
  localparam PAIRS = 17;
  localparam LANES = 5;
  localparam PHASES = 4;
  localparam LINE_W = TAPS * CPLX_W;
  localparam PROD_W = 2 * SMP_W + 1;
  localparam ACC_W = 38;

  input clk;
  input rst_n;

  input rot_tok_valid;
  input [TOK_W-1:0] rot_tok;

  output mf_tok_valid;
  output [TOK_W-1:0] mf_tok;

  // Input fields
  wire [TOK_TYPE_W-1:0] in_type = rot_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] in_ctx = rot_tok[TOK_ID_LSB+:CTX_W];
  wire in_present = rot_tok[TOK_ARG_LSB+ARG_PRESENT_BIT];
  wire in_sample = rot_tok_valid && (in_type == TOK_DATA) && in_present;
  wire in_start = rot_tok_valid && (in_type == TOK_START);

  // Delay lines, newest sample in the low word
  // The oldest sample of a line falls off the end when the line shifts
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LINE_W-1:0] line_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  reg line_wen_s2;
  reg [CTX_W-1:0] line_waddr_s2;
  reg [LINE_W-1:0] line_wdata_s2;

  plk_ram_1r1w #(
      .WIDTH(LINE_W),
      .DEPTH(NUM_CTX)
  ) u_line (
      .clk  (clk),
      .wen  (line_wen_s2),
      .waddr(line_waddr_s2),
      .wdata(line_wdata_s2),
      .ren  (in_sample),
      .raddr(in_ctx),
      .rdata(line_s1)
  );

  reg sample_s1;
  reg start_s1;
  reg [CTX_W-1:0] ctx_s1;
  reg [CPLX_W-1:0] smp_s1;
  reg rolloff_in_s1;
  reg [NUM_CTX-1:0] rolloff;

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
    ctx_s1 <= in_ctx;
    smp_s1 <= rot_tok[TOK_ARG_LSB+ARG_SMP_LSB+:CPLX_W];
    rolloff_in_s1 <= rot_tok[TOK_ARG_LSB+ARG_CFG_LSB+CFG_ROLLOFF_BIT];
  end

  // Keep each context's roll-off
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rolloff <= {NUM_CTX{1'b0}};
    end else if (start_s1) begin
      rolloff[ctx_s1] <= rolloff_in_s1;
    end
  end

  // Shift the sample in and write the line back
  wire [LINE_W-1:0] line_next_s1 = {line_s1[LINE_W-CPLX_W-1:0], smp_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_wen_s2 <= 1'b0;
    end else begin
      line_wen_s2 <= sample_s1 | start_s1;
    end
  end

  // Hold the written line for the four MAC phases. Tokens are at least four
  // cycles apart, so the next token replaces it only after the last phase.
  reg snap_rolloff;

  always @(posedge clk) begin
    line_waddr_s2 <= ctx_s1;
    if (sample_s1 | start_s1) line_wdata_s2 <= start_s1 ? {LINE_W{1'b0}} : line_next_s1;
    if (sample_s1) snap_rolloff <= rolloff[ctx_s1];
  end

  wire [LINE_W-1:0] snap = line_wdata_s2;

  // Phase strobes, one bit per pipeline step
  reg [PHASES-1:0] phase_pre;
  reg [PHASES-1:0] phase_mul;
  reg [PHASES-1:0] phase_tree;
  reg [PHASES-1:0] phase_part;
  reg [PHASES-1:0] phase_acc;
  reg acc_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_pre  <= {PHASES{1'b0}};
      phase_mul  <= {PHASES{1'b0}};
      phase_tree <= {PHASES{1'b0}};
      phase_part <= {PHASES{1'b0}};
      phase_acc  <= {PHASES{1'b0}};
      acc_done   <= 1'b0;
    end else begin
      phase_pre  <= {phase_pre[PHASES-2:0], sample_s1};
      phase_mul  <= phase_pre;
      phase_tree <= phase_mul;
      phase_part <= phase_tree;
      phase_acc  <= phase_part;
      acc_done   <= phase_acc[PHASES-1];
    end
  end

  // Phase number seen by the pre-adders
  reg [1:0] phase_num;
  always @(*) begin
    case (phase_pre)
      4'b0010: phase_num = 2'd1;
      4'b0100: phase_num = 2'd2;
      4'b1000: phase_num = 2'd3;
      default: phase_num = 2'd0;
    endcase
  end

  reg signed [PROD_W-1:0] prod_i[0:LANES-1];
  reg signed [PROD_W-1:0] prod_q[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [4:0] pair_index = phase_num * 5 + lane;
      reg [CPLX_W-1:0] near;
      reg [CPLX_W-1:0] far;
      reg signed [SMP_W:0] pre_i;
      reg signed [SMP_W:0] pre_q;
      reg [4:0] tap_index;
      reg tap_rolloff;
      wire signed [COEF_W-1:0] tap;

      // Select the pair for this phase from the four fixed positions of the lane
      wire [CPLX_W-1:0] near_tap[0:PHASES-1];
      wire [CPLX_W-1:0] far_tap[0:PHASES-1];
      genvar phase;
      for (phase = 0; phase < PHASES; phase = phase + 1) begin : g_phase
        localparam integer PAIR = LANES * phase + lane;
        if (PAIR < PAIRS - 1) begin : g_pair
          assign near_tap[phase] = snap[PAIR*CPLX_W+:CPLX_W];
          assign far_tap[phase]  = snap[(TAPS-1-PAIR)*CPLX_W+:CPLX_W];
        end else if (PAIR == PAIRS - 1) begin : g_center
          assign near_tap[phase] = snap[PAIR*CPLX_W+:CPLX_W];
          assign far_tap[phase]  = {CPLX_W{1'b0}};
        end else begin : g_none
          assign near_tap[phase] = {CPLX_W{1'b0}};
          assign far_tap[phase]  = {CPLX_W{1'b0}};
        end
      end

      always @(*) begin
        near = near_tap[phase_num];
        far  = far_tap[phase_num];
      end

      // Add the symmetric pair
      always @(posedge clk) begin
        pre_i <= $signed(
            {near[SMP_W-1], near[SMP_W-1:0]}
        ) + $signed(
            {far[SMP_W-1], far[SMP_W-1:0]}
        );
        pre_q <= $signed(
            {near[CPLX_W-1], near[CPLX_W-1:SMP_W]}
        ) + $signed(
            {far[CPLX_W-1], far[CPLX_W-1:SMP_W]}
        );
        tap_index <= (pair_index < PAIRS) ? pair_index : 5'd0;
        tap_rolloff <= snap_rolloff;
      end

      plk_mf_taps u_taps (
          .rolloff(tap_rolloff),
          .index(tap_index),
          .tap(tap)
      );

      // Multiply by the tap
      always @(posedge clk) begin
        prod_i[lane] <= pre_i * tap;
        prod_q[lane] <= pre_q * tap;
      end
    end
  endgenerate

  // Sum the lanes in two levels
  localparam TREE_W = PROD_W + 3;
  reg signed [TREE_W-1:0] tree_i[0:2];
  reg signed [TREE_W-1:0] tree_q[0:2];
  reg signed [TREE_W-1:0] part_i;
  reg signed [TREE_W-1:0] part_q;
  wire signed [TREE_W-1:0] wide_i[0:LANES-1];
  wire signed [TREE_W-1:0] wide_q[0:LANES-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_wide
      assign wide_i[lane] = {{(TREE_W - PROD_W) {prod_i[lane][PROD_W-1]}}, prod_i[lane]};
      assign wide_q[lane] = {{(TREE_W - PROD_W) {prod_q[lane][PROD_W-1]}}, prod_q[lane]};
    end
  endgenerate

  always @(posedge clk) begin
    tree_i[0] <= wide_i[0] + wide_i[1];
    tree_i[1] <= wide_i[2] + wide_i[3];
    tree_i[2] <= wide_i[4];
    tree_q[0] <= wide_q[0] + wide_q[1];
    tree_q[1] <= wide_q[2] + wide_q[3];
    tree_q[2] <= wide_q[4];
    part_i <= tree_i[0] + tree_i[1] + tree_i[2];
    part_q <= tree_q[0] + tree_q[1] + tree_q[2];
  end

  // Accumulate the four phases
  reg signed  [ACC_W-1:0] acc_i;
  reg signed  [ACC_W-1:0] acc_q;
  wire signed [ACC_W-1:0] part_wide_i = {{(ACC_W - TREE_W) {part_i[TREE_W-1]}}, part_i};
  wire signed [ACC_W-1:0] part_wide_q = {{(ACC_W - TREE_W) {part_q[TREE_W-1]}}, part_q};

  always @(posedge clk) begin
    if (phase_acc[0]) begin
      acc_i <= part_wide_i;
      acc_q <= part_wide_q;
    end else if (|phase_acc[PHASES-1:1]) begin
      acc_i <= acc_i + part_wide_i;
      acc_q <= acc_q + part_wide_q;
    end
  end

  // Round and saturate
  // The low 15 bits of the sum drop out in the shift
  /* verilator lint_off UNUSEDSIGNAL */
  function [SMP_W-1:0] round_sat;
    input signed [ACC_W-1:0] value;
    reg signed [ ACC_W-1:0] sum;
    reg signed [ACC_W-16:0] shifted;
    begin
      sum = value + 38'sd16384;
      shifted = sum[ACC_W-1:15];
      if (shifted > 23'sd32767) round_sat = 16'h7fff;
      else if (shifted < -23'sd32768) round_sat = 16'h8000;
      else round_sat = shifted[SMP_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [CPLX_W-1:0] filt_out = {round_sat(acc_q), round_sat(acc_i)};

  // Delay the token and attach the filter output
  wire delay_valid;
  wire [TOK_W-1:0] delay_tok;

  plk_rot_tok_delay #(
      .TOK_BITS(TOK_W),
      .LATENCY(LATENCY - 1),
      .DEPTH(4)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rot_tok_valid),
      .in_tok(rot_tok),
      .out_valid(delay_valid),
      .out_tok(delay_tok)
  );

  reg mf_tok_valid_q;
  reg [TOK_W-1:0] mf_tok_q;
  wire [TOK_ARG_W-1:0] sample_arg = {{(TOK_ARG_W - ARG_PRESENT_BIT - 1) {1'b0}}, 1'b1, filt_out};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_tok_valid_q <= 1'b0;
    end else begin
      mf_tok_valid_q <= delay_valid;
    end
  end

  always @(posedge clk) begin
    if (acc_done) begin
      mf_tok_q <= {sample_arg, delay_tok[TOK_ARG_LSB-1:0]};
    end else begin
      mf_tok_q <= delay_tok;
    end
  end

  assign mf_tok_valid = mf_tok_valid_q;
  assign mf_tok = mf_tok_q;

endmodule
