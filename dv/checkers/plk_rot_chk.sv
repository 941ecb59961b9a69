// Rotator checks

module plk_rot_chk #(
    parameter int NUM_CTX = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         chz_tok_valid,
    input logic [204:0] chz_tok,
    input logic         pil_upd_valid,
    input logic [  5:0] pil_upd_id,
    input logic [ 31:0] pil_upd_frame,
    input logic         rot_tok_valid,
    input logic [204:0] rot_tok,
    input logic         upd_hit_s1,
    input logic [  1:0] rcode_out,
    input logic         out_present
);

  localparam int LATENCY = 17;
  localparam int TOKEN_GAP = 4;
  localparam int CTX_REVISIT = 32;

  logic [1:0] in_type;
  logic [5:0] in_id;
  logic [31:0] in_frame;
  logic in_data;
  assign in_type = chz_tok[1:0];
  assign in_id = chz_tok[7:2];
  assign in_frame = chz_tok[44:13];
  assign in_data = chz_tok_valid && (in_type == 2'd2);

  // Track each context's last token cycle and last processed frame
  logic [31:0] cycle;
  logic [31:0] last_cycle[NUM_CTX];
  logic [NUM_CTX-1:0] seen;
  logic [NUM_CTX-1:0] seen_data;
  logic [31:0] last_frame[NUM_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= '0;
      seen <= '0;
      seen_data <= '0;
    end else begin
      cycle <= cycle + 1;
      if (chz_tok_valid) begin
        seen[in_id] <= 1'b1;
        last_cycle[in_id] <= cycle;
        if (in_type == 2'd1) seen_data[in_id] <= 1'b0;
        if (in_data) begin
          seen_data[in_id]  <= 1'b1;
          last_frame[in_id] <= in_frame;
        end
      end
    end
  end

  // Flag a context that comes back too early
  logic revisit_early;
  assign revisit_early = chz_tok_valid && seen[in_id] && (cycle - last_cycle[in_id] < CTX_REVISIT);

  // Flag an update for a frame the context has already processed
  logic upd_late;
  always_comb begin
    upd_late = 1'b0;
    if (pil_upd_valid) begin
      if (seen_data[pil_upd_id] && ($signed(pil_upd_frame - last_frame[pil_upd_id]) <= 0)) begin
        upd_late = 1'b1;
      end
      if (in_data && (in_id == pil_upd_id) && ($signed(pil_upd_frame - in_frame) <= 0)) begin
        upd_late = 1'b1;
      end
    end
  end

  a_token_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_tok_valid |=> !chz_tok_valid [* (TOKEN_GAP - 1)]);

  a_ctx_revisit :
  assert property (@(posedge clk) disable iff (!rst_n) !revisit_early);

  a_update_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !upd_late);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) chz_tok_valid |-> ##LATENCY rot_tok_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) rot_tok_valid |-> $past(
      chz_tok_valid, LATENCY
  ));

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n) rot_tok_valid |-> rot_tok[44:0] == $past(
      chz_tok[44:0], LATENCY
  ));

  a_passthrough :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_tok_valid && rot_tok[1:0] != 2'd2 |-> rot_tok == $past(
      chz_tok, LATENCY
  ));

  c_update_applied :
  cover property (@(posedge clk) disable iff (!rst_n) upd_hit_s1);

  c_update_with_token :
  cover property (@(posedge clk) disable iff (!rst_n) pil_upd_valid && chz_tok_valid);

  generate
    for (genvar rate = 0; rate < 4; rate++) begin : g_rate
      c_rate_output :
      cover property (@(posedge clk) disable iff (!rst_n)
          rot_tok_valid && rot_tok[1:0] == 2'd2 && rcode_out == rate && out_present);
    end
  endgenerate

endmodule

bind plk_rot plk_rot_chk #(
    .NUM_CTX(NUM_CTX)
) u_rot_chk (
    .clk(clk),
    .rst_n(rst_n),
    .chz_tok_valid(chz_tok_valid),
    .chz_tok(chz_tok),
    .pil_upd_valid(pil_upd_valid),
    .pil_upd_id(pil_upd_id),
    .pil_upd_frame(pil_upd_frame),
    .rot_tok_valid(rot_tok_valid),
    .rot_tok(rot_tok),
    .upd_hit_s1(upd_hit_s1),
    .rcode_out(rcode_out),
    .out_present(out_present)
);
