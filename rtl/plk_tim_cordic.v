// Vectoring CORDIC for the timing line

module plk_tim_cordic (
    clk,
    in_re,
    in_im,
    out_angle
);

  localparam ACC_W = 36;
  localparam WIDE_W = ACC_W + 1;
  localparam NORM_W = 20;
  localparam DATA_W = NORM_W + 3;
  localparam ANGLE_W = 16;
  localparam ITER = 14;
  localparam SHIFT_W = 5;

  input clk;
  input signed [ACC_W-1:0] in_re;
  input signed [ACC_W-1:0] in_im;
  output [ANGLE_W-1:0] out_angle;

  // Arctangent of 2^-i in 2^-16 turn
  function [ANGLE_W-1:0] atan_step;
    input integer step;
    begin
      case (step)
        0: atan_step = 16'd8192;
        1: atan_step = 16'd4836;
        2: atan_step = 16'd2555;
        3: atan_step = 16'd1297;
        4: atan_step = 16'd651;
        5: atan_step = 16'd326;
        6: atan_step = 16'd163;
        7: atan_step = 16'd81;
        8: atan_step = 16'd41;
        9: atan_step = 16'd20;
        10: atan_step = 16'd10;
        11: atan_step = 16'd5;
        12: atan_step = 16'd3;
        default: atan_step = 16'd1;
      endcase
    end
  endfunction

  // Rotate into the right half-plane
  wire signed [WIDE_W-1:0] re_wide = {in_re[ACC_W-1], in_re};
  wire signed [WIDE_W-1:0] im_wide = {in_im[ACC_W-1], in_im};
  reg signed [WIDE_W-1:0] x_fold;
  reg signed [WIDE_W-1:0] y_fold;
  reg [ANGLE_W-1:0] z_fold;

  always @(posedge clk) begin
    if (in_re[ACC_W-1]) begin
      x_fold <= -re_wide;
      y_fold <= -im_wide;
      z_fold <= 16'h8000;
    end else begin
      x_fold <= re_wide;
      y_fold <= im_wide;
      z_fold <= 16'h0000;
    end
  end

  // Find the shift that brings both rails under 2^20
  wire [WIDE_W-1:0] magnitude = x_fold | (y_fold[WIDE_W-1] ? ~y_fold : y_fold);
  reg [SHIFT_W-1:0] bit_length;
  integer bit_pos;

  always @(*) begin
    bit_length = {SHIFT_W{1'b0}};
    for (bit_pos = 0; bit_pos < WIDE_W; bit_pos = bit_pos + 1) begin
      if (magnitude[bit_pos]) bit_length = bit_pos[SHIFT_W-1:0] + 1'b1;
    end
  end

  reg signed [WIDE_W-1:0] x_norm_in;
  reg signed [WIDE_W-1:0] y_norm_in;
  reg [ANGLE_W-1:0] z_norm_in;
  reg [SHIFT_W-1:0] norm_shift;

  always @(posedge clk) begin
    x_norm_in  <= x_fold;
    y_norm_in  <= y_fold;
    z_norm_in  <= z_fold;
    norm_shift <= (bit_length > NORM_W) ? bit_length - NORM_W : {SHIFT_W{1'b0}};
  end

  // Normalize, the upper bits are sign copies after the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] x_shifted = x_norm_in >>> norm_shift;
  wire signed [WIDE_W-1:0] y_shifted = y_norm_in >>> norm_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [DATA_W-1:0] x_iter[0:ITER];
  reg signed [DATA_W-1:0] y_iter[0:ITER];
  reg [ANGLE_W-1:0] z_iter[0:ITER];

  always @(posedge clk) begin
    x_iter[0] <= x_shifted[DATA_W-1:0];
    y_iter[0] <= y_shifted[DATA_W-1:0];
    z_iter[0] <= z_norm_in;
  end

  // Rotate towards the real axis, one iteration per stage
  genvar step;
  generate
    for (step = 0; step < ITER; step = step + 1) begin : g_iter
      always @(posedge clk) begin
        if (!y_iter[step][DATA_W-1]) begin
          x_iter[step+1] <= x_iter[step] + (y_iter[step] >>> step);
          y_iter[step+1] <= y_iter[step] - (x_iter[step] >>> step);
          z_iter[step+1] <= z_iter[step] + atan_step(step);
        end else begin
          x_iter[step+1] <= x_iter[step] - (y_iter[step] >>> step);
          y_iter[step+1] <= y_iter[step] + (x_iter[step] >>> step);
          z_iter[step+1] <= z_iter[step] - atan_step(step);
        end
      end
    end
  endgenerate

  assign out_angle = z_iter[ITER];

endmodule
