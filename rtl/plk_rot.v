// Carrier rotator and halfband decimation

module plk_rot (
    clk,
    rst_n,
    chz_tok_valid,
    chz_tok,
    pil_upd_valid,
    pil_upd_id,
    pil_upd_frame,
    pil_upd_freq,
    pil_upd_rate,
    rot_tok_valid,
    rot_tok
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"

  localparam LATENCY = 17;
  localparam PHASE_W = 32;
  localparam FACC_W = 48;
  localparam FFRAC_W = FACC_W - FREQ_W;
  localparam CNT_W3 = 3;
  localparam NCO_W = PHASE_W + FACC_W + RATE_W + CFG_RATE_W + CNT_W3;
  localparam PEND_W = FRAME_W + FREQ_W + RATE_W;
  localparam TABLE_W = 15;

  // Stage of each halfband output in the pipeline
  localparam HB1_IN = 7;
  localparam HB_LAT = 3;
  localparam OUT_STAGE = HB1_IN + 3 * HB_LAT;

  input clk;
  input rst_n;

  input chz_tok_valid;
  input [TOK_W-1:0] chz_tok;

  input pil_upd_valid;
  // Ids at or above NUM_CTX never occur, so the upper bits go unused in small builds
  /* verilator lint_off UNUSEDSIGNAL */
  input [ID_W-1:0] pil_upd_id;
  /* verilator lint_on UNUSEDSIGNAL */
  input [FRAME_W-1:0] pil_upd_frame;
  input [FREQ_W-1:0] pil_upd_freq;
  input [RATE_W-1:0] pil_upd_rate;

  output rot_tok_valid;
  output [TOK_W-1:0] rot_tok;

  // Input fields
  wire [TOK_TYPE_W-1:0] in_type = chz_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] in_ctx = chz_tok[TOK_ID_LSB+:CTX_W];
  wire in_data = chz_tok_valid && (in_type == TOK_DATA);
  wire in_start = chz_tok_valid && (in_type == TOK_START);

  // Pending updates
  reg [NUM_CTX-1:0] pend_valid;
  wire [PEND_W-1:0] pend_row_s1;
  reg pend_valid_s1;

  plk_ram_1r1w #(
      .WIDTH(PEND_W),
      .DEPTH(NUM_CTX)
  ) u_pend (
      .clk  (clk),
      .wen  (pil_upd_valid),
      .waddr(pil_upd_id[CTX_W-1:0]),
      .wdata({pil_upd_rate, pil_upd_freq, pil_upd_frame}),
      .ren  (in_data),
      .raddr(in_ctx),
      .rdata(pend_row_s1)
  );

  // NCO rows
  wire [NCO_W-1:0] nco_row_s1;
  reg nco_wen_s2;
  reg [CTX_W-1:0] nco_waddr_s2;
  reg [NCO_W-1:0] nco_wdata_s2;

  plk_ram_1r1w #(
      .WIDTH(NCO_W),
      .DEPTH(NUM_CTX)
  ) u_nco (
      .clk  (clk),
      .wen  (nco_wen_s2),
      .waddr(nco_waddr_s2),
      .wdata(nco_wdata_s2),
      .ren  (in_data),
      .raddr(in_ctx),
      .rdata(nco_row_s1)
  );

  // Stage 1 token fields
  reg data_s1;
  reg start_s1;
  reg [CTX_W-1:0] ctx_s1;
  reg [FRAME_W-1:0] frame_s1;
  reg [CPLX_W-1:0] smp_s1;
  reg [FREQ_W-1:0] start_freq_s1;
  reg [CFG_RATE_W-1:0] start_rate_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_s1  <= 1'b0;
      start_s1 <= 1'b0;
    end else begin
      data_s1  <= in_data;
      start_s1 <= in_start;
    end
  end

  always @(posedge clk) begin
    ctx_s1 <= in_ctx;
    frame_s1 <= chz_tok[TOK_FRAME_LSB+:FRAME_W];
    smp_s1 <= chz_tok[TOK_ARG_LSB+ARG_SMP_LSB+:CPLX_W];
    start_freq_s1 <= chz_tok[TOK_ARG_LSB+ARG_FREQ_LSB+:FREQ_W];
    start_rate_s1 <= chz_tok[TOK_ARG_LSB+ARG_CFG_LSB+CFG_RATE_LSB+:CFG_RATE_W];
    pend_valid_s1 <= pend_valid[in_ctx];
  end

  // NCO row fields
  wire [PHASE_W-1:0] phase_s1 = nco_row_s1[0+:PHASE_W];
  wire [FACC_W-1:0] facc_s1 = nco_row_s1[PHASE_W+:FACC_W];
  wire [RATE_W-1:0] rate_s1 = nco_row_s1[PHASE_W+FACC_W+:RATE_W];
  wire [CFG_RATE_W-1:0] rcode_s1 = nco_row_s1[PHASE_W+FACC_W+RATE_W+:CFG_RATE_W];
  wire [CNT_W3-1:0] count_s1 = nco_row_s1[PHASE_W+FACC_W+RATE_W+CFG_RATE_W+:CNT_W3];

  wire [FRAME_W-1:0] pend_frame_s1 = pend_row_s1[0+:FRAME_W];
  wire [FREQ_W-1:0] pend_freq_s1 = pend_row_s1[FRAME_W+:FREQ_W];
  wire [RATE_W-1:0] pend_rate_s1 = pend_row_s1[FRAME_W+FREQ_W+:RATE_W];

  // Apply an update due at this frame
  wire upd_hit_s1 = data_s1 && pend_valid_s1 && (pend_frame_s1 == frame_s1);
  wire [FACC_W-1:0] facc_use_s1 = upd_hit_s1 ? {pend_freq_s1, {FFRAC_W{1'b0}}} : facc_s1;
  wire [RATE_W-1:0] rate_use_s1 = upd_hit_s1 ? pend_rate_s1 : rate_s1;

  // Advance phase and frequency
  wire [PHASE_W-1:0] phase_next_s1 = phase_s1 + facc_use_s1[FACC_W-1-:PHASE_W];
  wire [FACC_W-1:0] facc_next_s1 = facc_use_s1 + {{FFRAC_W{rate_use_s1[RATE_W-1]}}, rate_use_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_wen_s2 <= 1'b0;
    end else begin
      nco_wen_s2 <= data_s1 | start_s1;
    end
  end

  always @(posedge clk) begin
    nco_waddr_s2 <= ctx_s1;
    if (start_s1) begin
      nco_wdata_s2 <= {
        {CNT_W3{1'b0}},
        start_rate_s1,
        {RATE_W{1'b0}},
        start_freq_s1,
        {FFRAC_W{1'b0}},
        {PHASE_W{1'b0}}
      };
    end else begin
      nco_wdata_s2 <= {count_s1 + 1'b1, rcode_s1, rate_use_s1, facc_next_s1, phase_next_s1};
    end
  end

  // Track pending updates, a new update wins over a clear
  wire [NUM_CTX-1:0] ctx_one = {{(NUM_CTX - 1) {1'b0}}, 1'b1};
  wire [NUM_CTX-1:0] pend_set = pil_upd_valid ? ctx_one << pil_upd_id[CTX_W-1:0] : {NUM_CTX{1'b0}};
  wire [NUM_CTX-1:0] pend_clear = (upd_hit_s1 || start_s1) ? ctx_one << ctx_s1 : {NUM_CTX{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= {NUM_CTX{1'b0}};
    end else begin
      pend_valid <= (pend_valid & ~pend_clear) | pend_set;
    end
  end

  // Per-token control carried down the pipeline
  reg [OUT_STAGE:2] data_pipe;
  reg [OUT_STAGE:2] start_pipe;
  reg [CTX_W-1:0] ctx_pipe[2:OUT_STAGE];
  reg [CNT_W3-1:0] count_pipe[2:OUT_STAGE];
  reg [CFG_RATE_W-1:0] rcode_pipe[2:OUT_STAGE];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_pipe  <= {(OUT_STAGE - 1) {1'b0}};
      start_pipe <= {(OUT_STAGE - 1) {1'b0}};
    end else begin
      data_pipe  <= {data_pipe[OUT_STAGE-1:2], data_s1};
      start_pipe <= {start_pipe[OUT_STAGE-1:2], start_s1};
    end
  end

  always @(posedge clk) begin
    ctx_pipe[2]   <= ctx_s1;
    count_pipe[2] <= count_s1;
    rcode_pipe[2] <= rcode_s1;
    for (stage = 3; stage <= OUT_STAGE; stage = stage + 1) begin
      ctx_pipe[stage]   <= ctx_pipe[stage-1];
      count_pipe[stage] <= count_pipe[stage-1];
      rcode_pipe[stage] <= rcode_pipe[stage-1];
    end
  end

  // Look up the quarter-wave table
  reg [9:0] angle_s2;
  reg [CPLX_W-1:0] smp_s2;
  reg [CPLX_W-1:0] smp_s3;
  reg [CPLX_W-1:0] smp_s4;
  wire [TABLE_W-1:0] sin_near_s2;
  wire [TABLE_W-1:0] sin_far_s2;

  always @(posedge clk) begin
    angle_s2 <= phase_s1[PHASE_W-1-:10];
    smp_s2   <= smp_s1;
    smp_s3   <= smp_s2;
    smp_s4   <= smp_s3;
  end

  plk_rot_sin u_sin_near (
      .index(angle_s2[7:0]),
      .value(sin_near_s2)
  );

  plk_rot_sin u_sin_far (
      .index(~angle_s2[7:0]),
      .value(sin_far_s2)
  );

  reg [1:0] quadrant_s3;
  reg signed [SMP_W-1:0] near_s3;
  reg signed [SMP_W-1:0] far_s3;

  always @(posedge clk) begin
    quadrant_s3 <= angle_s2[9:8];
    near_s3 <= $signed({1'b0, sin_near_s2});
    far_s3 <= $signed({1'b0, sin_far_s2});
  end

  // Map the quadrant onto cosine and sine
  reg signed [SMP_W-1:0] cos_s4;
  reg signed [SMP_W-1:0] sin_s4;

  always @(posedge clk) begin
    case (quadrant_s3)
      2'd0: begin
        cos_s4 <= far_s3;
        sin_s4 <= near_s3;
      end
      2'd1: begin
        cos_s4 <= -near_s3;
        sin_s4 <= far_s3;
      end
      2'd2: begin
        cos_s4 <= -far_s3;
        sin_s4 <= -near_s3;
      end
      default: begin
        cos_s4 <= near_s3;
        sin_s4 <= -far_s3;
      end
    endcase
  end

  // Multiply by exp(-j theta)
  wire signed [  SMP_W-1:0] x_i_s4 = smp_s4[0+:SMP_W];
  wire signed [  SMP_W-1:0] x_q_s4 = smp_s4[SMP_W+:SMP_W];
  reg signed  [2*SMP_W-1:0] prod_ic_s5;
  reg signed  [2*SMP_W-1:0] prod_qs_s5;
  reg signed  [2*SMP_W-1:0] prod_qc_s5;
  reg signed  [2*SMP_W-1:0] prod_is_s5;

  always @(posedge clk) begin
    prod_ic_s5 <= x_i_s4 * cos_s4;
    prod_qs_s5 <= x_q_s4 * sin_s4;
    prod_qc_s5 <= x_q_s4 * cos_s4;
    prod_is_s5 <= x_i_s4 * sin_s4;
  end

  // Round the sums
  /* verilator lint_off UNUSEDSIGNAL */
  // The low 15 bits drop out in the shift
  wire signed [2*SMP_W:0] mix_i_s5 = prod_ic_s5 + prod_qs_s5 + 33'sd16384;
  wire signed [2*SMP_W:0] mix_q_s5 = prod_qc_s5 - prod_is_s5 + 33'sd16384;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed  [SMP_W+1:0] mix_i_s6;
  reg signed  [SMP_W+1:0] mix_q_s6;

  always @(posedge clk) begin
    mix_i_s6 <= mix_i_s5[2*SMP_W:15];
    mix_q_s6 <= mix_q_s5[2*SMP_W:15];
  end

  // Saturate the mixer output
  reg [CPLX_W-1:0] mix_s7;

  function [SMP_W-1:0] sat16;
    input signed [SMP_W+1:0] value;
    begin
      if (value > 18'sd32767) sat16 = 16'h7fff;
      else if (value < -18'sd32768) sat16 = 16'h8000;
      else sat16 = value[SMP_W-1:0];
    end
  endfunction

  always @(posedge clk) begin
    mix_s7 <= {sat16(mix_q_s6), sat16(mix_i_s6)};
  end

  // Halfband cascade
  wire [CPLX_W-1:0] hb1_out;
  wire [CPLX_W-1:0] hb2_out;
  wire [CPLX_W-1:0] hb3_out;
  wire [CFG_RATE_W-1:0] rcode_hb1 = rcode_pipe[HB1_IN];
  wire [CFG_RATE_W-1:0] rcode_hb2 = rcode_pipe[HB1_IN+HB_LAT];
  wire [CFG_RATE_W-1:0] rcode_hb3 = rcode_pipe[HB1_IN+2*HB_LAT];
  wire [1:0] count_hb2 = count_pipe[HB1_IN+HB_LAT][1:0];
  wire [CNT_W3-1:0] count_hb3 = count_pipe[HB1_IN+2*HB_LAT];

  plk_rot_hb #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_hb1 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_pipe[HB1_IN] && (rcode_hb1 != RATE_160K)),
      .in_start(start_pipe[HB1_IN]),
      .in_id(ctx_pipe[HB1_IN]),
      .in_odd(count_pipe[HB1_IN][0]),
      .in_smp(mix_s7),
      .out_smp(hb1_out)
  );

  plk_rot_hb #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_hb2 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_pipe[HB1_IN+HB_LAT] && count_hb2[0] && (rcode_hb2 >= RATE_40K)),
      .in_start(start_pipe[HB1_IN+HB_LAT]),
      .in_id(ctx_pipe[HB1_IN+HB_LAT]),
      .in_odd(count_hb2[1]),
      .in_smp(hb1_out),
      .out_smp(hb2_out)
  );

  plk_rot_hb #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_hb3 (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_pipe[HB1_IN+2*HB_LAT] && (count_hb3[1:0] == 2'b11) && (rcode_hb3 == RATE_20K)),
      .in_start(start_pipe[HB1_IN+2*HB_LAT]),
      .in_id(ctx_pipe[HB1_IN+2*HB_LAT]),
      .in_odd(count_hb3[2]),
      .in_smp(hb2_out),
      .out_smp(hb3_out)
  );

  // Hold earlier outputs until the last stage is done
  reg [CPLX_W-1:0] mix_hold[HB1_IN+1:OUT_STAGE];
  reg [CPLX_W-1:0] hb1_hold[HB1_IN+HB_LAT+1:OUT_STAGE];
  reg [CPLX_W-1:0] hb2_hold[HB1_IN+2*HB_LAT+1:OUT_STAGE];
  integer hold;

  always @(posedge clk) begin
    mix_hold[HB1_IN+1] <= mix_s7;
    hb1_hold[HB1_IN+HB_LAT+1] <= hb1_out;
    hb2_hold[HB1_IN+2*HB_LAT+1] <= hb2_out;
    for (hold = HB1_IN + 2; hold <= OUT_STAGE; hold = hold + 1) begin
      mix_hold[hold] <= mix_hold[hold-1];
    end
    for (hold = HB1_IN + HB_LAT + 2; hold <= OUT_STAGE; hold = hold + 1) begin
      hb1_hold[hold] <= hb1_hold[hold-1];
    end
    for (hold = HB1_IN + 2 * HB_LAT + 2; hold <= OUT_STAGE; hold = hold + 1) begin
      hb2_hold[hold] <= hb2_hold[hold-1];
    end
  end

  // Choose the output by rate
  wire [CFG_RATE_W-1:0] rcode_out = rcode_pipe[OUT_STAGE];
  wire [CNT_W3-1:0] count_out = count_pipe[OUT_STAGE];
  reg [CPLX_W-1:0] out_smp;
  reg out_present;

  always @(*) begin
    case (rcode_out)
      RATE_160K: begin
        out_smp = mix_hold[OUT_STAGE];
        out_present = 1'b1;
      end
      RATE_80K: begin
        out_smp = hb1_hold[OUT_STAGE];
        out_present = count_out[0];
      end
      RATE_40K: begin
        out_smp = hb2_hold[OUT_STAGE];
        out_present = (count_out[1:0] == 2'b11);
      end
      default: begin
        out_smp = hb3_out;
        out_present = (count_out == 3'b111);
      end
    endcase
  end

  // Delay the token itself
  wire delay_valid;
  wire [TOK_W-1:0] delay_tok;

  plk_rot_tok_delay #(
      .TOK_BITS(TOK_W),
      .LATENCY(LATENCY - 1),
      .DEPTH(8)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chz_tok_valid),
      .in_tok(chz_tok),
      .out_valid(delay_valid),
      .out_tok(delay_tok)
  );

  // Rebuild the argument of data tokens
  reg rot_tok_valid_q;
  reg [TOK_W-1:0] rot_tok_q;
  wire [TOK_ARG_W-1:0] data_arg = {
    {(TOK_ARG_W - ARG_PRESENT_BIT - 1) {1'b0}}, out_present, out_present ? out_smp : {CPLX_W{1'b0}}
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_tok_valid_q <= 1'b0;
    end else begin
      rot_tok_valid_q <= delay_valid;
    end
  end

  always @(posedge clk) begin
    if (data_pipe[OUT_STAGE]) begin
      rot_tok_q <= {data_arg, delay_tok[TOK_ARG_LSB-1:0]};
    end else begin
      rot_tok_q <= delay_tok;
    end
  end

  assign rot_tok_valid = rot_tok_valid_q;
  assign rot_tok = rot_tok_q;

endmodule
