// Acquisition dechirp and FFT feed

module plk_acq_dechirp (
    clk,
    rst_n,
    half_full,
    half_ch0,
    half_ch1,
    half_base0,
    half_base1,
    half_release,
    buf_raddr,
    buf_rdata,
    bank_busy,
    bank_claim,
    last_written,
    fft_en,
    fft_data,
    fft_index,
    fft_tag
);

  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DW = 18;
  localparam [ACQ_AW-1:0] LAST_SAMPLE = {ACQ_AW{1'b1}};
  localparam [CH_W-1:0] LAST_CH = NUM_CH[CH_W-1:0] - 1'b1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_UP = 2'd1;
  localparam [1:0] ST_DOWN = 2'd2;
  localparam [1:0] ST_FLUSH = 2'd3;

  input clk;
  input rst_n;
  input [1:0] half_full;
  input [CH_W-1:0] half_ch0;
  input [CH_W-1:0] half_ch1;
  input [FRAME_W-1:0] half_base0;
  input [FRAME_W-1:0] half_base1;
  output [1:0] half_release;
  output [ACQ_AW:0] buf_raddr;
  input [CPLX_W-1:0] buf_rdata;
  input [1:0] bank_busy;
  output [1:0] bank_claim;
  input last_written;
  output fft_en;
  output [2*DW-1:0] fft_data;
  output [ACQ_AW-1:0] fft_index;
  output [2:0] fft_tag;

  reg [1:0] state;
  reg half;
  reg [ACQ_AW-1:0] count;
  reg flush_seen;

  reg valid_s1;
  reg [ACQ_AW-1:0] index_s1;
  reg [2:0] tag_s1;
  reg [8:0] ref_index_s1;

  reg valid_s2;
  reg [ACQ_AW-1:0] index_s2;
  reg [2:0] tag_s2;
  reg [31:0] ref_s2;
  reg [CPLX_W-1:0] smp_s2;

  reg valid_s3;
  reg [ACQ_AW-1:0] index_s3;
  reg [2:0] tag_s3;
  reg signed [31:0] ii_s3;
  reg signed [31:0] qq_s3;
  reg signed [31:0] iq_s3;
  reg signed [31:0] qi_s3;

  reg valid_s4;
  reg [ACQ_AW-1:0] index_s4;
  reg [2:0] tag_s4;
  reg [2*DW-1:0] data_s4;

  wire [CH_W-1:0] cur_ch = half ? half_ch1 : half_ch0;
  wire [FRAME_W-1:0] cur_base = half ? half_base1 : half_base0;
  wire cur_bank = cur_ch[0];
  wire start = (state == ST_IDLE) & half_full[half] & ~bank_busy[cur_bank];
  wire feeding = (state == ST_UP) | (state == ST_DOWN);
  wire flushing = (state == ST_FLUSH);
  wire block_end = feeding & (count == LAST_SAMPLE);
  wire [31:0] rom_value;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reference index is the frame modulo CHIRP_N
  wire [FRAME_W-1:0] frame_now = cur_base + {{(FRAME_W - ACQ_AW) {1'b0}}, count};
  /* verilator lint_on UNUSEDSIGNAL */

  wire signed [15:0] x_i_s2 = smp_s2[15:0];
  wire signed [15:0] x_q_s2 = smp_s2[31:16];
  wire signed [15:0] r_i_s2 = ref_s2[15:0];
  wire signed [15:0] r_q_s2 = ref_s2[31:16];
  wire down_s3 = tag_s3[1];
  wire signed [33:0] ii_wide = {{2{ii_s3[31]}}, ii_s3};
  wire signed [33:0] qq_wide = {{2{qq_s3[31]}}, qq_s3};
  wire signed [33:0] iq_wide = {{2{iq_s3[31]}}, iq_s3};
  wire signed [33:0] qi_wide = {{2{qi_s3[31]}}, qi_s3};

  /* verilator lint_off UNUSEDSIGNAL */
  // Rounding keeps bits 32:15, and the sum never needs bit 33
  wire signed [33:0] re_s3 = down_s3 ? (ii_wide - qq_wide + 34'sd16384) : (ii_wide + qq_wide + 34'sd16384);
  wire signed [33:0] im_s3 = down_s3 ? (qi_wide + iq_wide + 34'sd16384) : (qi_wide - iq_wide + 34'sd16384);
  /* verilator lint_on UNUSEDSIGNAL */

  assign half_release = {2{block_end & (state == ST_DOWN)}} & {half, ~half};
  assign bank_claim = {2{start}} & {cur_bank, ~cur_bank};
  assign buf_raddr = {half, count};

  // Feed sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      half <= 1'b0;
      count <= {ACQ_AW{1'b0}};
      flush_seen <= 1'b0;
    end else begin
      if (feeding || flushing) count <= count + 1'b1;
      if (last_written) flush_seen <= 1'b1;
      case (state)
        ST_IDLE: begin
          if (start) state <= ST_UP;
        end
        ST_UP: begin
          if (block_end) state <= ST_DOWN;
        end
        ST_DOWN: begin
          if (block_end) begin
            half <= ~half;
            state <= (cur_ch == LAST_CH) ? ST_FLUSH : ST_IDLE;
            flush_seen <= 1'b0;
          end
        end
        default: begin
          if ((flush_seen || last_written) && count == LAST_SAMPLE) state <= ST_IDLE;
        end
      endcase
    end
  end

  plk_acq_chirp_rom u_rom (
      .index(ref_index_s1),
      .value(rom_value)
  );

  // Dechirp pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      index_s1 <= {ACQ_AW{1'b0}};
      tag_s1 <= 3'd0;
      ref_index_s1 <= 9'd0;
      valid_s2 <= 1'b0;
      index_s2 <= {ACQ_AW{1'b0}};
      tag_s2 <= 3'd0;
      ref_s2 <= 32'd0;
      smp_s2 <= {CPLX_W{1'b0}};
      valid_s3 <= 1'b0;
      index_s3 <= {ACQ_AW{1'b0}};
      tag_s3 <= 3'd0;
      ii_s3 <= 32'sd0;
      qq_s3 <= 32'sd0;
      iq_s3 <= 32'sd0;
      qi_s3 <= 32'sd0;
      valid_s4 <= 1'b0;
      index_s4 <= {ACQ_AW{1'b0}};
      tag_s4 <= 3'd0;
      data_s4 <= {2 * DW{1'b0}};
    end else begin
      // Read the buffer and look up the reference
      valid_s1 <= feeding | flushing;
      index_s1 <= count;
      tag_s1 <= {feeding, state == ST_DOWN, cur_bank};
      ref_index_s1 <= frame_now[8:0];

      valid_s2 <= valid_s1;
      index_s2 <= index_s1;
      tag_s2 <= tag_s1;
      ref_s2 <= rom_value;
      smp_s2 <= tag_s1[2] ? buf_rdata : {CPLX_W{1'b0}};

      // Multiply
      valid_s3 <= valid_s2;
      index_s3 <= index_s2;
      tag_s3 <= tag_s2;
      ii_s3 <= x_i_s2 * r_i_s2;
      qq_s3 <= x_q_s2 * r_q_s2;
      iq_s3 <= x_i_s2 * r_q_s2;
      qi_s3 <= x_q_s2 * r_i_s2;

      // Round
      valid_s4 <= valid_s3;
      index_s4 <= index_s3;
      tag_s4 <= tag_s3;
      data_s4 <= {im_s3[32:15], re_s3[32:15]};
    end
  end

  assign fft_en = valid_s4;
  assign fft_data = data_s4;
  assign fft_index = index_s4;
  assign fft_tag = tag_s4;

endmodule
