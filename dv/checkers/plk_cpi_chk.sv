// Carrier interpolator checks

module plk_cpi_chk #(
    parameter int NUM_CTX = 64,
    parameter int DEPTH   = 528,
    parameter int ENTRY_W = 39,
    parameter int BANK_AW = 15,
    parameter int DESC_W  = 161,
    parameter int BUF_AW  = 10
) (
    input logic               clk,
    input logic               rst_n,
    input logic               pil_tok_valid,
    input logic [      204:0] pil_tok,
    input logic               cpi_tok_valid,
    input logic [      204:0] cpi_tok,
    input logic               sym_write,
    input logic               seg_close,
    input logic               close_hold,
    input logic               grant_close,
    input logic               grant_sym,
    input logic [        9:0] ctx_remaining,
    input logic [       15:0] ctx_write_ptr,
    input logic [       15:0] ctx_read_ptr,
    input logic               queue_push,
    input logic               queue_push_bank,
    input logic [BANK_AW-1:0] queue_push_addr,
    input logic [ENTRY_W-1:0] queue_push_data,
    input logic               queue_issue,
    input logic [        2:0] queue_count,
    input logic [        1:0] bank_en,
    input logic [        1:0] bank_we,
    input logic [BANK_AW-1:0] bank_addr0,
    input logic [BANK_AW-1:0] bank_addr1,
    input logic [ENTRY_W-1:0] bank_wdata0,
    input logic [ENTRY_W-1:0] bank_wdata1,
    input logic [        5:0] write_ctx,
    input logic [ BUF_AW-1:0] write_ptr,
    input logic [ENTRY_W-1:0] write_entry,
    input logic [ DESC_W-1:0] close_desc,
    input logic [        5:0] read_ctx,
    input logic [ BUF_AW-1:0] read_ptr,
    input logic [        1:0] out_slot,
    input logic [        5:0] out_ctx,
    input logic [ENTRY_W-1:0] out_entry,
    input logic [ DESC_W-1:0] out_desc
);

  logic [1:0] out_type;
  logic [5:0] out_id;
  assign out_type = cpi_tok[1:0];
  assign out_id   = cpi_tok[7:2];

  // A context has at most one segment waiting
  a_one_segment :
  assert property (@(posedge clk) disable iff (!rst_n) seg_close |-> ctx_remaining == '0)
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

  // Write queue never overflows
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_WAIT_MAX = 4;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(QUEUE_DEPTH))
  else $error("plk_cpi: write queue holds %0d entries", queue_count);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && queue_count == 3'(QUEUE_DEPTH) |-> queue_issue)
  else $error("plk_cpi: symbol pushed into a full write queue");

  // Every pushed symbol reaches its bank once, in order, with its address and data
  typedef struct packed {
    logic bank;
    logic [BANK_AW-1:0] addr;
    logic [ENTRY_W-1:0] data;
  } write_t;

  localparam int SHADOW = 8;
  write_t shadow[SHADOW];
  logic [2:0] shadow_head;
  logic [2:0] shadow_tail;
  logic [3:0] shadow_count;
  write_t oldest;
  logic bank_write;
  logic write_bank;
  logic write_match;
  int unsigned head_wait;

  assign bank_write = (bank_en[0] && bank_we[0]) || (bank_en[1] && bank_we[1]);
  assign write_bank = bank_en[1] && bank_we[1];
  assign oldest = shadow[shadow_head];
  assign write_match = shadow_count != 0 && oldest.bank == write_bank &&
      oldest.addr == (write_bank ? bank_addr1 : bank_addr0) &&
      oldest.data == (write_bank ? bank_wdata1 : bank_wdata0);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_en[0] && bank_we[0] && bank_en[1] && bank_we[1]))
  else $error("plk_cpi: both banks written in one cycle");

  a_queue_no_loss :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> write_match)
  else $error("plk_cpi: bank write does not match the oldest queued symbol");

  a_queue_wait :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait < QUEUE_WAIT_MAX)
  else $error("plk_cpi: queued symbol waited %0d cycles", head_wait);

  // Record pushes, retire them as they reach a bank
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head <= '0;
      shadow_tail <= '0;
      shadow_count <= '0;
      head_wait <= 0;
    end else begin
      if (queue_push) begin
        shadow[shadow_tail] <= {queue_push_bank, queue_push_addr, queue_push_data};
        shadow_tail <= shadow_tail + 1'b1;
      end
      if (bank_write) shadow_head <= shadow_head + 1'b1;
      shadow_count <= shadow_count + 4'(queue_push) - 4'(bank_write);
      head_wait <= (queue_count != 0 && !queue_issue) ? head_wait + 1 : 0;
    end
  end

  // Nothing is left behind once the queue is empty
  a_queue_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_count == 0 && !bank_write |-> shadow_count == 0)
  else $error("plk_cpi: %0d queued symbols never reached a bank", shadow_count);

  // Every symbol leaves with its own entry and the descriptor of its segment
  localparam logic [1:0] SLOT_SYM = 2'd3;
  logic [ENTRY_W-1:0] entry_model[NUM_CTX][DEPTH];
  logic [DESC_W-1:0] desc_model[NUM_CTX];
  logic [ENTRY_W-1:0] entry_want[1:2];
  logic [5:0] ctx_want;
  logic [DESC_W-1:0] desc_want;

  always_ff @(posedge clk) begin
    if (sym_write) entry_model[write_ctx][write_ptr] <= write_entry;
    if (seg_close) desc_model[write_ctx] <= close_desc;
    entry_want[1] <= entry_model[read_ctx][read_ptr];
    ctx_want <= read_ctx;
    entry_want[2] <= entry_want[1];
    desc_want <= desc_model[ctx_want];
  end

  a_symbol_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_slot == SLOT_SYM |-> out_entry == entry_want[2])
  else $error("plk_cpi: context %0d read symbol %h, written %h", out_ctx, out_entry, entry_want[2]);

  a_desc_intact :
  assert property (@(posedge clk) disable iff (!rst_n) out_slot == SLOT_SYM |-> out_desc == desc_want)
  else
    $error("plk_cpi: context %0d read descriptor %h, closed with %h", out_ctx, out_desc, desc_want);

  // Coverage
  c_queue_two :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count >= 3'd2);
  c_queue_passed_over :
  cover property (@(posedge clk) disable iff (!rst_n) queue_count != 0 && !queue_issue);
  c_close_held :
  cover property (@(posedge clk) disable iff (!rst_n) close_hold);
  c_close_emitted :
  cover property (@(posedge clk) disable iff (!rst_n) grant_close);
  c_close_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      pil_tok_valid && pil_tok[1:0] == 2'd3 && !close_hold ##1 1'b1);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) cpi_tok_valid ##1 cpi_tok_valid ##1 cpi_tok_valid);

