// Carrier interpolator checks

module plk_cpi_chk #(
    parameter int NUM_CTX = 64,
    parameter int DEPTH = 528
) (
    input logic         clk,
    input logic         rst_n,
    input logic         pil_tok_valid,
    input logic [204:0] pil_tok,
    input logic         cpi_tok_valid,
    input logic [204:0] cpi_tok,
    input logic         sym_write,
    input logic         seg_close,
    input logic         close_hold,
    input logic         grant_close,
    input logic         grant_sym,
    input logic [  9:0] ctx_remaining,
    input logic [ 15:0] ctx_write_ptr,
    input logic [ 15:0] ctx_read_ptr
);

  logic [1:0] out_type;
  logic [5:0] out_id;
  assign out_type = cpi_tok[1:0];
  assign out_id   = cpi_tok[7:2];

  // A context has at most one segment waiting
  a_one_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
      seg_close |-> ctx_remaining == '0)
  else $error("plk_cpi: segment closed while the previous one is still being read");

  // A write never lands on a symbol that has not been read
  logic [15:0] ahead;
  assign ahead = (ctx_write_ptr >= ctx_read_ptr) ? ctx_write_ptr - ctx_read_ptr :
      ctx_write_ptr + 16'(DEPTH) - ctx_read_ptr;

  a_no_overtake :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_write && ctx_remaining != '0 |-> ahead >= 16'(ctx_remaining))
  else $error("plk_cpi: symbol write overtakes the readout");

  // Nothing of a context leaves after its close, until the next start
  logic [NUM_CTX-1:0] closed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed <= '0;
    end else if (cpi_tok_valid) begin
      if (out_type == 2'd1) closed[out_id] <= 1'b0;
      if (out_type == 2'd3) closed[out_id] <= 1'b1;
    end
  end

  a_close_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpi_tok_valid && out_type == 2'd2 |-> !closed[out_id])
  else $error("plk_cpi: symbol of context %0d after its close", out_id);

  a_no_double_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(grant_close && grant_sym))
  else $error("plk_cpi: close and symbol granted in one cycle");

  // Coverage
  c_close_held : cover property (@(posedge clk) disable iff (!rst_n) close_hold);
  c_close_emitted : cover property (@(posedge clk) disable iff (!rst_n) grant_close);
  c_close_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[1:0] == 2'd3 && !close_hold ##1 1'b1);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) cpi_tok_valid ##1 cpi_tok_valid ##1 cpi_tok_valid);

endmodule

bind plk_cpi plk_cpi_chk #(
    .NUM_CTX(NUM_CTX),
    .DEPTH(SYMBUF_DEPTH)
) u_cpi_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pil_tok_valid(pil_tok_valid),
    .pil_tok(pil_tok),
    .cpi_tok_valid(cpi_tok_valid),
    .cpi_tok(cpi_tok),
    .sym_write(i1_sym),
    .seg_close(i1_seg),
    .close_hold(i1_hold),
    .grant_close(g_close),
    .grant_sym(g_sym),
    .ctx_remaining(rd_rem[i1_ctx]),
    .ctx_write_ptr(16'(wr_ptr[i1_ctx])),
    .ctx_read_ptr(16'(rd_ptr[i1_ctx]))
);
