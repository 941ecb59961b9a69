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
      // Tie the checker's record queue to plk_out, contexts open from START to CLOSE
      wire [NUM_CTX-1:0] inv_open;
      wire [NUM_CTX-1:0] inv_closed;
      genvar id;

      for (id = 0; id < NUM_CTX; id = id + 1) begin : g_owner
        assign inv_open[id]   = u_ctx.u_ctx_props.state_q[id] == 2'd1;
        assign inv_closed[id] = u_ctx.u_ctx_props.state_q[id] == 2'd2;
      end

      `include "plk_fv_out_inv.svh"
    end else begin : g_free
      // Free pulses for any id, which plk_ctx must ignore unless the id is closed
      assign out_free_valid = any_free_valid;
      assign out_free_id = any_free_id;
    end
  endgenerate

  // Tie the checker's id states to the free pool for induction
  localparam STATE_FREE = 2'd0;
  localparam STATE_RUN = 2'd1;
  localparam STATE_CLOSED = 2'd2;

  wire start_waiting = u_ctx.ctx_tok_full_q &&
      u_ctx.ctx_tok_q[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_START;
  wire [CTX_W-1:0] waiting_id = u_ctx.ctx_tok_q[TOK_ID_LSB+:CTX_W];
  wire [NUM_CTX-1:0] idle_unstarted;
  localparam NEAR_W = RING_AW + 2;
  wire [NEAR_W-1:0] ctx_end_of[0:NUM_CTX-1];

  genvar c;
  generate
    for (c = 0; c < NUM_CTX; c = c + 1) begin : g_inv
      wire [1:0] design_state = u_ctx.g_ctx[c].state_q;
      assign ctx_end_of[c] = u_ctx.g_ctx[c].end_q;
      wire [1:0] shadow_state = u_ctx.u_ctx_props.state_q[c];
      wire start_here = start_waiting && waiting_id == c;
      wire staged = u_ctx.ctx_stg_busy_q && u_ctx.ctx_stg_id_q == c;
      wire unused = ({1'b0, u_ctx.ctx_fresh_q} <= c);
      reg [2:0] pooled;
      integer k;

      always @(*) begin
        pooled = 3'd0;
        for (k = 0; k < NUM_CTX; k = k + 1) begin
          if (k < u_ctx.ctx_pool_cnt_q &&
              u_ctx.ctx_pool_q[(u_ctx.ctx_pool_rd_q + k) % NUM_CTX] == c) begin
            pooled = pooled + 1'b1;
          end
        end
      end

      assign idle_unstarted[c] = design_state == STATE_RUN && !u_ctx.g_ctx[c].busy_q &&
          shadow_state != STATE_RUN;

      a_inv_states :
      assert property (@(posedge clk) disable iff (!rst_n) design_state != 2'd3 && shadow_state != 2'd3);

      a_inv_closed :
      assert property (@(posedge clk) disable iff (!rst_n)
          (design_state == STATE_CLOSED) == (shadow_state == STATE_CLOSED));

      a_inv_running :
      assert property (@(posedge clk) disable iff (!rst_n)
          (design_state == STATE_RUN) == (shadow_state == STATE_RUN || start_here));

      a_inv_start_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          !start_here || shadow_state == STATE_FREE);

      a_inv_idle_started :
      assert property (@(posedge clk) disable iff (!rst_n) !idle_unstarted[c]);

      // A busy context has exactly one token on its way
      wire granted = u_ctx.ctx_gnt_q && u_ctx.ctx_gnt_id_q == c;
      wire issuing = u_ctx.ctx_iss_valid_q && u_ctx.ctx_iss_id_q == c;
      wire closing = u_ctx.u_row.ctx_cl_busy_q && u_ctx.u_row.ctx_cl_id_q == c;
      wire presented = u_ctx.ctx_tok_full_q && waiting_id == c && !start_waiting;
      wire on_way = granted || issuing || closing || presented;

      a_inv_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(design_state == STATE_RUN && u_ctx.g_ctx[c].busy_q) || start_here ||
          (on_way && shadow_state == STATE_RUN));

      a_inv_on_way :
      assert property (@(posedge clk) disable iff (!rst_n)
          !on_way || (design_state == STATE_RUN && shadow_state == STATE_RUN &&
          u_ctx.g_ctx[c].busy_q && !start_here));

      a_inv_one_token :
      assert property (@(posedge clk) disable iff (!rst_n)
          {2'd0, granted} + {2'd0, issuing} + {2'd0, closing} + {2'd0, presented} +
          {2'd0, start_here} <= 3'd1);

      a_inv_eligible :
      assert property (@(posedge clk) disable iff (!rst_n)
          !u_ctx.ctx_elig_q[c] || (design_state == STATE_RUN && shadow_state == STATE_RUN));

      a_inv_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          {2'd0, unused} + pooled + {2'd0, staged} + {2'd0, design_state != STATE_FREE} == 3'd1);

`ifdef PLK_FV_PROGRESS
      a_inv_first_free :
      assert property (@(posedge clk) disable iff (!rst_n) started_q || shadow_state == STATE_FREE);

