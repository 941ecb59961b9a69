// Rotation CORDIC, 16 iterations

module plk_cpi_rot (
    clk,
    x_in,
    y_in,
    angle,
    x_out
);

  localparam IN_W = 16;
  localparam W = 19;
  localparam ITER = 16;

  input clk;
  input signed [IN_W-1:0] x_in;
  input signed [IN_W-1:0] y_in;
  input [15:0] angle;
  output [W-2:0] x_out;

  reg signed [W-1:0] x_q[0:ITER];
  reg signed [W-1:0] y_q[0:ITER];
  reg signed [15:0] a_q[0:ITER];

  wire signed [W-1:0] x_ext = {{(W - IN_W) {x_in[IN_W-1]}}, x_in};
  wire signed [W-1:0] y_ext = {{(W - IN_W) {y_in[IN_W-1]}}, y_in};
  wire signed [15:0] a_in = angle;

  // Bring the angle within a quarter turn
  always @(posedge clk) begin
    if (a_in >= 16'sd16384) begin
      x_q[0] <= -y_ext;
      y_q[0] <= x_ext;
      a_q[0] <= a_in - 16'sd16384;
    end else if (a_in < -16'sd16384) begin
      x_q[0] <= y_ext;
      y_q[0] <= -x_ext;
      a_q[0] <= a_in + 16'sd16384;
    end else begin
      x_q[0] <= x_ext;
      y_q[0] <= y_ext;
      a_q[0] <= a_in;
    end
  end

  // Rotate, one iteration per stage
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      localparam signed [15:0] ATAN = (i == 0) ? 16'sd8192 : (i == 1) ? 16'sd4836 :
          (i == 2) ? 16'sd2555 : (i == 3) ? 16'sd1297 : (i == 4) ? 16'sd651 :
          (i == 5) ? 16'sd326 : (i == 6) ? 16'sd163 : (i == 7) ? 16'sd81 :
          (i == 8) ? 16'sd41 : (i == 9) ? 16'sd20 : (i == 10) ? 16'sd10 :
          (i == 11) ? 16'sd5 : (i == 12) ? 16'sd3 : (i == 13) ? 16'sd1 :
          (i == 14) ? 16'sd1 : 16'sd0;
      always @(posedge clk) begin
        if (!a_q[i][15]) begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          a_q[i+1] <= a_q[i] - ATAN;
        end else begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          a_q[i+1] <= a_q[i] + ATAN;
        end
      end
    end
  endgenerate

  // The gain keeps the result within 18 bits
  assign x_out = x_q[ITER][W-2:0];

endmodule
