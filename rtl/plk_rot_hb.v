// Halfband decimator stage

module plk_rot_hb (
    clk,
    rst_n,
    in_valid,
    in_start,
    in_id,
    in_odd,
    in_smp,
    out_smp
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  `include "plk_params.vh"
  `include "plk_defs.vh"

  localparam ROW_W = 5 * CPLX_W;

  input clk;
  input rst_n;
  input in_valid;
  input in_start;
  input [CTX_W-1:0] in_id;
  input in_odd;
  input [CPLX_W-1:0] in_smp;
  output [CPLX_W-1:0] out_smp;

  reg valid_s1;
  reg start_s1;
  reg odd_s1;
  reg [CTX_W-1:0] id_s1;
  reg [CPLX_W-1:0] smp_s1;
  wire [ROW_W-1:0] row_s1;

  reg row_wen_s2;
  reg [CTX_W-1:0] row_waddr_s2;
  reg [ROW_W-1:0] row_wdata_s2;

  reg signed [SMP_W:0] pair_sum_s2[0:1];
  reg signed [SMP_W+5:0] edge_sum_s2[0:1];
  reg [CPLX_W-1:0] out_smp_s3;

  // Row fields, newest even and odd inputs first
  wire [CPLX_W-1:0] even1_s1 = row_s1[0*CPLX_W+:CPLX_W];
  wire [CPLX_W-1:0] even2_s1 = row_s1[1*CPLX_W+:CPLX_W];
  wire [CPLX_W-1:0] odd1_s1 = row_s1[2*CPLX_W+:CPLX_W];
  wire [CPLX_W-1:0] odd2_s1 = row_s1[3*CPLX_W+:CPLX_W];
  wire [CPLX_W-1:0] odd3_s1 = row_s1[4*CPLX_W+:CPLX_W];

  plk_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(NUM_CTX)
  ) u_row (
      .clk  (clk),
      .wen  (row_wen_s2),
      .waddr(row_waddr_s2),
      .wdata(row_wdata_s2),
      .ren  (in_valid | in_start),
      .raddr(in_id),
      .rdata(row_s1)
  );

  // Register the input beside the row read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      start_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      start_s1 <= in_start;
    end
  end

  always @(posedge clk) begin
    odd_s1 <= in_odd;
    id_s1  <= in_id;
    smp_s1 <= in_smp;
  end

  // Shift the new input into its half of the row
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_wen_s2 <= 1'b0;
    end else begin
      row_wen_s2 <= valid_s1 | start_s1;
    end
  end

  always @(posedge clk) begin
    row_waddr_s2 <= id_s1;
    if (start_s1) begin
      row_wdata_s2 <= {ROW_W{1'b0}};
    end else if (odd_s1) begin
      row_wdata_s2 <= {odd2_s1, odd1_s1, smp_s1, even2_s1, even1_s1};
    end else begin
      row_wdata_s2 <= {odd3_s1, odd2_s1, odd1_s1, even1_s1, smp_s1};
    end
  end

  // Filter I and Q
  genvar part;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_part
      wire signed [SMP_W-1:0] newest = smp_s1[part*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] center = even2_s1[part*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] near1 = odd1_s1[part*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] near2 = odd2_s1[part*SMP_W+:SMP_W];
      wire signed [SMP_W-1:0] oldest = odd3_s1[part*SMP_W+:SMP_W];
      wire signed [SMP_W+5:0] center_x16 = {{2{center[SMP_W-1]}}, center, 4'd0};
      wire signed [SMP_W+5:0] newest_wide = {{6{newest[SMP_W-1]}}, newest};
      wire signed [SMP_W+5:0] oldest_wide = {{6{oldest[SMP_W-1]}}, oldest};
      wire signed [SMP_W+5:0] pair_wide;
      wire signed [  SMP_W:0] rounded_s2;

      // The low 5 bits drop out in the shift
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SMP_W+5:0] sum_s2;
      /* verilator lint_on UNUSEDSIGNAL */

      // Add the symmetric pairs
      always @(posedge clk) begin
        pair_sum_s2[part] <= {near1[SMP_W-1], near1} + {near2[SMP_W-1], near2};
        edge_sum_s2[part] <= center_x16 - newest_wide - oldest_wide;
      end

      // Scale the pair by 9, round and saturate
      assign pair_wide = {{5{pair_sum_s2[part][SMP_W]}}, pair_sum_s2[part]};
      assign sum_s2 = (pair_wide <<< 3) + pair_wide + edge_sum_s2[part] + 22'sd16;
      assign rounded_s2 = sum_s2[SMP_W+5:5];

      always @(posedge clk) begin
        if (rounded_s2 > 17'sd32767) begin
          out_smp_s3[part*SMP_W+:SMP_W] <= 16'h7fff;
        end else if (rounded_s2 < -17'sd32768) begin
          out_smp_s3[part*SMP_W+:SMP_W] <= 16'h8000;
        end else begin
          out_smp_s3[part*SMP_W+:SMP_W] <= rounded_s2[SMP_W-1:0];
        end
      end
    end
  endgenerate

  assign out_smp = out_smp_s3;

endmodule
