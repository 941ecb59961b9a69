// Acquisition window reader and buffer

module plk_acq_reader (
    clk,
    rst_n,
    sweep_start,
    sweep_grid,
    acq_ring_req,
    acq_ring_ch,
    acq_ring_frame,
    chz_acq_ring_gnt,
    chz_acq_ring_rvalid,
    chz_acq_ring_rdata,
    chz_acq_ring_lost,
    half_full,
    half_ch0,
    half_ch1,
    half_base0,
    half_base1,
    half_release,
    buf_raddr,
    buf_rdata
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

  localparam [ACQ_AW-1:0] LAST_SAMPLE = {ACQ_AW{1'b1}};
  localparam [CH_W-1:0] LAST_CH = NUM_CH[CH_W-1:0] - 1'b1;
  localparam [FRAME_W-1:0] WINDOW_BACK = ACQ_N - 1;

  input clk;
  input rst_n;
  input sweep_start;
  input [FRAME_W-1:0] sweep_grid;
  output reg acq_ring_req;
  output [CHN_W-1:0] acq_ring_ch;
  output [FRAME_W-1:0] acq_ring_frame;
  input chz_acq_ring_gnt;
  input chz_acq_ring_rvalid;
  input [CPLX_W-1:0] chz_acq_ring_rdata;
  input chz_acq_ring_lost;
  output reg [1:0] half_full;
  output reg [CH_W-1:0] half_ch0;
  output reg [CH_W-1:0] half_ch1;
  output reg [FRAME_W-1:0] half_base0;
  output reg [FRAME_W-1:0] half_base1;
  input [1:0] half_release;
  input [ACQ_AW:0] buf_raddr;
  output [CPLX_W-1:0] buf_rdata;

  reg active;
  reg filling;
  reg fill_half;
  reg [CH_W-1:0] fill_ch;
  reg [FRAME_W-1:0] base;
  reg [ACQ_AW-1:0] req_count;
  reg [ACQ_AW-1:0] ret_count;

  wire start_fill = active & ~filling & ~half_full[fill_half];
  wire last_return = chz_acq_ring_rvalid & (ret_count == LAST_SAMPLE);

  assign acq_ring_ch = {{(CHN_W - CH_W) {1'b0}}, fill_ch};
  assign acq_ring_frame = base + {{(FRAME_W - ACQ_AW) {1'b0}}, req_count};

  // Sweep and fill control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      filling <= 1'b0;
      fill_half <= 1'b0;
      fill_ch <= {CH_W{1'b0}};
      base <= {FRAME_W{1'b0}};
      acq_ring_req <= 1'b0;
      req_count <= {ACQ_AW{1'b0}};
      ret_count <= {ACQ_AW{1'b0}};
    end else begin
      if (sweep_start) begin
        active <= 1'b1;
        fill_ch <= {CH_W{1'b0}};
        base <= sweep_grid - WINDOW_BACK;
      end else if (start_fill) begin
        filling <= 1'b1;
        acq_ring_req <= 1'b1;
        req_count <= {ACQ_AW{1'b0}};
        ret_count <= {ACQ_AW{1'b0}};
      end

      // Issue one request per grant
      if (acq_ring_req && chz_acq_ring_gnt) begin
        if (req_count == LAST_SAMPLE) begin
          acq_ring_req <= 1'b0;
        end else begin
          req_count <= req_count + 1'b1;
        end
      end

      // Count returns and close the half
      if (chz_acq_ring_rvalid) ret_count <= ret_count + 1'b1;
      if (last_return) begin
        filling   <= 1'b0;
        fill_half <= ~fill_half;
        fill_ch   <= fill_ch + 1'b1;
        if (fill_ch == LAST_CH) active <= 1'b0;
      end
    end
  end

  // Half status
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_full  <= 2'b00;
      half_ch0   <= {CH_W{1'b0}};
      half_ch1   <= {CH_W{1'b0}};
      half_base0 <= {FRAME_W{1'b0}};
      half_base1 <= {FRAME_W{1'b0}};
    end else begin
      half_full <= half_full & ~half_release;
      if (last_return && !fill_half) begin
        half_full[0] <= 1'b1;
        half_ch0 <= fill_ch;
        half_base0 <= base;
      end
      if (last_return && fill_half) begin
        half_full[1] <= 1'b1;
        half_ch1 <= fill_ch;
        half_base1 <= base;
      end
    end
  end

  plk_ram_1r1w #(
      .WIDTH(CPLX_W),
      .DEPTH(2 * ACQ_N)
  ) u_buffer (
      .clk  (clk),
      .wen  (chz_acq_ring_rvalid & filling),
      .waddr({fill_half, ret_count}),
      .wdata(chz_acq_ring_lost ? {CPLX_W{1'b0}} : chz_acq_ring_rdata),
      .ren  (1'b1),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

endmodule