endmodule

bind plk_cpi plk_cpi_chk #(
    .NUM_CTX(NUM_CTX),
    .DEPTH  (SYMBUF_DEPTH),
    .ENTRY_W(ENTRY_W),
    .BANK_AW(BANK_AW),
    .DESC_W (DESC_W),
    .BUF_AW (BUF_AW)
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
    .ctx_read_ptr(16'(rd_ptr[i1_ctx])),
    .queue_push(u_buf.wr_valid),
    .queue_push_bank(u_buf.wr_bank),
    .queue_push_addr(u_buf.wr_addr),
    .queue_push_data(u_buf.wr_data),
    .queue_issue(u_buf.queue_issue),
    .queue_count(u_buf.queue_count),
    .bank_en(u_buf.bank_en_q),
    .bank_we(u_buf.bank_we_q),
    .bank_addr0(u_buf.bank_addr_q[0]),
    .bank_addr1(u_buf.bank_addr_q[1]),
    .bank_wdata0(u_buf.bank_wdata_q[0]),
    .bank_wdata1(u_buf.bank_wdata_q[1]),
    .write_ctx(6'(i1_ctx)),
    .write_ptr(i1_wr_ptr),
    .write_entry(i1_entry),
    .close_desc(i1_desc),
    .read_ctx(6'(g1_ctx)),
    .read_ptr(g1_ptr),
    .out_slot(r0_slot),
    .out_ctx(6'(r0_ctx)),
    .out_entry(buf_rdata),
    .out_desc(desc_rdata)
);
