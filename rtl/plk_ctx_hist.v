// Recent swap or overrun frames

module plk_ctx_hist (
    clk,
    rst_n,
    chz_event_frame,
    chz_event_valid,
    chz_frame_newest,
    ctx_pre_frame,
    ctx_hist_frame,
    ctx_hist_hit
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter DEPTH = 4;

  /* verilator lint_off UNUSEDPARAM */
  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [FRAME_W-1:0] chz_event_frame;
  input chz_event_valid;
  input [FRAME_W-1:0] chz_frame_newest;
  input [FRAME_W-1:0] ctx_pre_frame;
  output reg [FRAME_W-1:0] ctx_hist_frame;
  output reg ctx_hist_hit;

  integer k;

  reg [FRAME_W-1:0] hist_frame_q[0:DEPTH-1];
  reg [DEPTH-1:0] hist_valid_q;
  reg [DEPTH-1:0] hist_old_q;
  reg hist_shift_q;

  wire hist_new = chz_event_valid && (!hist_valid_q[0] || (chz_event_frame != hist_frame_q[0]));

  // Mark entries older than any preamble still to be confirmed
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hist_old_q[g] <= 1'b0;
        else hist_old_q[g] <= (chz_frame_newest - hist_frame_q[g]) >= HOLD_FRAMES[FRAME_W-1:0];
      end
    end
  endgenerate

  // Shift in each new frame, newest first. The age flags lag the shift by a
  // cycle, so they are not applied in the cycle after one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= {DEPTH{1'b0}};
      hist_shift_q <= 1'b0;
    end else begin
      hist_shift_q <= hist_new;
      if (hist_new) hist_valid_q <= {hist_valid_q[DEPTH-2:0], 1'b1};
      else if (!hist_shift_q) hist_valid_q <= hist_valid_q & ~hist_old_q;
    end
  end

  always @(posedge clk) begin
    if (hist_new) begin
      hist_frame_q[0] <= chz_event_frame;
      for (k = 1; k < DEPTH; k = k + 1) hist_frame_q[k] <= hist_frame_q[k-1];
    end
  end

  // Earliest kept frame after the preamble start
  reg [FRAME_W-1:0] since;
  always @(*) begin
    ctx_hist_frame = hist_frame_q[0];
    ctx_hist_hit   = 1'b0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      since = hist_frame_q[k] - ctx_pre_frame;
      if (hist_valid_q[k] && !since[FRAME_W-1] && (since != 0)) begin
        ctx_hist_frame = hist_frame_q[k];
        ctx_hist_hit   = 1'b1;
      end
    end
  end

endmodule