`ifndef PLK_FV_START_ONLY
      // Tie the progress counters to the context's own timers and frames
      wire started = shadow_state == STATE_RUN;
      wire exempt = u_ctx.u_ctx_props.exempt_run_q[c];
      wire data_held = u_ctx.ctx_tok_full_q && waiting_id == c &&
          u_ctx.ctx_tok_q[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_DATA;
      wire [FRAME_W-1:0] shadow_next = u_ctx.u_ctx_props.next_q[c];
      wire [FRAME_W-1:0] shadow_end = u_ctx.u_ctx_props.end_q[c];

      a_inv_cool :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started || {1'b0, u_ctx.g_ctx[c].cool_q} + u_ctx.u_ctx_props.since_q[c] ==
          CTX_REVISIT - 1);

      wire [CHN_W-1:0] shadow_chan = u_ctx.u_ctx_props.chan_q[c];

      a_inv_chan :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started || (u_ctx.g_ctx[c].ch_q == shadow_chan &&
          {27'd0, u_ctx.g_ctx[c].ch_q} < NUM_CH));

      a_inv_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started || u_ctx.g_ctx[c].next_q == shadow_next + {31'd0, data_held});

      a_inv_issue_next :
      assert property (@(posedge clk) disable iff (!rst_n)
          !issuing || u_ctx.ctx_iss_next_q == u_ctx.g_ctx[c].next_q);

      a_inv_held_frame :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(started && data_held) || u_ctx.ctx_tok_q[TOK_FRAME_LSB+:FRAME_W] == shadow_next);

      a_inv_stop :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started || !u_ctx.u_ctx_props.stop_q[c] || u_ctx.g_ctx[c].stop_q);

      a_inv_end :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started || exempt || u_ctx.g_ctx[c].stop_q ||
          (u_ctx.g_ctx[c].end_valid_q == u_ctx.u_ctx_props.end_known_q[c] &&
          (!u_ctx.g_ctx[c].end_valid_q || u_ctx.g_ctx[c].end_q == shadow_end[NEAR_W-1:0])));

      // Count the grants that reports have cancelled since the START
      reg [1:0] report_cancels_q;
      wire report_cancel = u_ctx.ctx_cancel && u_ctx.ctx_iss_id_q == c && u_ctx.ctx_iss_hit;
      wire hit_held = u_ctx.ctx_iss_valid_q && u_ctx.ctx_iss_id_q == c && u_ctx.ctx_iss_hit_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) report_cancels_q <= 2'd0;
        else if (u_ctx.g_ctx[c].init) report_cancels_q <= 2'd0;
        else if (report_cancel && report_cancels_q != 2'd3) report_cancels_q <= report_cancels_q + 1'b1;
      end

      a_report_cancels :
      assert property (@(posedge clk) disable iff (!rst_n)
          design_state != STATE_RUN || {1'b0, report_cancels_q} + {1'b0, hit_held} <=
          {1'b0, u_ctx.g_ctx[c].end_valid_q} + {1'b0, u_ctx.g_ctx[c].lost_q});
`endif
`endif
    end
  endgenerate

  a_inv_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.ctx_pool_cnt_q <= NUM_CTX && u_ctx.ctx_fresh_q <= NUM_CTX &&
      u_ctx.ctx_pool_wr_q - u_ctx.ctx_pool_rd_q == u_ctx.ctx_pool_cnt_q[CTX_W-1:0]);

  a_inv_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.u_ctx_props.pend_q == {{ID_W{1'b0}}, u_ctx.ctx_stg_busy_q} +
      {{ID_W{1'b0}}, start_waiting} + {{ID_W{1'b0}}, u_ctx.ctx_drop_q});

  a_inv_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.u_ctx_props.full_conf_q == u_ctx.ctx_drop_q);

  a_inv_winner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_ctx.ctx_grp_any_q[0] || ({1'b0, u_ctx.ctx_grp_win_q[0]} < NUM_CTX &&
      u_ctx.u_ctx_props.state_q[u_ctx.ctx_grp_win_q[0][CTX_W-1:0]] == STATE_RUN));

`ifdef PLK_FV_ARBITER
  // Round-robin fairness of the token arbiter, for builds of one group of eight
  wire [2:0] rr_last = u_ctx.ctx_grp_last_q[0];
  wire [CTX_W-1:0] rr_gnt = u_ctx.ctx_gnt_id;
  wire [3*NUM_CTX-1:0] overtaken_flat;

  a_rr_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      {1'b0, rr_last} < NUM_CTX || rr_last == 3'd7);

  generate
    for (c = 0; c < NUM_CTX; c = c + 1) begin : g_fair
      // Count the other ids ahead of this one in the round-robin order
      reg [2:0] ahead;
      reg [2:0] overtaken_q;
      integer d;

      always @(*) begin
        ahead = 3'd0;
        for (d = 0; d < NUM_CTX; d = d + 1) begin
          if (d != c && 3'(d - rr_last - 1) < 3'(c - rr_last - 1)) ahead = ahead + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) overtaken_q <= 3'd0;
        else if (!u_ctx.ctx_elig_q[c] || (u_ctx.ctx_gnt_take && rr_gnt == c)) overtaken_q <= 3'd0;
        else if (u_ctx.ctx_gnt_take) overtaken_q <= overtaken_q + 1'b1;
      end

      assign overtaken_flat[3*c+:3] = overtaken_q;

      // Other contexts granted while this one stays eligible
      a_grant_fair :
      assert property (@(posedge clk) disable iff (!rst_n) {1'b0, overtaken_q} <= NUM_CTX - 1);

      // Each grant passes the ids before the winner, so the count and the ids still ahead fit
      a_grant_rank :
      assert property (@(posedge clk) disable iff (!rst_n)
          overtaken_q == 0 || ({1'b0, overtaken_q} + {1'b0, ahead} <= NUM_CTX - 1 && rr_last != c));
    end
  endgenerate
`endif

  a_inv_close_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.u_row.ctx_cl_busy_q == (u_ctx.u_row.ctx_cl_ready_q || u_ctx.u_row.ctx_cl_prep_q) &&
      !(u_ctx.u_row.ctx_cl_ready_q && u_ctx.u_row.ctx_cl_prep_q) &&
      (!u_ctx.u_row.ctx_cl_prep_q || u_ctx.u_row.ctx_cl_step_q <= 2'd2));

  a_inv_staging :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.ctx_stg_busy_q == (u_ctx.ctx_stg_step_q != 3'd0) && u_ctx.ctx_stg_step_q <= 3'd4 &&
      (!u_ctx.ctx_stg_ready_q || u_ctx.ctx_stg_step_q == 3'd4));

  a_inv_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_ctx.ctx_tok_full_q || u_ctx.ctx_tok_q[TOK_TYPE_LSB+:TOK_TYPE_W] != TOK_NONE);

`ifdef PLK_FV_PROGRESS
  a_inv_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.ctx_stg_ready_q == (u_ctx.ctx_stg_step_q == 3'd4));

`ifndef PLK_FV_START_ONLY
  // Tie the checker's waiting allocations to the staging register and the START on the port
  wire [1:0] pending_allocs = {1'b0, u_ctx.ctx_stg_busy_q} + {1'b0, start_waiting};
  wire [CHN_W-1:0] stage_ch = start_waiting ? u_ctx.u_ctx_props.alloc_ch1_q :
      u_ctx.u_ctx_props.alloc_ch0_q;
  wire stage_abort = start_waiting ? u_ctx.u_ctx_props.alloc_abort1_q :
      u_ctx.u_ctx_props.alloc_abort0_q;
  wire [FRAME_W-1:0] stage_abort_frame = start_waiting ? u_ctx.u_ctx_props.alloc_frame1_q :
      u_ctx.u_ctx_props.alloc_frame0_q;
  wire [FRAME_W-1:0] head_abort_frame = u_ctx.u_ctx_props.alloc_frame0_q;
  wire [NEAR_W-1:0] waiting_end = ctx_end_of[waiting_id];

  a_inv_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_ctx.u_ctx_props.alloc_cnt_q == pending_allocs);

  a_inv_alloc_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_ctx.ctx_stg_busy_q || (u_ctx.ctx_stg_ch_q == stage_ch &&
      u_ctx.ctx_stg_abort_q == stage_abort &&
      (!u_ctx.ctx_stg_abort_q || u_ctx.ctx_stg_abort_frame_q == stage_abort_frame[NEAR_W-1:0])));

  a_inv_alloc_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !start_waiting || u_ctx.u_ctx_props.early_q[waiting_id] ||
      (u_ctx.ctx_tok_q[TOK_CH_LSB+:CHN_W] == u_ctx.u_ctx_props.alloc_ch0_q &&
      u_ctx.ctx_end_valid_flat[waiting_id] == u_ctx.u_ctx_props.alloc_abort0_q &&
      (!u_ctx.u_ctx_props.alloc_abort0_q || waiting_end == head_abort_frame[NEAR_W-1:0])));
`endif

  a_inv_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q || (u_ctx.u_ctx_props.pend_q == 0 && !ctx_tok_valid && !u_ctx.ctx_stg_busy_q));

`ifdef FORMAL
  // Keep to the chain's own behaviour while progress is checked
  always @(*) if (rst_n) assume (!u_ctx.u_ctx_props.env_break);
`endif
`endif

`ifdef FORMAL
  // Start every trace in reset
  reg formal_init = 1'b1;

  always @(posedge clk) formal_init <= 1'b0;

  always @(*) if (formal_init) assume (!rst_n);
`endif

endmodule
