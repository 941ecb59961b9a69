// Acquisition FFT butterfly stage

module plk_acq_fft_bf (
    clk,
    rst_n,
    en,
    in_data,
    in_index,
    in_tag,
    out_data,
    out_index,
    out_tag
);

  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter DELAY = 256;
  parameter ROTATE = 0;
  parameter TAG_W = 3;

  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 18;
  localparam DELAY_LOG = (DELAY > 1) ? $clog2(DELAY) : 0;
  localparam USE_RAM = (DELAY * 2 * DW > 4096) ? 1 : 0;
  localparam [ACQ_AW-1:0] DELAY_STEPS = DELAY[ACQ_AW-1:0];
  localparam signed [DW:0] HALF_LSB = 1;

  input clk;
  input rst_n;
  input en;
  input [2*DW-1:0] in_data;
  input [ACQ_AW-1:0] in_index;
  input [TAG_W-1:0] in_tag;
  output reg [2*DW-1:0] out_data;
  output reg [ACQ_AW-1:0] out_index;
  output reg [TAG_W-1:0] out_tag;

  wire second = in_index[DELAY_LOG];
  wire turn;
  wire signed [DW-1:0] in_i = in_data[DW-1:0];
  wire signed [DW-1:0] in_q = in_data[2*DW-1:DW];
  wire signed [DW-1:0] b_i;
  wire signed [DW-1:0] b_q;
  wire [2*DW-1:0] fb_out;
  wire signed [DW-1:0] a_i = fb_out[DW-1:0];
  wire signed [DW-1:0] a_q = fb_out[2*DW-1:DW];
  /* verilator lint_off UNUSEDSIGNAL */
  // Halving drops bit 0 of every sum
  wire signed [DW:0] sum_i = a_i + b_i + HALF_LSB;
  wire signed [DW:0] sum_q = a_q + b_q + HALF_LSB;
  wire signed [DW:0] dif_i = a_i - b_i + HALF_LSB;
  wire signed [DW:0] dif_q = a_q - b_q + HALF_LSB;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*DW-1:0] fb_in;
  reg [TAG_W-1:0] prev_tag;

  // Multiply the second input by -j in the odd half of a radix-2^2 block
  generate
    if (ROTATE != 0) begin : g_rotate
      assign turn = second & in_index[DELAY_LOG+1];
    end else begin : g_plain
      assign turn = 1'b0;
    end
  endgenerate

  assign b_i   = turn ? in_q : in_i;
  assign b_q   = turn ? -in_i : in_q;

  assign fb_in = second ? {dif_q[DW:1], dif_i[DW:1]} : in_data;

  // Feedback delay line of DELAY steps
  generate
    if (USE_RAM != 0) begin : g_ram
      localparam [DELAY_LOG-1:0] LAST_PTR = DELAY_STEPS[DELAY_LOG-1:0] - {{(DELAY_LOG - 2) {1'b0}}, 2'd2};
      reg [DELAY_LOG-1:0] ptr;

      // Registered read adds one step, so the RAM holds DELAY - 1 words
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ptr <= {DELAY_LOG{1'b0}};
        end else if (en) begin
          ptr <= (ptr == LAST_PTR) ? {DELAY_LOG{1'b0}} : ptr + 1'b1;
        end
      end

      plk_ram_1r1w #(
          .WIDTH(2 * DW),
          .DEPTH(DELAY - 1)
      ) u_line (
          .clk  (clk),
          .wen  (en),
          .waddr(ptr),
          .wdata(fb_in),
          .ren  (en),
          .raddr(ptr),
          .rdata(fb_out)
      );
    end else if (DELAY > 1) begin : g_flops
      reg [2*DW-1:0] line[0:DELAY-1];
      reg [DELAY_LOG-1:0] ptr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ptr <= {DELAY_LOG{1'b0}};
        end else if (en) begin
          ptr <= ptr + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (en) line[ptr] <= fb_in;
      end

      assign fb_out = line[ptr];
    end else begin : g_single
      reg [2*DW-1:0] line;

      always @(posedge clk) begin
        if (en) line <= fb_in;
      end

      assign fb_out = line;
    end
  endgenerate

  // Output sum now and the stored difference DELAY steps later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data  <= {2 * DW{1'b0}};
      out_index <= {ACQ_AW{1'b0}};
      out_tag   <= {TAG_W{1'b0}};
      prev_tag  <= {TAG_W{1'b0}};
    end else if (en) begin
      out_data  <= second ? {sum_q[DW:1], sum_i[DW:1]} : fb_out;
      out_index <= in_index - DELAY_STEPS;
      out_tag   <= (in_index < DELAY_STEPS) ? prev_tag : in_tag;
      if (&in_index) prev_tag <= in_tag;
    end
  end

endmodule
