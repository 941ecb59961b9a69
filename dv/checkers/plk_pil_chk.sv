// Pilot stage checks

module plk_pil_chk #(
    parameter int NUM_CTX = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tim_tok_valid,
    input logic [204:0] tim_tok,
    input logic         pil_tok_valid,
    input logic [204:0] pil_tok,
    input logic         pil_upd_valid,
    input logic [ 31:0] pil_upd_rate,
    input logic         pil_end_valid,
    input logic [  5:0] pil_end_id,
    input logic [  1:0] pil_end_code,
    input logic         block0_done,
    input logic [  4:0] readback_count
);

  localparam int LATENCY = 38;
  localparam int UPDATE_LATENCY = 38;
  localparam int TOKEN_GAP = 4;
  localparam int CTX_REVISIT = 32;
  localparam int RATE_MAX = 687194;

  logic [1:0] in_type;
  logic [5:0] in_id;
  assign in_type = tim_tok[1:0];
  assign in_id   = tim_tok[7:2];

  // Track the spacing of the input
  logic [31:0] cycle;
  logic [31:0] last_any;
  logic [31:0] last_cycle[NUM_CTX];
  logic [NUM_CTX-1:0] seen;
  logic any_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      seen <= '0;
      any_seen <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (tim_tok_valid) begin
        any_seen <= 1'b1;
        last_any <= cycle;
        seen[in_id] <= 1'b1;
        last_cycle[in_id] <= cycle;
      end
    end
  end

  a_token_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_tok_valid && any_seen |-> cycle - last_any >= TOKEN_GAP)
  else $error("plk_pil: tokens closer than %0d cycles", TOKEN_GAP);

  a_revisit :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_tok_valid && seen[in_id] |-> cycle - last_cycle[in_id] >= CTX_REVISIT)
  else $error("plk_pil: context %0d back within %0d cycles", in_id, CTX_REVISIT);

  // Fixed latency, a token leaves only where one came in
  // Look back only across cycles after reset
  logic [7:0] age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= '0;
    else if (age != 8'hFF) age <= age + 1'b1;
  end
  logic warm;
  assign warm = age > 8'(LATENCY + 1);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm && pil_tok_valid |-> $past(tim_tok_valid, LATENCY) && $past(tim_tok[44:0], LATENCY) == pil_tok[44:0])
  else $error("plk_pil: output token without its input %0d cycles earlier", LATENCY);

  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm && pil_upd_valid |-> $past(tim_tok_valid, UPDATE_LATENCY))
  else $error("plk_pil: update not %0d cycles after its token", UPDATE_LATENCY);

  // The applied rate stays within 1 kHz/s
  logic rate_inside;
  logic rate_at_limit;
  assign rate_inside = $signed(pil_upd_rate) <= RATE_MAX && $signed(pil_upd_rate) >= -RATE_MAX;
  assign rate_at_limit = $signed(pil_upd_rate) == RATE_MAX || $signed(pil_upd_rate) == -RATE_MAX;

  a_rate_range :
  assert property (@(posedge clk) disable iff (!rst_n) pil_upd_valid |-> rate_inside)
  else $error("plk_pil: rate word %0d outside the range", $signed(pil_upd_rate));

  // The sync word is read back before pilot block 0 completes
  a_readback_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      block0_done |-> readback_count == 5'd16)
  else $error("plk_pil: pilot block 0 completed during the sync read-back");

  // One end report per burst
  logic [NUM_CTX-1:0] reported;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported <= '0;
    end else begin
      if (tim_tok_valid && in_type == 2'd1) reported[in_id] <= 1'b0;
      if (pil_end_valid) reported[pil_end_id] <= 1'b1;
    end
  end

  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      pil_end_valid |-> !reported[pil_end_id])
  else $error("plk_pil: second end report for context %0d", pil_end_id);

  a_end_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      pil_end_valid |-> pil_end_code != 2'd3)
  else $error("plk_pil: end code 3 is not defined");

  // Coverage
  generate
    for (genvar code = 0; code < 3; code++) begin : g_code
      c_end_code :
      cover property (@(posedge clk) disable iff (!rst_n) pil_end_valid && pil_end_code == code);
    end
  endgenerate

  c_update : cover property (@(posedge clk) disable iff (!rst_n) pil_upd_valid);

  c_rate_limit : cover property (@(posedge clk) disable iff (!rst_n) pil_upd_valid && rate_at_limit);

  c_update_with_end :
  cover property (@(posedge clk) disable iff (!rst_n) pil_upd_valid && pil_end_valid);

  c_segment :
  cover property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[45+33+:2] == 2'd2);

  c_curvature :
  cover property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[45+33+:2] == 2'd2 && pil_tok[45+75+:20] != 20'd0);

endmodule

bind plk_pil plk_pil_chk #(
    .NUM_CTX(NUM_CTX)
) u_pil_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_tok_valid(tim_tok_valid),
    .tim_tok(tim_tok),
    .pil_tok_valid(pil_tok_valid),
    .pil_tok(pil_tok),
    .pil_upd_valid(pil_upd_valid),
    .pil_upd_rate(pil_upd_rate),
    .pil_end_valid(pil_end_valid),
    .pil_end_id(pil_end_id),
    .pil_end_code(pil_end_code),
    .block0_done(s3_strobe && (q_mode == MODE_RUN) && q_inpil && s3_last_pilot && (q_blk == '0)),
    .readback_count(n_rcnt)
);
