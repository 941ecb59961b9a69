// Context manager checker

module plk_ctx_chk (
    clk,
    rst_n,
    acq_conf_valid,
    ctx_conf_ready,
    ctx_tok_valid,
    ctx_tok,
    chz_tok_ready,
    out_free_valid,
    out_free_id,
    ctx_drop_evt,
    ctx_abort_evt,
    ctx_ring_trunc_evt,
    ctx_active_cnt,
    ctx_state_flat,
    ctx_ahead_flat,
    ctx_end_valid_flat,
    ctx_data_load,
    ctx_iss_id_q,
    ctx_stg_busy_q,
    ctx_pool_cnt_q,
    ctx_fresh_q,
    ctx_free_ok,
    ctx_alloc,
    ctx_cancel,
    ctx_elig_q,
    ctx_gnt_take,
    ctx_gnt_id
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [1:0] SH_FREE = 2'd0;
  localparam logic [1:0] SH_RUN = 2'd1;
  localparam logic [1:0] SH_CLOSED = 2'd2;

  input clk;
  input rst_n;
  input acq_conf_valid;
  input ctx_conf_ready;
  input ctx_tok_valid;
  input [TOK_W-1:0] ctx_tok;
  input chz_tok_ready;
  input out_free_valid;
  input [ID_W-1:0] out_free_id;
  input ctx_drop_evt;
  input ctx_abort_evt;
  input ctx_ring_trunc_evt;
  input [ID_W:0] ctx_active_cnt;
  input [2*NUM_CTX-1:0] ctx_state_flat;
  input [(RING_AW+2)*NUM_CTX-1:0] ctx_ahead_flat;
  input [NUM_CTX-1:0] ctx_end_valid_flat;
  input ctx_data_load;
  input [CTX_W-1:0] ctx_iss_id_q;
  input ctx_stg_busy_q;
  input [CTX_W:0] ctx_pool_cnt_q;
  input [CTX_W:0] ctx_fresh_q;
  input ctx_free_ok;
  input ctx_alloc;
  input ctx_cancel;
  input [8*((NUM_CTX+7)/8)-1:0] ctx_elig_q;
  input ctx_gnt_take;
  input [CTX_W-1:0] ctx_gnt_id;

  wire acc = ctx_tok_valid & chz_tok_ready;
  wire [TOK_TYPE_W-1:0] tok_type = ctx_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] tok_id = ctx_tok[TOK_ID_LSB+:CTX_W];
  wire [FRAME_W-1:0] tok_frame = ctx_tok[TOK_FRAME_LSB+:FRAME_W];
  wire [CTX_W-1:0] free_id = out_free_id[CTX_W-1:0];

  // Shadow of every context from the accepted tokens
  logic [1:0] sh_state[NUM_CTX];
  logic [FRAME_W-1:0] sh_next[NUM_CTX];
  longint unsigned sh_last_acc[NUM_CTX];
  longint unsigned cycle;
  longint unsigned last_any_acc;
  logic any_acc_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_CTX; k++) sh_state[k] <= SH_FREE;
      cycle <= 0;
      any_acc_seen <= 1'b0;
    end else begin
      cycle <= cycle + 1;
      if (acc) begin
        any_acc_seen <= 1'b1;
        last_any_acc <= cycle;
        sh_last_acc[tok_id] <= cycle;
        case (tok_type)
          TOK_START: begin
            sh_state[tok_id] <= SH_RUN;
            sh_next[tok_id]  <= tok_frame;
          end
          TOK_DATA:  sh_next[tok_id] <= tok_frame + 1'b1;
          TOK_CLOSE: sh_state[tok_id] <= SH_CLOSED;
          default:   ;
        endcase
      end
      if (out_free_valid) sh_state[free_id] <= SH_FREE;
    end
  end

  // Facts about the token being accepted
  wire [1:0] tok_sh_state = sh_state[tok_id];
  wire tok_in_order = (tok_frame == sh_next[tok_id]);
  wire tok_revisit_ok = (cycle - sh_last_acc[tok_id]) >= CTX_REVISIT;
  wire tok_gap_ok = !any_acc_seen || ((cycle - last_any_acc) >= TOKEN_GAP);

  // Allocation, order and exactly-once free
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc && tok_type == TOK_START |-> tok_sh_state == SH_FREE);
  a_data_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc && tok_type == TOK_DATA |-> tok_sh_state == SH_RUN);
  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc && tok_type == TOK_CLOSE |-> tok_sh_state == SH_RUN);
  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc && tok_type == TOK_DATA |-> tok_in_order);
  a_free_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_free_valid |-> sh_state[free_id] == SH_CLOSED);
  a_no_type_none :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_tok_valid |-> tok_type != TOK_NONE);

  // Token spacing
  a_revisit :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc && tok_type != TOK_START |-> tok_revisit_ok);
  a_token_gap :
  assert property (@(posedge clk) disable iff (!rst_n) acc |-> tok_gap_ok);

  // Token held under backpressure
  a_tok_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_tok_valid && !chz_tok_ready |=> ctx_tok_valid && $stable(
      ctx_tok
  ));

  // No DATA token beyond an end frame that is already known
  // The context's end frame less its next frame, on the low ring-index bits
  wire [RING_AW+1:0] load_margin = ctx_ahead_flat[(RING_AW+2)*ctx_iss_id_q+:RING_AW+2];
  a_no_data_past_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_data_load && ctx_end_valid_flat[ctx_iss_id_q] |-> !load_margin[RING_AW+1]);

  // Allocated count
  int allocated;
  always_comb begin
    allocated = ctx_stg_busy_q ? 1 : 0;
    for (int k = 0; k < NUM_CTX; k++) begin
      if (ctx_state_flat[2*k+:2] != 2'd0) allocated++;
    end
  end

  a_active_cnt :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ctx_active_cnt) == allocated);
  a_active_max :
  assert property (@(posedge clk) disable iff (!rst_n) int'(ctx_active_cnt) <= NUM_CTX);

  // Free pool holds every id that is not allocated
  a_pool_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(ctx_pool_cnt_q) + NUM_CTX - int'(ctx_fresh_q) + int'(ctx_active_cnt) == NUM_CTX);
  a_pool_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_free_ok |-> ctx_pool_cnt_q < NUM_CTX);

  // Grants to other ids of the same group while an id stays eligible
  int overtaken[NUM_CTX];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < NUM_CTX; k++) overtaken[k] <= 0;
    end else begin
      for (int k = 0; k < NUM_CTX; k++) begin
        if (!ctx_elig_q[k] || (ctx_gnt_take && int'(ctx_gnt_id) == k)) overtaken[k] <= 0;
        else if (ctx_gnt_take && int'(ctx_gnt_id) / 8 == k / 8) overtaken[k] <= overtaken[k] + 1;
      end
    end
  end

  // Round robin within a group passes every other id of the group at most once
  for (genvar k = 0; k < NUM_CTX; k++) begin : g_fair
    localparam int GROUP_SIZE = (NUM_CTX - 8 * (k / 8) < 8) ? NUM_CTX - 8 * (k / 8) : 8;
    a_grant_fair :
    assert property (@(posedge clk) disable iff (!rst_n) overtaken[k] <= GROUP_SIZE - 1);
  end

  // Covers
  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_cancel);
  c_free_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_free_ok && ctx_alloc);
  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_drop_evt);
  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_abort_evt);
  c_ring_trunc :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_ring_trunc_evt);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(ctx_active_cnt) == NUM_CTX);
  c_conf_wait :
  cover property (@(posedge clk) disable iff (!rst_n) acq_conf_valid && !ctx_conf_ready);
  c_tok_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_tok_valid && !chz_tok_ready);

