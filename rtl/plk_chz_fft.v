// Channelizer FFT

module plk_chz_fft (
    clk,
    rst_n,
    chz_fft_load,
    chz_fft_load_odd,
    chz_fft_load_zero,
    chz_branch,
    chz_fft_done,
    chz_fft_rd_ch,
    chz_fft_rd_data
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

  localparam STAGES = CH_W;
  localparam STAGE_W = $clog2(STAGES + 1);
  localparam IDX_W = (CH_W > 1) ? CH_W : 2;
  localparam BFLY_W = IDX_W - 1;
  localparam integer LAST_BFLY_NUM = NUM_CH / 2 - 1;
  localparam [BFLY_W-1:0] LAST_BFLY = LAST_BFLY_NUM[BFLY_W-1:0];
  localparam integer LAST_STAGE_NUM = STAGES - 1;
  localparam [STAGE_W-1:0] LAST_STAGE = LAST_STAGE_NUM[STAGE_W-1:0];
  localparam TW_W = 4;
  localparam TW_SHIFT = 5 - CH_W;
  localparam PROD_W = 2 * SMP_W;
  localparam SUM_W = PROD_W + 1;

  // Pause between stages until the previous stage has been written back
  localparam GAP = 5;
  localparam GAP_W = 3;
  localparam [GAP_W-1:0] LAST_GAP = GAP - 1;

  input clk;
  input rst_n;

  input chz_fft_load;
  input chz_fft_load_odd;
  input chz_fft_load_zero;
  input [NUM_CH*CPLX_W-1:0] chz_branch;
  output chz_fft_done;

  input [CH_W-1:0] chz_fft_rd_ch;
  output [CPLX_W-1:0] chz_fft_rd_data;

  // Working array
  wire [NUM_CH*CPLX_W-1:0] chz_fft_x;

  // Butterfly issue state
  reg chz_fft_run_q;
  reg chz_fft_gap_q;
  reg [STAGE_W-1:0] chz_fft_stage_q;
  reg [BFLY_W-1:0] chz_fft_bfly_q;
  reg [GAP_W-1:0] chz_fft_gap_cnt_q;

  // Butterfly pipeline
  reg chz_fft_valid_s1;
  reg chz_fft_last_s1;
  reg [IDX_W-1:0] chz_fft_idx_a_s1;
  reg [IDX_W-1:0] chz_fft_idx_b_s1;
  reg [TW_W-1:0] chz_fft_tw_s1;
  reg chz_fft_valid_s2;
  reg chz_fft_last_s2;
  reg [IDX_W-1:0] chz_fft_idx_a_s2;
  reg [IDX_W-1:0] chz_fft_idx_b_s2;
  reg [CPLX_W-1:0] chz_fft_a_s2;
  reg [CPLX_W-1:0] chz_fft_b_s2;
  reg signed [SMP_W-1:0] chz_fft_w_i_s2;
  reg signed [SMP_W-1:0] chz_fft_w_q_s2;
  reg chz_fft_valid_s3;
  reg chz_fft_last_s3;
  reg [IDX_W-1:0] chz_fft_idx_a_s3;
  reg [IDX_W-1:0] chz_fft_idx_b_s3;
  reg [CPLX_W-1:0] chz_fft_sum_s3;
  reg signed [SMP_W-1:0] chz_fft_d_i_s3;
  reg signed [SMP_W-1:0] chz_fft_d_q_s3;
  reg signed [SMP_W-1:0] chz_fft_w_i_s3;
  reg signed [SMP_W-1:0] chz_fft_w_q_s3;
  reg chz_fft_valid_s4;
  reg chz_fft_last_s4;
  reg [IDX_W-1:0] chz_fft_idx_a_s4;
  reg [IDX_W-1:0] chz_fft_idx_b_s4;
  reg [CPLX_W-1:0] chz_fft_sum_s4;
  reg signed [PROD_W-1:0] chz_fft_ii_s4;
  reg signed [PROD_W-1:0] chz_fft_qq_s4;
  reg signed [PROD_W-1:0] chz_fft_iq_s4;
  reg signed [PROD_W-1:0] chz_fft_qi_s4;
  reg chz_fft_valid_s5;
  reg chz_fft_last_s5;
  reg [IDX_W-1:0] chz_fft_idx_a_s5;
  reg [IDX_W-1:0] chz_fft_idx_b_s5;
  reg [CPLX_W-1:0] chz_fft_sum_s5;
  reg signed [SUM_W-1:0] chz_fft_re_s5;
  reg signed [SUM_W-1:0] chz_fft_im_s5;
  reg chz_fft_done_q;

  wire [STAGE_W-1:0] chz_fft_span_log;
  wire [BFLY_W-1:0] chz_fft_low_mask;
  wire [IDX_W-1:0] chz_fft_low;
  wire [IDX_W-1:0] chz_fft_high;
  wire [IDX_W-1:0] chz_fft_idx_a;
  wire [IDX_W-1:0] chz_fft_idx_b;
  wire [BFLY_W-1:0] chz_fft_tw_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above the table index stay zero for every supported size
  wire [7:0] chz_fft_tw_scaled;
  /* verilator lint_on UNUSEDSIGNAL */
  wire chz_fft_issue;
  wire chz_fft_stage_end;

  wire [SMP_W-1:0] chz_fft_sum_i;
  wire [SMP_W-1:0] chz_fft_sum_q;
  wire [SMP_W-1:0] chz_fft_d_i;
  wire [SMP_W-1:0] chz_fft_d_q;
  wire [SMP_W-1:0] chz_fft_out_i;
  wire [SMP_W-1:0] chz_fft_out_q;
  wire [CH_W-1:0] chz_fft_rd_rev;

  // Split the butterfly number around the span bit
  assign chz_fft_span_log = LAST_STAGE - chz_fft_stage_q;
  assign chz_fft_low_mask = ~({BFLY_W{1'b1}} << chz_fft_span_log);
  assign chz_fft_low = {1'b0, chz_fft_bfly_q & chz_fft_low_mask};
  assign chz_fft_high = {1'b0, chz_fft_bfly_q & ~chz_fft_low_mask} << 1;
  assign chz_fft_idx_a = chz_fft_high | chz_fft_low;
  assign chz_fft_idx_b = chz_fft_idx_a | ({{(IDX_W - 1) {1'b0}}, 1'b1} << chz_fft_span_log);
  assign chz_fft_tw_idx = (chz_fft_bfly_q & chz_fft_low_mask) << chz_fft_stage_q;

  // Index the 32-point table at every size
  assign chz_fft_tw_scaled = {{(8 - BFLY_W) {1'b0}}, chz_fft_tw_idx} << TW_SHIFT;

  assign chz_fft_issue = chz_fft_run_q && !chz_fft_gap_q;
  assign chz_fft_stage_end = chz_fft_issue && (chz_fft_bfly_q == LAST_BFLY);

  // Sequence stages and butterflies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_fft_run_q <= 1'b0;
      chz_fft_gap_q <= 1'b0;
      chz_fft_stage_q <= {STAGE_W{1'b0}};
      chz_fft_bfly_q <= {BFLY_W{1'b0}};
      chz_fft_gap_cnt_q <= {GAP_W{1'b0}};
    end else if (chz_fft_load) begin
      chz_fft_run_q <= 1'b1;
      chz_fft_gap_q <= 1'b0;
      chz_fft_stage_q <= {STAGE_W{1'b0}};
      chz_fft_bfly_q <= {BFLY_W{1'b0}};
      chz_fft_gap_cnt_q <= {GAP_W{1'b0}};
    end else if (chz_fft_gap_q) begin
      chz_fft_gap_cnt_q <= chz_fft_gap_cnt_q + 1'b1;
      if (chz_fft_gap_cnt_q == LAST_GAP) begin
        chz_fft_gap_q <= 1'b0;
        chz_fft_gap_cnt_q <= {GAP_W{1'b0}};
      end
    end else if (chz_fft_run_q) begin
      chz_fft_bfly_q <= chz_fft_bfly_q + 1'b1;
      if (chz_fft_stage_end) begin
        chz_fft_stage_q <= chz_fft_stage_q + 1'b1;
        if (chz_fft_stage_q == LAST_STAGE) chz_fft_run_q <= 1'b0;
        else chz_fft_gap_q <= 1'b1;
      end
    end
  end

  // Control valid flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_fft_valid_s1 <= 1'b0;
      chz_fft_valid_s2 <= 1'b0;
      chz_fft_valid_s3 <= 1'b0;
      chz_fft_valid_s4 <= 1'b0;
      chz_fft_valid_s5 <= 1'b0;
      chz_fft_done_q   <= 1'b0;
    end else begin
      chz_fft_valid_s1 <= chz_fft_issue;
      chz_fft_valid_s2 <= chz_fft_valid_s1;
      chz_fft_valid_s3 <= chz_fft_valid_s2;
      chz_fft_valid_s4 <= chz_fft_valid_s3;
      chz_fft_valid_s5 <= chz_fft_valid_s4;
      chz_fft_done_q   <= chz_fft_valid_s5 && chz_fft_last_s5;
    end
  end

  // Latch indices and twiddle position
  always @(posedge clk) begin
    chz_fft_last_s1 <= chz_fft_stage_end && (chz_fft_stage_q == LAST_STAGE);
    chz_fft_idx_a_s1 <= chz_fft_idx_a;
    chz_fft_idx_b_s1 <= chz_fft_idx_b;
    chz_fft_tw_s1 <= chz_fft_tw_scaled[TW_W-1:0];
  end

  // Read the pair and the twiddle
  always @(posedge clk) begin
    chz_fft_last_s2 <= chz_fft_last_s1;
    chz_fft_idx_a_s2 <= chz_fft_idx_a_s1;
    chz_fft_idx_b_s2 <= chz_fft_idx_b_s1;
    chz_fft_a_s2 <= chz_fft_x[chz_fft_idx_a_s1[CH_W-1:0]*CPLX_W+:CPLX_W];
    chz_fft_b_s2 <= chz_fft_x[chz_fft_idx_b_s1[CH_W-1:0]*CPLX_W+:CPLX_W];
    case (chz_fft_tw_s1)
      4'd0: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd32767, 16'sd0};
      4'd1: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd32138, 16'sd6393};
      4'd2: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd30274, 16'sd12540};
      4'd3: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd27246, 16'sd18205};
      4'd4: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd23170, 16'sd23170};
      4'd5: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd18205, 16'sd27246};
      4'd6: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd12540, 16'sd30274};
      4'd7: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd6393, 16'sd32138};
      4'd8: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {16'sd0, 16'sd32767};
      4'd9: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd6393, 16'sd32138};
      4'd10: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd12540, 16'sd30274};
      4'd11: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd18205, 16'sd27246};
      4'd12: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd23170, 16'sd23170};
      4'd13: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd27246, 16'sd18205};
      4'd14: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd30274, 16'sd12540};
      default: {chz_fft_w_i_s2, chz_fft_w_q_s2} <= {-16'sd32138, 16'sd6393};
    endcase
  end

  // Halve the sum and the difference
  plk_chz_round #(
      .IN_W (SMP_W + 1),
      .SHIFT(1)
  ) u_sum_i (
      .value_in ($signed(chz_fft_a_s2[SMP_W-1:0]) + $signed(chz_fft_b_s2[SMP_W-1:0])),
      .value_out(chz_fft_sum_i)
  );

  plk_chz_round #(
      .IN_W (SMP_W + 1),
      .SHIFT(1)
  ) u_sum_q (
      .value_in ($signed(chz_fft_a_s2[CPLX_W-1:SMP_W]) + $signed(chz_fft_b_s2[CPLX_W-1:SMP_W])),
      .value_out(chz_fft_sum_q)
  );

  plk_chz_round #(
      .IN_W (SMP_W + 1),
      .SHIFT(1)
  ) u_diff_i (
      .value_in ($signed(chz_fft_a_s2[SMP_W-1:0]) - $signed(chz_fft_b_s2[SMP_W-1:0])),
      .value_out(chz_fft_d_i)
  );

  plk_chz_round #(
      .IN_W (SMP_W + 1),
      .SHIFT(1)
  ) u_diff_q (
      .value_in ($signed(chz_fft_a_s2[CPLX_W-1:SMP_W]) - $signed(chz_fft_b_s2[CPLX_W-1:SMP_W])),
      .value_out(chz_fft_d_q)
  );

  always @(posedge clk) begin
    chz_fft_last_s3  <= chz_fft_last_s2;
    chz_fft_idx_a_s3 <= chz_fft_idx_a_s2;
    chz_fft_idx_b_s3 <= chz_fft_idx_b_s2;
    chz_fft_sum_s3   <= {chz_fft_sum_q, chz_fft_sum_i};
    chz_fft_d_i_s3   <= chz_fft_d_i;
    chz_fft_d_q_s3   <= chz_fft_d_q;
    chz_fft_w_i_s3   <= chz_fft_w_i_s2;
    chz_fft_w_q_s3   <= chz_fft_w_q_s2;
  end

  // Multiply the difference by the twiddle
  always @(posedge clk) begin
    chz_fft_last_s4 <= chz_fft_last_s3;
    chz_fft_idx_a_s4 <= chz_fft_idx_a_s3;
    chz_fft_idx_b_s4 <= chz_fft_idx_b_s3;
    chz_fft_sum_s4 <= chz_fft_sum_s3;
    chz_fft_ii_s4 <= chz_fft_d_i_s3 * chz_fft_w_i_s3;
    chz_fft_qq_s4 <= chz_fft_d_q_s3 * chz_fft_w_q_s3;
    chz_fft_iq_s4 <= chz_fft_d_i_s3 * chz_fft_w_q_s3;
    chz_fft_qi_s4 <= chz_fft_d_q_s3 * chz_fft_w_i_s3;
  end

  // Combine the products
  always @(posedge clk) begin
    chz_fft_last_s5 <= chz_fft_last_s4;
    chz_fft_idx_a_s5 <= chz_fft_idx_a_s4;
    chz_fft_idx_b_s5 <= chz_fft_idx_b_s4;
    chz_fft_sum_s5 <= chz_fft_sum_s4;
    chz_fft_re_s5 <= {chz_fft_ii_s4[PROD_W-1], chz_fft_ii_s4} - {chz_fft_qq_s4[PROD_W-1], chz_fft_qq_s4};
    chz_fft_im_s5 <= {chz_fft_iq_s4[PROD_W-1], chz_fft_iq_s4} + {chz_fft_qi_s4[PROD_W-1], chz_fft_qi_s4};
  end

  // Round the product back to 16 bits
  plk_chz_round #(
      .IN_W (SUM_W),
      .SHIFT(15)
  ) u_out_i (
      .value_in (chz_fft_re_s5),
      .value_out(chz_fft_out_i)
  );

  plk_chz_round #(
      .IN_W (SUM_W),
      .SHIFT(15)
  ) u_out_q (
      .value_in (chz_fft_im_s5),
      .value_out(chz_fft_out_q)
  );

  // Load with the odd-frame rotation, or write back a butterfly
  genvar slot;
  generate
    for (slot = 0; slot < NUM_CH; slot = slot + 1) begin : g_slot
      localparam integer ROTATED = (slot + FRAME_INPUTS) % NUM_CH;
      localparam [IDX_W-1:0] INDEX = slot;
      reg [CPLX_W-1:0] chz_fft_x_q;

      always @(posedge clk) begin
        if (chz_fft_load) begin
          if (chz_fft_load_zero) chz_fft_x_q <= {CPLX_W{1'b0}};
          else if (chz_fft_load_odd) chz_fft_x_q <= chz_branch[ROTATED*CPLX_W+:CPLX_W];
          else chz_fft_x_q <= chz_branch[slot*CPLX_W+:CPLX_W];
        end else if (chz_fft_valid_s5 && (chz_fft_idx_a_s5 == INDEX)) begin
          chz_fft_x_q <= chz_fft_sum_s5;
        end else if (chz_fft_valid_s5 && (chz_fft_idx_b_s5 == INDEX)) begin
          chz_fft_x_q <= {chz_fft_out_q, chz_fft_out_i};
        end
      end

      assign chz_fft_x[slot*CPLX_W+:CPLX_W] = chz_fft_x_q;
    end
  endgenerate

  // Read out in channel order
  genvar bit_pos;
  generate
    for (bit_pos = 0; bit_pos < CH_W; bit_pos = bit_pos + 1) begin : g_rev
      assign chz_fft_rd_rev[bit_pos] = chz_fft_rd_ch[CH_W-1-bit_pos];
    end
  endgenerate

  assign chz_fft_rd_data = chz_fft_x[chz_fft_rd_rev*CPLX_W+:CPLX_W];

  assign chz_fft_done = chz_fft_done_q;

endmodule
