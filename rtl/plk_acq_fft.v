// Acquisition radix-2^2 FFT

module plk_acq_fft (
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
  parameter TAG_W = 3;

  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 18;
  localparam PAIRS = ACQ_AW / 2;
  localparam ODD = ACQ_AW % 2;
  localparam UNITS = 3 * PAIRS + ODD;

  input clk;
  input rst_n;
  input en;
  input [2*DW-1:0] in_data;
  input [ACQ_AW-1:0] in_index;
  input [TAG_W-1:0] in_tag;
  output [2*DW-1:0] out_data;
  output [ACQ_AW-1:0] out_index;
  output [TAG_W-1:0] out_tag;

  // Stage links, unit u feeds unit u + 1
  wire [  2*DW-1:0] link_data [0:UNITS];
  wire [ACQ_AW-1:0] link_index[0:UNITS];
  wire [ TAG_W-1:0] link_tag  [0:UNITS];

  assign link_data[0]  = in_data;
  assign link_index[0] = in_index;
  assign link_tag[0]   = in_tag;

  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam BLOCK = ACQ_N >> (2 * pair);

      plk_acq_fft_bf #(
          .NUM_CH(NUM_CH),
          .NUM_CTX(NUM_CTX),
          .ACQ_N(ACQ_N),
          .CHIRP_N(CHIRP_N),
          .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
          .MAX_PAYLOAD(MAX_PAYLOAD),
          .DELAY(BLOCK / 2),
          .ROTATE(0),
          .TAG_W(TAG_W)
      ) u_bf1 (
          .clk(clk),
          .rst_n(rst_n),
          .en(en),
          .in_data(link_data[3*pair]),
          .in_index(link_index[3*pair]),
          .in_tag(link_tag[3*pair]),
          .out_data(link_data[3*pair+1]),
          .out_index(link_index[3*pair+1]),
          .out_tag(link_tag[3*pair+1])
      );

      plk_acq_fft_bf #(
          .NUM_CH(NUM_CH),
          .NUM_CTX(NUM_CTX),
          .ACQ_N(ACQ_N),
          .CHIRP_N(CHIRP_N),
          .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
          .MAX_PAYLOAD(MAX_PAYLOAD),
          .DELAY(BLOCK / 4),
          .ROTATE(1),
          .TAG_W(TAG_W)
      ) u_bf2 (
          .clk(clk),
          .rst_n(rst_n),
          .en(en),
          .in_data(link_data[3*pair+1]),
          .in_index(link_index[3*pair+1]),
          .in_tag(link_tag[3*pair+1]),
          .out_data(link_data[3*pair+2]),
          .out_index(link_index[3*pair+2]),
          .out_tag(link_tag[3*pair+2])
      );

      // The last pair of an even-order transform has only trivial twiddles
      if (BLOCK > 4) begin : g_tw
        plk_acq_fft_tw #(
            .NUM_CH(NUM_CH),
            .NUM_CTX(NUM_CTX),
            .ACQ_N(ACQ_N),
            .CHIRP_N(CHIRP_N),
            .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
            .MAX_PAYLOAD(MAX_PAYLOAD),
            .BLOCK(BLOCK),
            .TAG_W(TAG_W)
        ) u_tw (
            .clk(clk),
            .rst_n(rst_n),
            .en(en),
            .in_data(link_data[3*pair+2]),
            .in_index(link_index[3*pair+2]),
            .in_tag(link_tag[3*pair+2]),
            .out_data(link_data[3*pair+3]),
            .out_index(link_index[3*pair+3]),
            .out_tag(link_tag[3*pair+3])
        );
      end else begin : g_no_tw
        assign link_data[3*pair+3]  = link_data[3*pair+2];
        assign link_index[3*pair+3] = link_index[3*pair+2];
        assign link_tag[3*pair+3]   = link_tag[3*pair+2];
      end
    end

    // Closing radix-2 stage of an odd-order transform
    if (ODD != 0) begin : g_last
      plk_acq_fft_bf #(
          .NUM_CH(NUM_CH),
          .NUM_CTX(NUM_CTX),
          .ACQ_N(ACQ_N),
          .CHIRP_N(CHIRP_N),
          .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
          .MAX_PAYLOAD(MAX_PAYLOAD),
          .DELAY(1),
          .ROTATE(0),
          .TAG_W(TAG_W)
      ) u_bf (
          .clk(clk),
          .rst_n(rst_n),
          .en(en),
          .in_data(link_data[3*PAIRS]),
          .in_index(link_index[3*PAIRS]),
          .in_tag(link_tag[3*PAIRS]),
          .out_data(link_data[UNITS]),
          .out_index(link_index[UNITS]),
          .out_tag(link_tag[UNITS])
      );
    end
  endgenerate

  assign out_data  = link_data[UNITS];
  assign out_index = link_index[UNITS];
  assign out_tag   = link_tag[UNITS];

endmodule
