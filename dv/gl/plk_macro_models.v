// Memory macro simulation models

// A read of the word being written returns the old word, and the read port
// holds its data while not enabled, as the RAM wrappers' RTL models do.

module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam WIDTH = 39;
  localparam DEPTH = 2048;
  localparam AW = 11;

  input clk;
  input ce_in;
  input we_in;
  input [AW-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam WIDTH = 256;
  localparam DEPTH = 256;
  localparam AW = 8;

  input clk;
  input ce_in;
  input we_in;
  input [AW-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam WIDTH = 32;
  localparam DEPTH = 256;
  localparam AW = 8;

  input clk;
  input ce_in;
  input we_in;
  input [AW-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in,
    rclk,
    ren_in,
    raddr_in,
    rdata_out
);

  localparam WIDTH = 64;
  localparam DEPTH = 128;
  localparam AW = 7;

  input wclk;
  input wen_in;
  input [AW-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;
  input rclk;
  input ren_in;
  input [AW-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
