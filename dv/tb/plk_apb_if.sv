// APB4 host port and interrupt

interface plk_apb_if (
    input logic clk,
    input logic rst_n
);
  logic [15:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  // Frame status probed from the top level
  logic [31:0] frame_newest;
  logic        frame_any;
endinterface
