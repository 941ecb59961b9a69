// Two-stage signed multiplier

module plk_pil_mul (
    clk,
    a,
    b,
    p
);

  parameter AW = 24;
  parameter BW = 24;

  localparam LW = BW / 2;
  localparam HW = BW - LW;
  localparam PW = AW + BW;

  input clk;
  input signed [AW-1:0] a;
  input signed [BW-1:0] b;
  output signed [PW-1:0] p;

  // Split the second operand so that each partial product is short
  wire signed [LW:0] b_lo = {1'b0, b[LW-1:0]};
  wire signed [HW-1:0] b_hi = b[BW-1:LW];

  reg signed [AW+LW:0] part_lo_q;
  reg signed [AW+HW-1:0] part_hi_q;
  reg signed [PW-1:0] p_q;

  // Register the partial products
  always @(posedge clk) begin
    part_lo_q <= a * b_lo;
    part_hi_q <= a * b_hi;
  end

  // Add them in the second stage
  always @(posedge clk) begin
    p_q <= ({{LW{part_hi_q[AW+HW-1]}}, part_hi_q} <<< LW) + {{(PW - AW - LW - 1) {part_lo_q[AW+LW]}}, part_lo_q};
  end

  assign p = p_q;

endmodule
