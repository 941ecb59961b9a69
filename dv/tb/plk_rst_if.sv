// Reset line

interface plk_rst_if (
    input logic clk
);
  logic rst_n;
endinterface
