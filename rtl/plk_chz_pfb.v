// Filter-bank branch MACs

module plk_chz_pfb (
    clk,
    rst_n,
    chz_hist_wr_valid,
    chz_hist_wr_addr,
    chz_hist_wr_data,
    chz_coef_wr_valid,
    chz_coef_wr_bank,
    chz_coef_wr_addr,
    chz_coef_wr_data,
    chz_mac_start,
    chz_mac_start_base,
    chz_mac_start_fill,
    chz_mac_start_bank,
    chz_mac_busy,
    chz_mac_done,
    chz_branch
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

  // Leave room for the next frame's samples while the oldest ones are still read
  localparam HIST_AW = $clog2(COEF_NUM + FRAME_INPUTS);
  localparam HIST_DEPTH = 1 << HIST_AW;
  localparam TAP_W = 4;
  localparam IDX_W = TAP_W + CH_W;
  localparam COEF_AW = $clog2(COEF_NUM);
  localparam FILL_W = $clog2(COEF_NUM + 1);
  localparam ACC_W = 36;
  localparam [TAP_W-1:0] LAST_TAP = NUM_TAPS - 1;
  localparam [CH_W-1:0] LAST_BRANCH = {CH_W{1'b1}};

  input clk;
  input rst_n;

  input chz_hist_wr_valid;
  input [HIST_AW-1:0] chz_hist_wr_addr;
  input [CPLX_W-1:0] chz_hist_wr_data;

  input chz_coef_wr_valid;
  input chz_coef_wr_bank;
  input [COEF_AW-1:0] chz_coef_wr_addr;
  input [COEF_W-1:0] chz_coef_wr_data;

  input chz_mac_start;
  input [HIST_AW-1:0] chz_mac_start_base;
  input [FILL_W-1:0] chz_mac_start_fill;
  input chz_mac_start_bank;
  output chz_mac_busy;
  output chz_mac_done;
  output [NUM_CH*CPLX_W-1:0] chz_branch;

  // Issue counters
  reg chz_mac_run_q;
  reg [CH_W-1:0] chz_mac_branch_q;
  reg [TAP_W-1:0] chz_mac_tap_q;
  reg [HIST_AW-1:0] chz_mac_base_q;
  reg [FILL_W-1:0] chz_mac_fill_q;
  reg chz_mac_bank_q;

  // Pipeline stages
  reg chz_mac_valid_s1;
  reg chz_mac_mask_s1;
  reg chz_mac_first_s1;
  reg chz_mac_last_s1;
  reg [CH_W-1:0] chz_mac_branch_s1;
  reg chz_mac_valid_s2;
  reg chz_mac_first_s2;
  reg chz_mac_last_s2;
  reg [CH_W-1:0] chz_mac_branch_s2;
  reg signed [SMP_W-1:0] chz_mac_smp_i_s2;
  reg signed [SMP_W-1:0] chz_mac_smp_q_s2;
  reg signed [COEF_W-1:0] chz_mac_coef_s2;
  reg chz_mac_valid_s3;
  reg chz_mac_first_s3;
  reg chz_mac_last_s3;
  reg [CH_W-1:0] chz_mac_branch_s3;
  reg signed [2*SMP_W-1:0] chz_mac_prod_i_s3;
  reg signed [2*SMP_W-1:0] chz_mac_prod_q_s3;
  reg chz_mac_out_s4;
  reg [CH_W-1:0] chz_mac_branch_s4;
  reg signed [ACC_W-1:0] chz_mac_acc_i_s4;
  reg signed [ACC_W-1:0] chz_mac_acc_q_s4;
  reg chz_mac_done_q;

  // Branch outputs
  reg [CPLX_W-1:0] chz_branch_q[0:NUM_CH-1];

  wire [IDX_W-1:0] chz_mac_index;
  wire [HIST_AW-1:0] chz_mac_hist_addr;
  wire [CPLX_W-1:0] chz_hist_rdata;
  wire [COEF_W-1:0] chz_coef_rdata[0:1];
  wire signed [ACC_W-1:0] chz_mac_prod_i_ext;
  wire signed [ACC_W-1:0] chz_mac_prod_q_ext;
  wire [SMP_W-1:0] chz_mac_round_i;
  wire [SMP_W-1:0] chz_mac_round_q;
  wire chz_mac_end;

  // Prototype tap index of the issued MAC
  assign chz_mac_index = {chz_mac_tap_q, chz_mac_branch_q};
  assign chz_mac_hist_addr = chz_mac_base_q - chz_mac_index[HIST_AW-1:0];
  assign chz_mac_end = chz_mac_run_q && (chz_mac_tap_q == LAST_TAP) &&
      (chz_mac_branch_q == LAST_BRANCH);

  // Input history
  plk_ram_1r1w #(
      .WIDTH(CPLX_W),
      .DEPTH(HIST_DEPTH)
  ) u_hist (
      .clk  (clk),
      .wen  (chz_hist_wr_valid),
      .waddr(chz_hist_wr_addr),
      .wdata(chz_hist_wr_data),
      .ren  (chz_mac_run_q),
      .raddr(chz_mac_hist_addr),
      .rdata(chz_hist_rdata)
  );

  // Coefficient banks
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      plk_ram_1r1w #(
          .WIDTH(COEF_W),
          .DEPTH(COEF_NUM)
      ) u_coef (
          .clk  (clk),
          .wen  (chz_coef_wr_valid && (chz_coef_wr_bank == bank)),
          .waddr(chz_coef_wr_addr),
          .wdata(chz_coef_wr_data),
          .ren  (chz_mac_run_q && (chz_mac_bank_q == bank)),
          .raddr(chz_mac_index[COEF_AW-1:0]),
          .rdata(chz_coef_rdata[bank])
      );
    end
  endgenerate

  // Step through branches, twelve taps each
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_mac_run_q <= 1'b0;
      chz_mac_branch_q <= {CH_W{1'b0}};
      chz_mac_tap_q <= {TAP_W{1'b0}};
      chz_mac_base_q <= {HIST_AW{1'b0}};
      chz_mac_fill_q <= {FILL_W{1'b0}};
      chz_mac_bank_q <= 1'b0;
    end else if (chz_mac_start) begin
      chz_mac_run_q <= 1'b1;
      chz_mac_branch_q <= {CH_W{1'b0}};
      chz_mac_tap_q <= {TAP_W{1'b0}};
      chz_mac_base_q <= chz_mac_start_base;
      chz_mac_fill_q <= chz_mac_start_fill;
      chz_mac_bank_q <= chz_mac_start_bank;
    end else if (chz_mac_run_q) begin
      if (chz_mac_tap_q == LAST_TAP) begin
        chz_mac_tap_q <= {TAP_W{1'b0}};
        chz_mac_branch_q <= chz_mac_branch_q + 1'b1;
      end else begin
        chz_mac_tap_q <= chz_mac_tap_q + 1'b1;
      end
      if (chz_mac_end) chz_mac_run_q <= 1'b0;
    end
  end

  // Track the issued MAC down the pipe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chz_mac_valid_s1 <= 1'b0;
      chz_mac_valid_s2 <= 1'b0;
      chz_mac_valid_s3 <= 1'b0;
      chz_mac_out_s4   <= 1'b0;
      chz_mac_done_q   <= 1'b0;
    end else begin
      chz_mac_valid_s1 <= chz_mac_run_q;
      chz_mac_valid_s2 <= chz_mac_valid_s1;
      chz_mac_valid_s3 <= chz_mac_valid_s2;
      chz_mac_out_s4   <= chz_mac_valid_s3 && chz_mac_last_s3;
      chz_mac_done_q   <= chz_mac_out_s4 && (chz_mac_branch_s4 == LAST_BRANCH);
    end
  end

  // Tag each MAC with its branch and tap position
  always @(posedge clk) begin
    chz_mac_mask_s1   <= ({{(FILL_W - IDX_W + 1) {1'b0}}, chz_mac_index} >= {1'b0, chz_mac_fill_q});
    chz_mac_first_s1  <= (chz_mac_tap_q == {TAP_W{1'b0}});
    chz_mac_last_s1   <= (chz_mac_tap_q == LAST_TAP);
    chz_mac_branch_s1 <= chz_mac_branch_q;

    chz_mac_first_s2  <= chz_mac_first_s1;
    chz_mac_last_s2   <= chz_mac_last_s1;
    chz_mac_branch_s2 <= chz_mac_branch_s1;
    chz_mac_first_s3  <= chz_mac_first_s2;
    chz_mac_last_s3   <= chz_mac_last_s2;
    chz_mac_branch_s3 <= chz_mac_branch_s2;
    chz_mac_branch_s4 <= chz_mac_branch_s3;
  end

  // Register RAM outputs, zero history from before reset
  always @(posedge clk) begin
    chz_mac_smp_i_s2 <= chz_mac_mask_s1 ? {SMP_W{1'b0}} : chz_hist_rdata[SMP_W-1:0];
    chz_mac_smp_q_s2 <= chz_mac_mask_s1 ? {SMP_W{1'b0}} : chz_hist_rdata[CPLX_W-1:SMP_W];
    chz_mac_coef_s2  <= chz_coef_rdata[chz_mac_bank_q];
  end

  // Multiply
  always @(posedge clk) begin
    chz_mac_prod_i_s3 <= chz_mac_smp_i_s2 * chz_mac_coef_s2;
    chz_mac_prod_q_s3 <= chz_mac_smp_q_s2 * chz_mac_coef_s2;
  end

  // Accumulate the branch
  assign chz_mac_prod_i_ext = {
    {(ACC_W - 2 * SMP_W) {chz_mac_prod_i_s3[2*SMP_W-1]}}, chz_mac_prod_i_s3
  };
  assign chz_mac_prod_q_ext = {
    {(ACC_W - 2 * SMP_W) {chz_mac_prod_q_s3[2*SMP_W-1]}}, chz_mac_prod_q_s3
  };

  always @(posedge clk) begin
    if (chz_mac_valid_s3) begin
      if (chz_mac_first_s3) begin
        chz_mac_acc_i_s4 <= chz_mac_prod_i_ext;
        chz_mac_acc_q_s4 <= chz_mac_prod_q_ext;
      end else begin
        chz_mac_acc_i_s4 <= chz_mac_acc_i_s4 + chz_mac_prod_i_ext;
        chz_mac_acc_q_s4 <= chz_mac_acc_q_s4 + chz_mac_prod_q_ext;
      end
    end
  end

  // Round and saturate the branch output
  plk_chz_round #(
      .IN_W (ACC_W),
      .SHIFT(15)
  ) u_round_i (
      .value_in (chz_mac_acc_i_s4),
      .value_out(chz_mac_round_i)
  );

  plk_chz_round #(
      .IN_W (ACC_W),
      .SHIFT(15)
  ) u_round_q (
      .value_in (chz_mac_acc_q_s4),
      .value_out(chz_mac_round_q)
  );

  always @(posedge clk) begin
    if (chz_mac_out_s4) chz_branch_q[chz_mac_branch_s4] <= {chz_mac_round_q, chz_mac_round_i};
  end

  genvar branch;
  generate
    for (branch = 0; branch < NUM_CH; branch = branch + 1) begin : g_branch
      assign chz_branch[branch*CPLX_W+:CPLX_W] = chz_branch_q[branch];
    end
  endgenerate

  assign chz_mac_busy = chz_mac_run_q || chz_mac_valid_s1 || chz_mac_valid_s2 ||
      chz_mac_valid_s3 || chz_mac_out_s4 || chz_mac_done_q;
  assign chz_mac_done = chz_mac_done_q;

endmodule
