// Dual-port RAM wrapper, one read and one write port

module plk_ram_1r1w (
    clk,
    wen,
    waddr,
    wdata,
    ren,
    raddr,
    rdata
);

  parameter WIDTH = 32;
  parameter DEPTH = 64;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
`ifdef SYNTHESIS
  localparam BITS = WIDTH * DEPTH;
  localparam MACRO_W = 64;
  localparam MACRO_D = 128;
  localparam MACRO_AW = 7;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_AW = (AW > MACRO_AW) ? AW : MACRO_AW;
`endif

  input clk;
  input wen;
  input [AW-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input ren;
  input [AW-1:0] raddr;
  output [WIDTH-1:0] rdata;

`ifdef SYNTHESIS
  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (wen) mem[waddr] <= wdata;
        if (ren) rdata_q <= mem[raddr];
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [COLS*MACRO_W-1:0] row_rdata[0:ROWS-1];
      wire [COLS*MACRO_W-1:0] wdata_pad;
      wire [ROW_W-1:0] wrow;
      wire [ROW_W-1:0] rrow;
      reg [ROW_W-1:0] rrow_q;
      wire [WIDE_AW-1:0] waddr_wide;
      wire [WIDE_AW-1:0] raddr_wide;
      genvar row;
      genvar col;

      assign wdata_pad  = wdata;

      // Zero-extend addresses narrower than the macro's
      assign waddr_wide = waddr;
      assign raddr_wide = raddr;

      if (ROWS > 1) begin : g_rowsel
        assign wrow = waddr_wide[AW-1:MACRO_AW];
        assign rrow = raddr_wide[AW-1:MACRO_AW];
      end else begin : g_onerow
        assign wrow = 1'b0;
        assign rrow = 1'b0;
      end

      always @(posedge clk) begin
        if (ren) rrow_q <= rrow;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_macro (
              .wclk(clk),
              .wen_in(wen & (wrow == row)),
              .waddr_in(waddr_wide[MACRO_AW-1:0]),
              .wdata_in(wdata_pad[col*MACRO_W+:MACRO_W]),
              .wmask_in({MACRO_W{1'b1}}),
              .rclk(clk),
              .ren_in(ren & (rrow == row)),
              .raddr_in(raddr_wide[MACRO_AW-1:0]),
              .rdata_out(row_rdata[row][col*MACRO_W+:MACRO_W])
          );
        end
      end

      assign rdata = row_rdata[rrow_q][WIDTH-1:0];
    end
  endgenerate
`else
  // Simulation model, a read of the address being written returns the old word
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (wen) mem[waddr] <= wdata;
    if (ren) rdata_q <= mem[raddr];
  end

  assign rdata = rdata_q;
`endif

endmodule
