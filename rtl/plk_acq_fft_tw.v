// Acquisition FFT twiddle stage

module plk_acq_fft_tw (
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
  parameter BLOCK = 512;
  parameter TAG_W = 3;

  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 18;
  localparam BLOCK_LOG = $clog2(BLOCK);
  localparam QUARTER_LOG = BLOCK_LOG - 2;

  input clk;
  input rst_n;
  input en;
  input [2*DW-1:0] in_data;
  input [ACQ_AW-1:0] in_index;
  input [TAG_W-1:0] in_tag;
  output reg [2*DW-1:0] out_data;
  output reg [ACQ_AW-1:0] out_index;
  output reg [TAG_W-1:0] out_tag;

  wire [QUARTER_LOG-1:0] n3 = in_index[QUARTER_LOG-1:0];
  wire n2 = in_index[QUARTER_LOG];
  wire n1 = in_index[QUARTER_LOG+1];
  wire [9:0] n3_wide = {{(10 - QUARTER_LOG) {1'b0}}, n3};
  wire [9:0] exponent;
  wire [31:0] rom_value;

  reg [9:0] tw_index_s1;
  reg bypass_s1;
  reg [2*DW-1:0] data_s1;
  reg [ACQ_AW-1:0] index_s1;
  reg [TAG_W-1:0] tag_s1;

  reg signed [15:0] w_i_s2;
  reg signed [15:0] w_q_s2;
  reg bypass_s2;
  reg [2*DW-1:0] data_s2;
  reg [ACQ_AW-1:0] index_s2;
  reg [TAG_W-1:0] tag_s2;

  reg signed [DW+15:0] ii_s3;
  reg signed [DW+15:0] qq_s3;
  reg signed [DW+15:0] iq_s3;
  reg signed [DW+15:0] qi_s3;
  reg bypass_s3;
  reg [2*DW-1:0] data_s3;
  reg [ACQ_AW-1:0] index_s3;
  reg [TAG_W-1:0] tag_s3;

  wire signed [DW-1:0] x_i_s2 = data_s2[DW-1:0];
  wire signed [DW-1:0] x_q_s2 = data_s2[2*DW-1:DW];
  wire signed [DW+16:0] re_s3 = ii_s3 - qq_s3 + (1 <<< 14);
  wire signed [DW+16:0] im_s3 = iq_s3 + qi_s3 + (1 <<< 14);
  /* verilator lint_off UNUSEDSIGNAL */
  // A unit-magnitude twiddle never grows the value past DW bits
  wire signed [DW+16:0] re_shift_s3 = re_s3 >>> 15;
  wire signed [DW+16:0] im_shift_s3 = im_s3 >>> 15;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form the exponent n3 (n1 + 2 n2) and scale it to the 1024-entry table
  assign exponent = (n1 ? n3_wide : 10'd0) + (n2 ? {n3_wide[8:0], 1'b0} : 10'd0);

  plk_acq_twiddle_rom u_rom (
      .index(tw_index_s1),
      .value(rom_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_index_s1 <= 10'd0;
      bypass_s1 <= 1'b1;
      data_s1 <= {2 * DW{1'b0}};
      index_s1 <= {ACQ_AW{1'b0}};
      tag_s1 <= {TAG_W{1'b0}};
      w_i_s2 <= 16'sd0;
      w_q_s2 <= 16'sd0;
      bypass_s2 <= 1'b1;
      data_s2 <= {2 * DW{1'b0}};
      index_s2 <= {ACQ_AW{1'b0}};
      tag_s2 <= {TAG_W{1'b0}};
      ii_s3 <= {(DW + 16) {1'b0}};
      qq_s3 <= {(DW + 16) {1'b0}};
      iq_s3 <= {(DW + 16) {1'b0}};
      qi_s3 <= {(DW + 16) {1'b0}};
      bypass_s3 <= 1'b1;
      data_s3 <= {2 * DW{1'b0}};
      index_s3 <= {ACQ_AW{1'b0}};
      tag_s3 <= {TAG_W{1'b0}};
      out_data <= {2 * DW{1'b0}};
      out_index <= {ACQ_AW{1'b0}};
      out_tag <= {TAG_W{1'b0}};
    end else if (en) begin
      // Look up the twiddle
      tw_index_s1 <= exponent << (10 - BLOCK_LOG);
      bypass_s1 <= (exponent == 10'd0);
      data_s1 <= in_data;
      index_s1 <= in_index;
      tag_s1 <= in_tag;

      w_i_s2 <= rom_value[15:0];
      w_q_s2 <= rom_value[31:16];
      bypass_s2 <= bypass_s1;
      data_s2 <= data_s1;
      index_s2 <= index_s1;
      tag_s2 <= tag_s1;

      // Multiply
      ii_s3 <= x_i_s2 * w_i_s2;
      qq_s3 <= x_q_s2 * w_q_s2;
      iq_s3 <= x_i_s2 * w_q_s2;
      qi_s3 <= x_q_s2 * w_i_s2;
      bypass_s3 <= bypass_s2;
      data_s3 <= data_s2;
      index_s3 <= index_s2;
      tag_s3 <= tag_s2;

      // Round
      out_data <= bypass_s3 ? data_s3 : {im_shift_s3[DW-1:0], re_shift_s3[DW-1:0]};
      out_index <= index_s3;
      out_tag <= tag_s3;
    end
  end

endmodule
