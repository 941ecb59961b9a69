// Cubic Farrow interpolator, one rail

module plk_tim_farrow (
    clk,
    in_a,
    in_b,
    in_c,
    in_d,
    in_mu,
    out_y
);

  localparam SMP_W = 16;
  localparam MU_W = 12;
  localparam W_W = 20;
  localparam H_W = 24;
  localparam M_W = H_W + MU_W + 1;

  input clk;
  input signed [SMP_W-1:0] in_a;
  input signed [SMP_W-1:0] in_b;
  input signed [SMP_W-1:0] in_c;
  input signed [SMP_W-1:0] in_d;
  input [MU_W-1:0] in_mu;
  output [SMP_W-1:0] out_y;

  // Widen the four points
  wire signed [W_W-1:0] a = {{(W_W - SMP_W) {in_a[SMP_W-1]}}, in_a};
  wire signed [W_W-1:0] b = {{(W_W - SMP_W) {in_b[SMP_W-1]}}, in_b};
  wire signed [W_W-1:0] c = {{(W_W - SMP_W) {in_c[SMP_W-1]}}, in_c};
  wire signed [W_W-1:0] d = {{(W_W - SMP_W) {in_d[SMP_W-1]}}, in_d};

  // Form the polynomial coefficients
  reg signed  [W_W-1:0] w3_s2;
  reg signed  [W_W-1:0] w2_s2;
  reg signed  [W_W-1:0] w1_s2;
  reg signed  [W_W-1:0] w0_s2;
  reg signed  [ MU_W:0] mu_s2;

  always @(posedge clk) begin
    w3_s2 <= (b <<< 1) + b - (c <<< 1) - c + d - a;
    w2_s2 <= (a <<< 1) - (b <<< 2) - b + (c <<< 2) - d;
    w1_s2 <= c - a;
    w0_s2 <= b <<< 1;
    mu_s2 <= {1'b0, in_mu};
  end

  // Round a product back to the coefficient scale
  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits and the spare top bit of the product drop out
  function signed [H_W-1:0] rnd;
    input signed [M_W-1:0] value;
    reg signed [M_W-1:0] sum;
    begin
      sum = value + 2048;
      rnd = sum[MU_W+H_W-1:MU_W];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Evaluate by Horner's rule, one product per stage
  reg signed  [M_W-1:0] m3_s3;
  reg signed  [W_W-1:0] w2_s3;
  reg signed  [W_W-1:0] w1_s3;
  reg signed  [W_W-1:0] w1_s4;
  reg signed  [W_W-1:0] w1_s5;
  reg signed  [W_W-1:0] w0_s3;
  reg signed  [W_W-1:0] w0_s4;
  reg signed  [W_W-1:0] w0_s5;
  reg signed  [W_W-1:0] w0_s6;
  reg signed  [W_W-1:0] w0_s7;
  reg signed  [ MU_W:0] mu_s3;
  reg signed  [ MU_W:0] mu_s4;
  reg signed  [ MU_W:0] mu_s5;
  reg signed  [ MU_W:0] mu_s6;
  reg signed  [H_W-1:0] h2_s4;
  reg signed  [M_W-1:0] m2_s5;
  reg signed  [H_W-1:0] h1_s6;
  reg signed  [M_W-1:0] m1_s7;
  reg signed  [H_W-1:0] h0_s8;

  wire signed [H_W-1:0] w2_wide_s3 = {{(H_W - W_W) {w2_s3[W_W-1]}}, w2_s3};
  wire signed [H_W-1:0] w1_wide_s5 = {{(H_W - W_W) {w1_s5[W_W-1]}}, w1_s5};
  wire signed [H_W-1:0] w0_wide_s7 = {{(H_W - W_W) {w0_s7[W_W-1]}}, w0_s7};
  wire signed [H_W-1:0] w3_wide_s2 = {{(H_W - W_W) {w3_s2[W_W-1]}}, w3_s2};

  always @(posedge clk) begin
    m3_s3 <= w3_wide_s2 * mu_s2;
    w2_s3 <= w2_s2;
    w1_s3 <= w1_s2;
    w0_s3 <= w0_s2;
    mu_s3 <= mu_s2;

    h2_s4 <= rnd(m3_s3) + w2_wide_s3;
    w1_s4 <= w1_s3;
    w0_s4 <= w0_s3;
    mu_s4 <= mu_s3;

    m2_s5 <= h2_s4 * mu_s4;
    w1_s5 <= w1_s4;
    w0_s5 <= w0_s4;
    mu_s5 <= mu_s4;

    h1_s6 <= rnd(m2_s5) + w1_wide_s5;
    w0_s6 <= w0_s5;
    mu_s6 <= mu_s5;

    m1_s7 <= h1_s6 * mu_s6;
    w0_s7 <= w0_s6;

    h0_s8 <= rnd(m1_s7) + w0_wide_s7;
  end

  // Halve, round and saturate
  wire signed [H_W-1:0] half_s8 = (h0_s8 + 1) >>> 1;
  reg [SMP_W-1:0] y_s9;

  always @(posedge clk) begin
    if (half_s8 > 24'sd32767) y_s9 <= 16'h7fff;
    else if (half_s8 < -24'sd32768) y_s9 <= 16'h8000;
    else y_s9 <= half_s8[SMP_W-1:0];
  end

  assign out_y = y_s9;

endmodule
