// Sample ring token port proof harness

module plk_fv_ring (
    clk,
    rst_n,
    any_newest,
    any_frame_any,
    any_wr_start,
    any_wr_slot,
    any_wr_tag,
    any_fft_data,
    any_acq_req,
    any_acq_ch,
    any_acq_frame,
    any_tok_valid,
    any_tok,
    any_tag_rd,
    any_tag_slot
);

  parameter NUM_CH = 2;
  parameter NUM_CTX = 4;
  parameter ACQ_N = 16;
  parameter CHIRP_N = 4;
  parameter MAX_PILOT_SPACING = 128;
  parameter MAX_PAYLOAD = 16;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = TS_W + SWAPC_W + OVRC_W;
  localparam READY_WINDOW = 4;

  input clk;
  input rst_n;
  input [FRAME_W-1:0] any_newest;
  input any_frame_any;
  input any_wr_start;
  input [RING_AW-1:0] any_wr_slot;
  input [TAG_W-1:0] any_wr_tag;
  input [CPLX_W-1:0] any_fft_data;
  input any_acq_req;
  input [CHN_W-1:0] any_acq_ch;
  input [FRAME_W-1:0] any_acq_frame;
  input any_tok_valid;
  input [TOK_W-1:0] any_tok;
  input any_tag_rd;
  input [RING_AW-1:0] any_tag_slot;

  wire chz_tok_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  plk_chz_ring #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .chz_frame_newest(any_newest),
      .chz_frame_any(any_frame_any),
      .chz_wr_start(any_wr_start),
      .chz_wr_slot(any_wr_slot),
      .chz_wr_tag(any_wr_tag),
      .chz_wr_last(),
      .chz_fft_rd_ch(),
      .chz_fft_rd_data(any_fft_data),
      .acq_ring_req(any_acq_req),
      .acq_ring_ch(any_acq_ch),
      .acq_ring_frame(any_acq_frame),
      .chz_acq_ring_gnt(),
      .chz_acq_ring_rvalid(),
      .chz_acq_ring_rdata(),
      .chz_acq_ring_lost(),
      .ctx_tok_valid(any_tok_valid),
      .ctx_tok(any_tok),
      .chz_tok_ready(chz_tok_ready),
      .chz_tok_valid(),
      .chz_tok(),
      .chz_lost_valid(),
      .chz_lost_id(),
      .chz_lost_frame(),
      .ctx_tag_rd_valid(any_tag_rd),
      .ctx_tag_rd_slot(any_tag_slot),
      .chz_tag_rvalid(),
      .chz_tag_ts(),
      .chz_tag_swap_cnt(),
      .chz_tag_ovr_cnt()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Cycles in a row without chz_tok_ready
  reg [1:0] closed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) closed_q <= 2'd0;
    else if (chz_tok_ready) closed_q <= 2'd0;
    else if (closed_q != 2'd3) closed_q <= closed_q + 1'b1;
  end

  // The context manager's progress proofs assume this window
  a_tok_ready_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      chz_tok_ready || closed_q != 2'(READY_WINDOW - 1));

  // Tie the slot counter to the window for induction
  a_inv_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_ring.chz_ring_run_q || chz_tok_ready ||
      {1'b0, closed_q} + {1'b0, 2'd2 - u_ring.chz_ring_slot_q} <= 3'd3);

`ifdef FORMAL
  // Start every trace in reset
  reg formal_init = 1'b1;

  always @(posedge clk) formal_init <= 1'b0;

  always @(*) if (formal_init) assume (!rst_n);
`endif

endmodule
