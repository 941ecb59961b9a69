// Record output checker

module plk_out_chk (
    clk,
    rst_n,
    llr_tok_valid,
    llr_tok,
    m_axis_tdata,
    m_axis_tkeep,
    m_axis_tlast,
    m_axis_tvalid,
    m_axis_tready,
    out_free_valid,
    out_free_id,
    out_rec_evt,
    out_buf_cnt_q,
    out_buf_push,
    out_queue_cnt_q,
    out_push_s3,
    out_queue_pop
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

  input clk;
  input rst_n;
  input llr_tok_valid;
  input [TOK_W-1:0] llr_tok;
  input [63:0] m_axis_tdata;
  input [7:0] m_axis_tkeep;
  input m_axis_tlast;
  input m_axis_tvalid;
  input m_axis_tready;
  input out_free_valid;
  input [ID_W-1:0] out_free_id;
  input out_rec_evt;
  input [2:0] out_buf_cnt_q;
  input out_buf_push;
  input [CTX_W:0] out_queue_cnt_q;
  input out_push_s3;
  input out_queue_pop;

  wire [TOK_TYPE_W-1:0] tok_type = llr_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] tok_id = llr_tok[TOK_ID_LSB+:CTX_W];
  wire [CTX_W-1:0] free_id = out_free_id[CTX_W-1:0];
  wire beat = m_axis_tvalid & m_axis_tready;

  // Shadow of open and closed records per id
  logic [NUM_CTX-1:0] open_q;
  logic [NUM_CTX-1:0] closed_q;
  int unsigned beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      closed_q <= '0;
      beats_q  <= 0;
    end else begin
      if (llr_tok_valid && tok_type == TOK_START) open_q[tok_id] <= 1'b1;
      if (llr_tok_valid && tok_type == TOK_CLOSE) begin
        open_q[tok_id]   <= 1'b0;
        closed_q[tok_id] <= 1'b1;
      end
      if (out_free_valid) closed_q[free_id] <= 1'b0;
      if (beat) beats_q <= m_axis_tlast ? 0 : beats_q + 1;
    end
  end

  // Stream stability under backpressure
  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ));

  // Framing
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tlast |-> m_axis_tkeep == 8'hFF);
  a_keep_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tkeep[0] && ((m_axis_tkeep & (m_axis_tkeep + 8'd1)) == 8'd0));
  a_min_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tlast |-> beats_q >= HDR_WORDS - 1);

  // One free and one record event per record
  a_free_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tlast |=> out_free_valid && out_rec_evt);
  a_free_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_free_valid |-> $past(
      beat && m_axis_tlast
  ));
  a_rec_evt :
  assert property (@(posedge clk) disable iff (!rst_n) out_rec_evt == out_free_valid);
  a_free_closed :
  assert property (@(posedge clk) disable iff (!rst_n) out_free_valid |-> closed_q[free_id]);

  // Token order per context
  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && tok_type == TOK_CLOSE |-> open_q[tok_id]);
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && tok_type == TOK_START |-> !open_q[tok_id] && !closed_q[tok_id]);
  a_data_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_tok_valid && tok_type == TOK_DATA |-> open_q[tok_id]);

  // Output buffer and record queue never overflow or underflow
  a_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_buf_push |-> out_buf_cnt_q < 3'd4 || (m_axis_tvalid && m_axis_tready));
  a_buf_max :
  assert property (@(posedge clk) disable iff (!rst_n) out_buf_cnt_q <= 3'd4);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push_s3 |-> out_queue_cnt_q < NUM_CTX || out_queue_pop);
  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) out_queue_pop |-> out_queue_cnt_q != 0);

  // Cover backpressure and short records
  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready);
  c_header_only :
  cover property (@(posedge clk) disable iff (!rst_n) beat && m_axis_tlast && beats_q == 3);
  c_buf_full :
  cover property (@(posedge clk) disable iff (!rst_n) out_buf_cnt_q == 3'd4);
  c_partial_word :
  cover property (@(posedge clk) disable iff (!rst_n) beat && m_axis_tlast && m_axis_tkeep != 8'hFF);

endmodule

bind plk_out plk_out_chk #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_tok_valid(llr_tok_valid),
    .llr_tok(llr_tok),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tkeep(m_axis_tkeep),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .out_free_valid(out_free_valid),
    .out_free_id(out_free_id),
    .out_rec_evt(out_rec_evt),
    .out_buf_cnt_q(out_buf_cnt_q),
    .out_buf_push(out_buf_push),
    .out_queue_cnt_q(out_queue_cnt_q),
    .out_push_s3(out_push_s3),
    .out_queue_pop(out_queue_pop)
);
