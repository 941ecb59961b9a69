// Record output stream

interface plk_out_if (
    input logic clk,
    input logic rst_n
);
  logic [63:0] tdata;
  logic [ 7:0] tkeep;
  logic        tlast;
  logic        tvalid;
  logic        tready;

  // Load, set by the monitor class
  int          ready_permille = 1000;
  int          stall_permille = 0;
  int          stall_max = 0;
  int          stall_left = 0;

  import plk_tb_log_pkg::*;

  longint unsigned cycle = 0;
  bit              open_record = 0;

  initial tready = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Log the beat accepted at this edge, and a cut on reset inside a record
    if (!rst_n) begin
      if (open_record) begin
        out_data.push_back(64'd0);
        out_keep.push_back(8'd0);
        out_last.push_back(1'b1);
        out_cut.push_back(1'b1);
      end
      open_record = 0;
    end else if (tvalid && tready) begin
      out_data.push_back(tdata);
      out_keep.push_back(tkeep);
      out_last.push_back(tlast);
      out_cut.push_back(1'b0);
      open_record = !tlast;
    end

    // Draw tready with random stalls
    if (stall_left > 0) begin
      stall_left = stall_left - 1;
      tready <= 1'b0;
    end else if (stall_max > 0 && $urandom_range(0, 999) < stall_permille) begin
      stall_left = $urandom_range(1, stall_max);
      tready <= 1'b0;
    end else begin
      tready <= ($urandom_range(0, 999) < ready_permille);
    end
  end
endinterface
