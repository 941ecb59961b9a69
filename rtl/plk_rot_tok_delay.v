// Fixed-latency token delay

module plk_rot_tok_delay (
    clk,
    rst_n,
    in_valid,
    in_tok,
    out_valid,
    out_tok
);

  parameter TOK_BITS = 205;
  parameter LATENCY = 16;
  parameter DEPTH = 8;

  localparam PTR_W = $clog2(DEPTH);

  input clk;
  input rst_n;
  input in_valid;
  input [TOK_BITS-1:0] in_tok;
  output out_valid;
  output [TOK_BITS-1:0] out_tok;

  reg [LATENCY-1:0] tok_valid_pipe;
  reg [PTR_W-1:0] wr_ptr;
  reg [PTR_W-1:0] rd_ptr;
  reg [TOK_BITS-1:0] slot[0:DEPTH-1];
  reg [TOK_BITS-1:0] out_tok_q;

  // Track each token's age
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_pipe <= {LATENCY{1'b0}};
    end else begin
      tok_valid_pipe <= {tok_valid_pipe[LATENCY-2:0], in_valid};
    end
  end

  // Park tokens in arrival order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
    end else if (in_valid) begin
      wr_ptr <= wr_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_valid) slot[wr_ptr] <= in_tok;
  end

  // Release each token one cycle before its age reaches LATENCY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr <= {PTR_W{1'b0}};
    end else if (tok_valid_pipe[LATENCY-2]) begin
      rd_ptr <= rd_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tok_valid_pipe[LATENCY-2]) out_tok_q <= slot[rd_ptr];
  end

  assign out_valid = tok_valid_pipe[LATENCY-1];
  assign out_tok   = out_tok_q;

endmodule
