// Acquisition vectoring CORDIC

module plk_acq_cordic (
    clk,
    rst_n,
    in_valid,
    in_x,
    in_y,
    out_valid,
    out_angle
);

  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  /* verilator lint_on UNUSEDPARAM */

  localparam IW = 23;
  localparam XW = 26;
  localparam STEPS = 16;

  input clk;
  input rst_n;
  input in_valid;
  input [IW-1:0] in_x;
  input [IW-1:0] in_y;
  output out_valid;
  output [15:0] out_angle;

  // Arctangent of 2^-i in 2^-16 turn
  function [15:0] arctan;
    input integer step;
    begin
      case (step)
        0: arctan = 16'd8192;
        1: arctan = 16'd4836;
        2: arctan = 16'd2555;
        3: arctan = 16'd1297;
        4: arctan = 16'd651;
        5: arctan = 16'd326;
        6: arctan = 16'd163;
        7: arctan = 16'd81;
        8: arctan = 16'd41;
        9: arctan = 16'd20;
        10: arctan = 16'd10;
        11: arctan = 16'd5;
        12: arctan = 16'd3;
        13: arctan = 16'd1;
        14: arctan = 16'd1;
        default: arctan = 16'd0;
      endcase
    end
  endfunction

  reg valid_q[0:STEPS];
  reg signed [XW-1:0] x_q[0:STEPS];
  reg signed [XW-1:0] y_q[0:STEPS];
  reg [15:0] z_q[0:STEPS];

  wire signed [XW-1:0] x_in = {{(XW - IW) {in_x[IW-1]}}, in_x};
  wire signed [XW-1:0] y_in = {{(XW - IW) {in_y[IW-1]}}, in_y};

  // Turn the left half-plane into the right one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
      x_q[0] <= {XW{1'b0}};
      y_q[0] <= {XW{1'b0}};
      z_q[0] <= 16'd0;
    end else begin
      valid_q[0] <= in_valid;
      x_q[0] <= x_in[XW-1] ? -x_in : x_in;
      y_q[0] <= x_in[XW-1] ? -y_in : y_in;
      z_q[0] <= x_in[XW-1] ? 16'h8000 : 16'h0000;
    end
  end

  genvar step;
  generate
    for (step = 0; step < STEPS; step = step + 1) begin : g_step
      wire signed [XW-1:0] x_shift = x_q[step] >>> step;
      wire signed [XW-1:0] y_shift = y_q[step] >>> step;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[step+1] <= 1'b0;
          x_q[step+1] <= {XW{1'b0}};
          y_q[step+1] <= {XW{1'b0}};
          z_q[step+1] <= 16'd0;
        end else begin
          valid_q[step+1] <= valid_q[step];
          if (!y_q[step][XW-1]) begin
            x_q[step+1] <= x_q[step] + y_shift;
            y_q[step+1] <= y_q[step] - x_shift;
            z_q[step+1] <= z_q[step] + arctan(step);
          end else begin
            x_q[step+1] <= x_q[step] - y_shift;
            y_q[step+1] <= y_q[step] + x_shift;
            z_q[step+1] <= z_q[step] - arctan(step);
          end
        end
      end
    end
  endgenerate

  assign out_valid = valid_q[STEPS];
  assign out_angle = z_q[STEPS];

endmodule
