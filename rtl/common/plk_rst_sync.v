// Reset synchronizer

module plk_rst_sync (
    clk,
    rst_n_in,
    rst_n_out
);

  parameter STAGES = 2;

  input clk;
  input rst_n_in;
  output rst_n_out;

  reg [STAGES-1:0] sync_q;

  // Assert at once, release on the clock
  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) sync_q <= {STAGES{1'b0}};
    else sync_q <= {sync_q[STAGES-2:0], 1'b1};
  end

  assign rst_n_out = sync_q[STAGES-1];

endmodule
