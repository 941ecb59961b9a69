// Context manager and record output proof harness

module plk_fv_ctx (
    clk,
    rst_n,
    any_conf_valid,
    any_conf_ch,
    any_conf_frame,
    any_snap_rate,
    any_tick,
    any_frame_start,
    any_tok_ready,
    any_lost_valid,
    any_lost_id,
    any_lost_frame,
    any_end_valid,
    any_end_id,
    any_end_frame,
    any_end_code,
    any_disable,
    any_present,
    any_ready,
    any_free_valid,
    any_free_id
);

  parameter NUM_CH = 2;
  parameter NUM_CTX = 4;
  parameter ACQ_N = 16;
  parameter CHIRP_N = 4;
  parameter MAX_PILOT_SPACING = 128;
  parameter MAX_PAYLOAD = 16;
  parameter WITH_OUT = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input any_conf_valid;
  input any_conf_ch;
  input [FRAME_W-1:0] any_conf_frame;
  input [CFG_RATE_W-1:0] any_snap_rate;
  input any_tick;
  input [FRAME_W-1:0] any_frame_start;
  input any_tok_ready;
  input any_lost_valid;
  input [ID_W-1:0] any_lost_id;
  input [FRAME_W-1:0] any_lost_frame;
  input any_end_valid;
  input [ID_W-1:0] any_end_id;
  input [FRAME_W-1:0] any_end_frame;
  input [END_CODE_W-1:0] any_end_code;
  input [NUM_CH-1:0] any_disable;
  input any_present;
  input any_ready;
  input any_free_valid;
  input [ID_W-1:0] any_free_id;

  // Only the rate field of a snapshot steers the context
  wire [CFG_W-1:0] snap_cfg = {{(CFG_W - CFG_RATE_W) {1'b0}}, any_snap_rate};

  // Newest frame starts anywhere and steps by one
  reg [FRAME_W-1:0] newest_q;
  reg frame_any_q;
  reg started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_any_q <= 1'b0;
      started_q   <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (any_tick) frame_any_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!started_q) newest_q <= any_frame_start;
    else if (any_tick) newest_q <= newest_q + 1'b1;
  end

  // Tag reads answer after TAG_RD_LAT cycles
  wire ctx_tag_rd_valid;
  wire [FRAME_W-1:0] ctx_tag_rd_frame;
  reg [TAG_RD_LAT-1:0] tag_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_pipe_q <= {TAG_RD_LAT{1'b0}};
    else tag_pipe_q <= {tag_pipe_q[TAG_RD_LAT-2:0], ctx_tag_rd_valid};
  end

  wire ctx_conf_ready;
  wire ctx_snap_req;
  wire [CHN_W-1:0] ctx_snap_ch;
  wire [FRAME_W-1:0] ctx_snap_frame;
  wire ctx_tok_valid;
  wire [TOK_W-1:0] ctx_tok;
  wire ctx_drop_evt;
  wire ctx_ring_trunc_evt;
  wire ctx_abort_evt;
  wire [ID_W:0] ctx_active_cnt;
  wire out_free_valid;
  wire [ID_W-1:0] out_free_id;

  plk_ctx #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .acq_conf_valid(any_conf_valid),
      .ctx_conf_ready(ctx_conf_ready),
      .acq_conf_ch({{(CHN_W - 1) {1'b0}}, any_conf_ch}),
      .acq_conf_tsync_frame(any_conf_frame),
      .acq_conf_tsync_frac({TFRAC_W{1'b0}}),
      .acq_conf_freq({FREQ_W{1'b0}}),
      .acq_conf_metric({METRIC_W{1'b0}}),
      .ctx_snap_req(ctx_snap_req),
      .ctx_snap_ch(ctx_snap_ch),
      .ctx_snap_frame(ctx_snap_frame),
      .reg_snap_cfg(snap_cfg),
      .reg_snap_epoch({EPOCH_W{1'b0}}),
      .chz_frame_tick(any_tick),
      .chz_frame_newest(newest_q),
      .chz_frame_any(frame_any_q),
      .chz_swap_cnt({SWAPC_W{1'b0}}),
      .chz_swap_frame({FRAME_W{1'b0}}),
      .chz_swap_frame_valid(1'b0),
      .chz_ovr_cnt({OVRC_W{1'b0}}),
      .chz_ovr_frame({FRAME_W{1'b0}}),
      .chz_ovr_frame_valid(1'b0),
      .ctx_tok_valid(ctx_tok_valid),
      .ctx_tok(ctx_tok),
      .chz_tok_ready(any_tok_ready),
      .chz_lost_valid(any_lost_valid),
      .chz_lost_id(any_lost_id),
      .chz_lost_frame(any_lost_frame),
      .ctx_tag_rd_valid(ctx_tag_rd_valid),
      .ctx_tag_rd_frame(ctx_tag_rd_frame),
      .chz_tag_rvalid(tag_pipe_q[TAG_RD_LAT-1]),
      .chz_tag_ts({TS_W{1'b0}}),
      .chz_tag_swap_cnt({SWAPC_W{1'b0}}),
      .chz_tag_ovr_cnt({OVRC_W{1'b0}}),
      .pil_end_valid(any_end_valid),
      .pil_end_id(any_end_id),
      .pil_end_frame(any_end_frame),
      .pil_end_code(any_end_code),
      .reg_ch_disable(any_disable),
      .out_free_valid(out_free_valid),
      .out_free_id(out_free_id),
      .ctx_drop_evt(ctx_drop_evt),
      .ctx_ring_trunc_evt(ctx_ring_trunc_evt),
      .ctx_abort_evt(ctx_abort_evt),
      .ctx_active_cnt(ctx_active_cnt)
  );

  generate
    if (WITH_OUT) begin : g_out
      // Accepted tokens go straight to the record unit, DATA with an LLR
      reg [TOK_W-1:0] llr_tok;

      always @(*) begin
        llr_tok = ctx_tok;
        if (ctx_tok[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_DATA) begin
          llr_tok[TOK_ARG_LSB+ARG_LLR_LSB+:LLR_W] = 8'h5A;
          llr_tok[TOK_ARG_LSB+ARG_PRESENT_BIT] = any_present;
        end
      end

      wire [63:0] m_axis_tdata;
      wire [7:0] m_axis_tkeep;
      wire m_axis_tlast;
      wire m_axis_tvalid;
      wire out_rec_evt;

      plk_out #(
          .NUM_CH(NUM_CH),
          .NUM_CTX(NUM_CTX),
          .ACQ_N(ACQ_N),
          .CHIRP_N(CHIRP_N),
          .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
          .MAX_PAYLOAD(MAX_PAYLOAD)
      ) u_out (
          .clk(clk),
          .rst_n(rst_n),
          .llr_tok_valid(ctx_tok_valid && any_tok_ready),
          .llr_tok(llr_tok),
          .m_axis_tdata(m_axis_tdata),
          .m_axis_tkeep(m_axis_tkeep),
          .m_axis_tlast(m_axis_tlast),
          .m_axis_tvalid(m_axis_tvalid),
          .m_axis_tready(any_ready),
          .out_free_valid(out_free_valid),
          .out_free_id(out_free_id),
          .out_rec_evt(out_rec_evt)
      );
    end else begin : g_free
      // Free pulses for any id, which plk_ctx must ignore unless the id is closed
      assign out_free_valid = any_free_valid;
      assign out_free_id = any_free_id;
    end
  endgenerate

`ifdef FORMAL
  // Start every trace in reset
  reg formal_init = 1'b1;

  always @(posedge clk) formal_init <= 1'b0;

  always @(*) if (formal_init) assume (!rst_n);
`endif

endmodule
