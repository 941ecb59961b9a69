// Vectoring CORDIC, 16 iterations

module plk_pil_cordic (
    clk,
    x_in,
    y_in,
    angle,
    magnitude
);

  localparam IN_W = 24;
  localparam W = 26;
  localparam ITER = 16;

  input clk;
  input signed [IN_W-1:0] x_in;
  input signed [IN_W-1:0] y_in;
  output [15:0] angle;
  output [W-1:0] magnitude;

  reg signed [W-1:0] x_q[0:ITER];
  reg signed [W-1:0] y_q[0:ITER];
  reg [15:0] z_q[0:ITER];

  // Fold the left half-plane onto the right
  always @(posedge clk) begin
    if (x_in < 0) begin
      x_q[0] <= -{{(W - IN_W) {x_in[IN_W-1]}}, x_in};
      y_q[0] <= -{{(W - IN_W) {y_in[IN_W-1]}}, y_in};
      z_q[0] <= 16'h8000;
    end else begin
      x_q[0] <= {{(W - IN_W) {x_in[IN_W-1]}}, x_in};
      y_q[0] <= {{(W - IN_W) {y_in[IN_W-1]}}, y_in};
      z_q[0] <= 16'h0000;
    end
  end

  // Rotate towards the x axis, one iteration per stage
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      localparam [15:0] ATAN = (i == 0) ? 16'd8192 : (i == 1) ? 16'd4836 :
          (i == 2) ? 16'd2555 : (i == 3) ? 16'd1297 : (i == 4) ? 16'd651 :
          (i == 5) ? 16'd326 : (i == 6) ? 16'd163 : (i == 7) ? 16'd81 :
          (i == 8) ? 16'd41 : (i == 9) ? 16'd20 : (i == 10) ? 16'd10 :
          (i == 11) ? 16'd5 : (i == 12) ? 16'd3 : (i == 13) ? 16'd1 :
          (i == 14) ? 16'd1 : 16'd0;
      always @(posedge clk) begin
        if (!y_q[i][W-1]) begin
          x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] + ATAN;
        end else begin
          x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
          y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
          z_q[i+1] <= z_q[i] - ATAN;
        end
      end
    end
  endgenerate

  assign angle = z_q[ITER];
  assign magnitude = x_q[ITER];

endmodule
