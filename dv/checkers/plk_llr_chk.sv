// Soft-bit stage checks

module plk_llr_chk #(
    parameter int NUM_CTX = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         cpi_tok_valid,
    input logic [204:0] cpi_tok,
    input logic         llr_tok_valid,
    input logic [204:0] llr_tok
);

  localparam int LATENCY = 11;

  logic [1:0] out_type;
  logic [5:0] out_id;
  assign out_type = llr_tok[1:0];
  assign out_id   = llr_tok[7:2];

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
      warm |-> llr_tok_valid == $past(cpi_tok_valid, LATENCY))
  else $error("plk_llr: latency is not %0d cycles", LATENCY);

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      warm && llr_tok_valid |-> llr_tok[44:0] == $past(cpi_tok[44:0], LATENCY))
  else $error("plk_llr: token header changed");

  a_llr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && out_type == 2'd2 |-> llr_tok[45+:8] != 8'h80 && llr_tok[45+32])
  else $error("plk_llr: LLR outside -127 to 127 or without the present bit");

  // Nothing of a context leaves after its close, until the next start
  logic [NUM_CTX-1:0] closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed <= '0;
    end else if (llr_tok_valid) begin
      if (out_type == 2'd1) closed[out_id] <= 1'b0;
      if (out_type == 2'd3) closed[out_id] <= 1'b1;
    end
  end

  a_close_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && out_type == 2'd2 |-> !closed[out_id])
  else $error("plk_llr: LLR of context %0d after its close", out_id);

  // Coverage
  c_saturated_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && out_type == 2'd2 && llr_tok[45+:8] == 8'h7F);
  c_saturated_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && out_type == 2'd2 && llr_tok[45+:8] == 8'h81);
  c_close_snr :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && out_type == 2'd3 && llr_tok[45+136+:16] != 16'h8000);

endmodule

bind plk_llr plk_llr_chk #(
    .NUM_CTX(NUM_CTX)
) u_llr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpi_tok_valid(cpi_tok_valid),
    .cpi_tok(cpi_tok),
    .llr_tok_valid(llr_tok_valid),
    .llr_tok(llr_tok)
);
