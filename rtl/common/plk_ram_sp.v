// Single-port RAM wrapper

module plk_ram_sp (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  parameter WIDTH = 32;
  parameter DEPTH = 256;

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
`ifdef SYNTHESIS
  localparam BITS = WIDTH * DEPTH;

  // Macro choice for arrays above the flow's flop-array limit
  localparam MACRO_TALL = (DEPTH >= 1024) ? 1 : 0;
  localparam MACRO_WIDE = (!MACRO_TALL && WIDTH > 64) ? 1 : 0;
  localparam MACRO_W = MACRO_TALL ? 39 : (MACRO_WIDE ? 256 : 32);
  localparam MACRO_D = MACRO_TALL ? 2048 : 256;
  localparam MACRO_AW = $clog2(MACRO_D);
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_AW = (AW > MACRO_AW) ? AW : MACRO_AW;
`endif

  input clk;
  input en;
  input we;
  input [AW-1:0] addr;
  input [WIDTH-1:0] wdata;
  output [WIDTH-1:0] rdata;

`ifdef SYNTHESIS
  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [COLS*MACRO_W-1:0] row_rdata[0:ROWS-1];
      wire [COLS*MACRO_W-1:0] wdata_pad;
      wire [ROW_W-1:0] row_sel;
      reg [ROW_W-1:0] row_sel_q;
      wire [WIDE_AW-1:0] addr_wide;
      genvar row;
      genvar col;

      assign wdata_pad = wdata;

      // Zero-extend an address narrower than the macro's
      assign addr_wide = addr;

      if (ROWS > 1) begin : g_rowsel
        assign row_sel = addr_wide[AW-1:MACRO_AW];
      end else begin : g_onerow
        assign row_sel = 1'b0;
      end

      // Hold the row of the last read for the output mux
      always @(posedge clk) begin
        if (en) row_sel_q <= row_sel;
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_en = en & (row_sel == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_TALL) begin : g_tall
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(addr_wide[MACRO_AW-1:0]),
                .wd_in(wdata_pad[col*MACRO_W+:MACRO_W]),
                .rd_out(row_rdata[row][col*MACRO_W+:MACRO_W])
            );
          end else if (MACRO_WIDE) begin : g_wide
            fakeram7_256x256 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(addr_wide[MACRO_AW-1:0]),
                .wd_in(wdata_pad[col*MACRO_W+:MACRO_W]),
                .rd_out(row_rdata[row][col*MACRO_W+:MACRO_W])
            );
          end else begin : g_narrow
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(row_en),
                .we_in(we),
                .addr_in(addr_wide[MACRO_AW-1:0]),
                .wd_in(wdata_pad[col*MACRO_W+:MACRO_W]),
                .rd_out(row_rdata[row][col*MACRO_W+:MACRO_W])
            );
          end
        end
      end

      assign rdata = row_rdata[row_sel_q][WIDTH-1:0];
    end
  endgenerate
`else
  // Simulation model
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) mem[addr] <= wdata;
      rdata_q <= mem[addr];
    end
  end

  assign rdata = rdata_q;
`endif

endmodule
