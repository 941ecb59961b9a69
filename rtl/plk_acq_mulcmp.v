// Acquisition product compare

module plk_acq_mulcmp (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
    in_c,
    in_d,
    in_tag,
    out_valid,
    out_ge,
    out_tag
);

  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter TAG_W = 4;
  parameter AW = 48;
  /* verilator lint_on UNUSEDPARAM */

  localparam TW = AW - 32;

  input clk;
  input rst_n;
  input in_valid;
  input [AW-1:0] in_a;
  input [15:0] in_b;
  input [AW-1:0] in_c;
  input [15:0] in_d;
  input [TAG_W-1:0] in_tag;
  output reg out_valid;
  output reg out_ge;
  output reg [TAG_W-1:0] out_tag;

  reg valid_s1;
  reg [TAG_W-1:0] tag_s1;
  reg [AW-1:0] a_s1;
  reg [15:0] b_s1;
  reg [AW-1:0] c_s1;
  reg [15:0] d_s1;

  reg valid_s2;
  reg [TAG_W-1:0] tag_s2;
  reg [31:0] a_lo_s2;
  reg [31:0] a_mid_s2;
  reg signed [TW+16:0] a_hi_s2;
  reg [31:0] c_lo_s2;
  reg [31:0] c_mid_s2;
  reg signed [TW+16:0] c_hi_s2;

  reg valid_s3;
  reg [TAG_W-1:0] tag_s3;
  reg signed [AW+16:0] ab_s3;
  reg signed [AW+16:0] cd_s3;

  wire signed [16:0] b_signed = {1'b0, b_s1};
  wire signed [16:0] d_signed = {1'b0, d_s1};
  wire signed [TW-1:0] a_top = a_s1[AW-1:32];
  wire signed [TW-1:0] c_top = c_s1[AW-1:32];
  wire signed [AW+16:0] ab_hi = {{32{a_hi_s2[TW+16]}}, a_hi_s2};
  wire signed [AW+16:0] cd_hi = {{32{c_hi_s2[TW+16]}}, c_hi_s2};
  wire signed [AW+16:0] ab_mid = {{(AW - 31) {1'b0}}, a_mid_s2, 16'd0};
  wire signed [AW+16:0] cd_mid = {{(AW - 31) {1'b0}}, c_mid_s2, 16'd0};
  wire signed [AW+16:0] ab_lo = {{(AW - 15) {1'b0}}, a_lo_s2};
  wire signed [AW+16:0] cd_lo = {{(AW - 15) {1'b0}}, c_lo_s2};
  wire signed [AW+16:0] ab_sum = (ab_hi <<< 32) + ab_mid + ab_lo;
  wire signed [AW+16:0] cd_sum = (cd_hi <<< 32) + cd_mid + cd_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      tag_s1 <= {TAG_W{1'b0}};
      a_s1 <= {AW{1'b0}};
      b_s1 <= 16'd0;
      c_s1 <= {AW{1'b0}};
      d_s1 <= 16'd0;
      valid_s2 <= 1'b0;
      tag_s2 <= {TAG_W{1'b0}};
      a_lo_s2 <= 32'd0;
      a_mid_s2 <= 32'd0;
      a_hi_s2 <= {(TW + 17) {1'b0}};
      c_lo_s2 <= 32'd0;
      c_mid_s2 <= 32'd0;
      c_hi_s2 <= {(TW + 17) {1'b0}};
      valid_s3 <= 1'b0;
      tag_s3 <= {TAG_W{1'b0}};
      ab_s3 <= {(AW + 17) {1'b0}};
      cd_s3 <= {(AW + 17) {1'b0}};
      out_valid <= 1'b0;
      out_ge <= 1'b0;
      out_tag <= {TAG_W{1'b0}};
    end else begin
      valid_s1 <= in_valid;
      tag_s1 <= in_tag;
      a_s1 <= in_a;
      b_s1 <= in_b;
      c_s1 <= in_c;
      d_s1 <= in_d;

      // Partial products
      valid_s2 <= valid_s1;
      tag_s2 <= tag_s1;
      a_lo_s2 <= a_s1[15:0] * b_s1;
      a_mid_s2 <= a_s1[31:16] * b_s1;
      a_hi_s2 <= a_top * b_signed;
      c_lo_s2 <= c_s1[15:0] * d_s1;
      c_mid_s2 <= c_s1[31:16] * d_s1;
      c_hi_s2 <= c_top * d_signed;

      // Sum
      valid_s3 <= valid_s2;
      tag_s3 <= tag_s2;
      ab_s3 <= ab_sum;
      cd_s3 <= cd_sum;

      // Compare
      out_valid <= valid_s3;
      out_tag <= tag_s3;
      out_ge <= (ab_s3 >= cd_s3);
    end
  end

endmodule