endmodule

bind plk_ctx plk_ctx_chk #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_ctx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .acq_conf_valid(acq_conf_valid),
    .ctx_conf_ready(ctx_conf_ready),
    .ctx_tok_valid(ctx_tok_valid),
    .ctx_tok(ctx_tok),
    .chz_tok_ready(chz_tok_ready),
    .out_free_valid(out_free_valid),
    .out_free_id(out_free_id),
    .ctx_drop_evt(ctx_drop_evt),
    .ctx_abort_evt(ctx_abort_evt),
    .ctx_ring_trunc_evt(ctx_ring_trunc_evt),
    .ctx_active_cnt(ctx_active_cnt),
    .ctx_state_flat(ctx_state_flat),
    .ctx_ahead_flat(ctx_ahead_flat),
    .ctx_end_valid_flat(ctx_end_valid_flat),
    .ctx_data_load(ctx_data_load),
    .ctx_iss_id_q(ctx_iss_id_q),
    .ctx_stg_busy_q(ctx_stg_busy_q),
    .ctx_pool_cnt_q(ctx_pool_cnt_q),
    .ctx_fresh_q(ctx_fresh_q),
    .ctx_free_ok(ctx_free_ok),
    .ctx_alloc(ctx_alloc),
    .ctx_cancel(ctx_cancel),
    .ctx_elig_q(ctx_elig_q),
    .ctx_gnt_take(ctx_gnt_take),
    .ctx_gnt_id(ctx_gnt_id)
);
