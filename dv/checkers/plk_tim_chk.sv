// Timing stage checks

module plk_tim_chk #(
    parameter int NUM_CTX = 64
) (
    input logic         clk,
    input logic         rst_n,
    input logic         mf_tok_valid,
    input logic [204:0] mf_tok,
    input logic         tim_tok_valid,
    input logic [204:0] tim_tok
);

  localparam int LATENCY = 10;
  localparam int TOKEN_GAP = 4;
  localparam int PRESENT = 45 + 32;
  localparam int SYMIDX = 45 + 33;

  logic [1:0] out_type;
  logic [5:0] out_id;
  logic out_strobe;
  logic [15:0] out_symidx;
  assign out_type = tim_tok[1:0];
  assign out_id = tim_tok[7:2];
  assign out_strobe = tim_tok_valid && (out_type == 2'd2) && tim_tok[PRESENT];
  assign out_symidx = tim_tok[SYMIDX+:16];

  // Follow each context's strobe index and the samples between strobes
  logic [15:0] next_index[NUM_CTX];
  logic [NUM_CTX-1:0] struck;
  logic [7:0] gap[NUM_CTX];
  logic in_sample;
  assign in_sample = mf_tok_valid && (mf_tok[1:0] == 2'd2) && mf_tok[PRESENT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      struck <= '0;
    end else if (tim_tok_valid) begin
      if (out_type == 2'd1) begin
        next_index[out_id] <= 16'd0;
        struck[out_id] <= 1'b0;
      end else if (out_strobe) begin
        next_index[out_id] <= out_symidx + 16'd1;
        struck[out_id] <= 1'b1;
      end
    end
  end

  logic [7:0] gap_now;
  logic [LATENCY-1:0] sample_pipe;
  assign gap_now = gap[out_id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sample_pipe <= '0;
    else sample_pipe <= {sample_pipe[LATENCY-2:0], in_sample};
  end

  always_ff @(posedge clk) begin
    if (tim_tok_valid && out_type == 2'd1) begin
      gap[out_id] <= 8'd0;
    end else if (out_strobe) begin
      gap[out_id] <= 8'd1;
    end else if (tim_tok_valid && out_type == 2'd2 && sample_pipe[LATENCY-1]) begin
      gap[out_id] <= gap[out_id] + 8'd1;
    end
  end

  a_token_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      mf_tok_valid |=> !mf_tok_valid [* (TOKEN_GAP - 1)]);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mf_tok_valid |-> ##LATENCY tim_tok_valid);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) tim_tok_valid |-> $past(
      mf_tok_valid, LATENCY
  ));

  a_header :
  assert property (@(posedge clk) disable iff (!rst_n) tim_tok_valid |-> tim_tok[44:0] == $past(
      mf_tok[44:0], LATENCY
  ));

  a_strobe_needs_sample :
  assert property (@(posedge clk) disable iff (!rst_n) out_strobe |-> sample_pipe[LATENCY-1]);

  a_index_no_slip :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_strobe |-> out_symidx == (struck[out_id] ? next_index[out_id] : 16'd0));

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_strobe && struck[out_id] |-> gap_now >= 8'd3 && gap_now <= 8'd5);

  c_wrap_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_strobe && struck[out_id] && gap_now == 8'd3);

  c_wrap_long :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_strobe && struck[out_id] && gap_now == 8'd5);

endmodule

bind plk_tim plk_tim_chk #(
    .NUM_CTX(NUM_CTX)
) u_tim_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mf_tok_valid(mf_tok_valid),
    .mf_tok(mf_tok),
    .tim_tok_valid(tim_tok_valid),
    .tim_tok(tim_tok)
);
