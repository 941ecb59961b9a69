// Matched filter checks

module plk_mf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         rot_tok_valid,
    input logic [204:0] rot_tok,
    input logic         mf_tok_valid,
    input logic [204:0] mf_tok
);

  localparam int LATENCY = 11;
  localparam int TOKEN_GAP = 4;

  a_token_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_tok_valid |=> !rot_tok_valid [* (TOKEN_GAP - 1)]);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rot_tok_valid |-> ##LATENCY mf_tok_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) mf_tok_valid |-> $past(
      rot_tok_valid, LATENCY
  ));

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n) mf_tok_valid |-> mf_tok[44:0] == $past(
      rot_tok[44:0], LATENCY
  ));

  a_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_tok_valid && mf_tok[1:0] == 2'd2 |-> mf_tok[45+32] == $past(
      rot_tok[45+32], LATENCY
  ));

  a_passthrough :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_tok_valid && !(mf_tok[1:0] == 2'd2 && mf_tok[45+32]) |-> mf_tok == $past(
      rot_tok, LATENCY
  ));

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      rot_tok_valid && rot_tok[45+32] ##TOKEN_GAP rot_tok_valid && rot_tok[45+32]);

endmodule

bind plk_mf plk_mf_chk u_mf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rot_tok_valid(rot_tok_valid),
    .rot_tok(rot_tok),
    .mf_tok_valid(mf_tok_valid),
    .mf_tok(mf_tok)
);
