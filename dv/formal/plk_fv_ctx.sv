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
      .acq_conf_disabled(1'b0),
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
      .reg_ch_enable({NUM_CH{1'b1}}),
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

`ifdef PLK_FV_PROGRESS
`ifndef PLK_FV_START_ONLY
`ifndef PLK_FV_NO_BOUNDS
  // Token wait accounting for the progress proof. Each round of a wait counts once, as a load,
  // stall, decision or idle round, and the assertions below charge it to countable events.
  localparam COUNT_W = 10;

  wire ctx_ph0 = u_ctx.ctx_phase_q == 2'd0;
  wire load_any = u_ctx.ctx_start_load || u_ctx.ctx_close_load || u_ctx.ctx_data_load;
  wire port_stall = !load_any && !u_ctx.ctx_out_free;
  wire decided = !load_any && !port_stall && (u_ctx.ctx_close_begin || u_ctx.ctx_cancel);
  wire idle_round = !load_any && !port_stall && !decided;
  wire grant_pending = u_ctx.ctx_gnt_q || u_ctx.ctx_iss_valid_q;
  wire [TOK_TYPE_W-1:0] held_type = u_ctx.ctx_tok_q[TOK_TYPE_LSB+:TOK_TYPE_W];

  // Age of the token on the port, and whether chz_tok_ready broke its window since the load
  reg [2:0] port_age_q;
  reg port_break_q;

  always @(posedge clk) begin
    if (!rst_n || load_any) begin
      port_age_q   <= 3'd0;
      port_break_q <= 1'b0;
    end else begin
      if (u_ctx.ctx_tok_full_q && port_age_q != 3'd7) port_age_q <= port_age_q + 1'b1;
      if (u_ctx.u_ctx_props.ready_break) port_break_q <= 1'b1;
    end
  end

  a_port_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !u_ctx.ctx_tok_full_q || port_break_q || u_ctx.u_ctx_props.ready_break || port_age_q <= 3'd6);

  generate
    for (c = 0; c < NUM_CTX; c = c + 1) begin : g_wait
      wire own_accept = u_ctx.ctx_tok_acc && u_ctx.ctx_acc_id == c;
      wire waiting = u_ctx.u_ctx_props.wants[c] && !own_accept;
      wire busy = u_ctx.g_ctx[c].busy_q;
      wire idle = u_ctx.g_ctx[c].state_q == STATE_RUN && !busy && u_ctx.g_ctx[c].cool_q == 0;
      wire presented = u_ctx.ctx_tok_full_q && u_ctx.ctx_acc_id == c && held_type != TOK_START;
      wire in_builder = u_ctx.u_row.ctx_cl_busy_q && u_ctx.u_row.ctx_cl_id_q == c;
      wire other_builder = u_ctx.u_row.ctx_cl_busy_q && u_ctx.u_row.ctx_cl_id_q != c;
      wire other_close_held = u_ctx.ctx_tok_full_q && held_type == TOK_CLOSE &&
          u_ctx.ctx_acc_id != c;
      wire other_close_taken = other_close_held && u_ctx.ctx_tok_acc;
      wire ring_exit = idle && !u_ctx.ctx_elig[c] && u_ctx.g_ctx[c].gone_q &&
          !u_ctx.g_ctx[c].stop_q;
      wire [2:0] overtaken = g_fair[c].overtaken_q;
      reg [2:0] others_running;
      integer k;

      always @(*) begin
        others_running = 3'd0;
        for (k = 0; k < NUM_CTX; k = k + 1) begin
          if (k != c && u_ctx.ctx_state_flat[2*k+:2] == STATE_RUN) begin
            others_running = others_running + 1'b1;
          end
        end
      end

      // Counted from the start of the wait until the context's own token is on the port
      wire counting = waiting && !presented;
      wire round = counting && ctx_ph0;
      wire grant_other = u_ctx.ctx_gnt_take && u_ctx.ctx_gnt_id != c;
      wire grant_own = u_ctx.ctx_gnt_take && u_ctx.ctx_gnt_id == c;
      wire cancel_own = u_ctx.ctx_cancel && u_ctx.ctx_iss_id_q == c;

      reg last_load_q;
      reg idle_credit_q;
      reg pass_credit_q;
      reg builder_grant_q;
      reg own_grant_q;
      reg exit_before_q;
      reg [COUNT_W-1:0] loads_q;
      reg [COUNT_W-1:0] stalls_q;
      reg [COUNT_W-1:0] decisions_q;
      reg [COUNT_W-1:0] idle_early_q;
      reg [COUNT_W-1:0] idle_late_q;
      reg [COUNT_W-1:0] starts_q;
      reg [COUNT_W-1:0] closes_q;
      reg [COUNT_W-1:0] closes_taken_q;
      reg [COUNT_W-1:0] data_loads_q;
      reg [COUNT_W-1:0] begins_q;
      reg [COUNT_W-1:0] cancels_q;
      reg [COUNT_W-1:0] own_cancels_q;
      reg [COUNT_W-1:0] exits_q;
      reg [COUNT_W-1:0] own_grants_q;
      reg [COUNT_W-1:0] marked_passes_q;
      reg [COUNT_W-1:0] unmarked_passes_q;
      reg [COUNT_W-1:0] runs_q;

      wire [COUNT_W+1:0] rounds = 12'(loads_q) + 12'(stalls_q) + 12'(decisions_q) +
          12'(idle_early_q) + 12'(idle_late_q);
      wire decision_counted = counting && !builder_grant_q && u_ctx.ctx_decide;

      always @(posedge clk) begin
        if (!rst_n || !waiting) begin
          last_load_q <= 1'b1;
          idle_credit_q <= 1'b0;
          pass_credit_q <= 1'b1;
          builder_grant_q <= 1'b0;
          own_grant_q <= 1'b0;
          exit_before_q <= 1'b0;
          loads_q <= 0;
          stalls_q <= 0;
          decisions_q <= 0;
          idle_early_q <= 0;
          idle_late_q <= 0;
          starts_q <= 0;
          closes_q <= 0;
          closes_taken_q <= 0;
          data_loads_q <= 0;
          begins_q <= 0;
          cancels_q <= 0;
          own_cancels_q <= 0;
          exits_q <= 0;
          own_grants_q <= 0;
          marked_passes_q <= 0;
          unmarked_passes_q <= 0;
          runs_q <= 0;
        end else begin
          // Classify the round
          if (round) begin
            last_load_q <= load_any;
            if (load_any) loads_q <= loads_q + 1'b1;
            if (port_stall) stalls_q <= stalls_q + 1'b1;
            if (decided) decisions_q <= decisions_q + 1'b1;
            if (idle_round && rounds < 12'd2) idle_early_q <= idle_early_q + 1'b1;
            if (idle_round && rounds >= 12'd2) idle_late_q <= idle_late_q + 1'b1;
            idle_credit_q <= cancel_own || ring_exit;
            if (u_ctx.ctx_start_load) starts_q <= starts_q + 1'b1;
            if (u_ctx.ctx_close_load && u_ctx.u_row.ctx_cl_id_q != c) begin
              closes_q <= closes_q + 1'b1;
            end
          end

          // Count decisions on grants made outside the context's CLOSE builder phase
          if (decision_counted) begin
            if (u_ctx.ctx_data_load && u_ctx.ctx_iss_id_q != c) begin
              data_loads_q <= data_loads_q + 1'b1;
            end
            if (u_ctx.ctx_close_begin) begins_q <= begins_q + 1'b1;
            if (u_ctx.ctx_cancel) cancels_q <= cancels_q + 1'b1;
          end
          if (counting && u_ctx.ctx_gnt_take) builder_grant_q <= busy;
          else if (u_ctx.ctx_data_load || u_ctx.ctx_close_begin || u_ctx.ctx_cancel) begin
            builder_grant_q <= 1'b0;
          end

          // Count cancels, ring exits and accepted CLOSEs of other contexts
          if (counting && cancel_own) own_cancels_q <= own_cancels_q + 1'b1;
          if (counting && ring_exit) exits_q <= exits_q + 1'b1;
          exit_before_q <= counting && ring_exit;
          if (counting && other_close_taken) closes_taken_q <= closes_taken_q + 1'b1;

          // Count grants to this context and to others, with the context marked or not
          if (counting && grant_own) own_grants_q <= own_grants_q + 1'b1;
          if (counting && grant_own) own_grant_q <= 1'b1;
          else if (cancel_own) own_grant_q <= 1'b0;
          if (counting && grant_other && u_ctx.ctx_elig_q[c]) begin
            marked_passes_q <= marked_passes_q + 1'b1;
          end
          if (counting && grant_other && !u_ctx.ctx_elig_q[c] && !busy) begin
            unmarked_passes_q <= unmarked_passes_q + 1'b1;
          end
          if (counting && overtaken != 0 && (!u_ctx.ctx_elig_q[c] || grant_own)) begin
            runs_q <= runs_q + 1'b1;
          end
          if (counting && ring_exit) pass_credit_q <= 1'b1;
          else if (u_ctx.ctx_elig_q[c] || (counting && grant_other && !busy)) pass_credit_q <= 1'b0;
        end
      end

      wire [13:0] token_wait = 14'(u_ctx.u_ctx_props.token_wait_q[c]);

      // A token on its way has its revisit time behind it
      a_wait_cool :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_ctx.g_ctx[c].state_q != STATE_RUN || !busy || u_ctx.g_ctx[c].cool_q == 0);

      // Keep every count far from its width, so that no sum below wraps
      a_wait_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          loads_q < 256 && stalls_q < 256 && decisions_q < 256 && idle_early_q < 256 &&
          idle_late_q < 256 && starts_q < 256 && closes_q < 256 && closes_taken_q < 256 &&
          data_loads_q < 256 && begins_q < 256 && cancels_q < 256 && own_cancels_q < 256 &&
          exits_q < 256 && own_grants_q < 256 && marked_passes_q < 256 &&
          unmarked_passes_q < 256 && runs_q < 256);

      // Rounds and the time of the wait
      a_wait_time :
      assert property (@(posedge clk) disable iff (!rst_n) !waiting ||
          token_wait <= {rounds, 2'd0} + 14'd3 + (presented ? 14'(port_age_q) : 14'd0));

      a_wait_rounds :
      assert property (@(posedge clk) disable iff (!rst_n)
          rounds <= 12'(u_ctx.u_ctx_props.ROUND_MAX));

      // Stalls follow loads
      a_wait_stall :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(stalls_q) + 12'(last_load_q) <= 12'(loads_q) + 12'd1);

      a_wait_stall_after_load :
      assert property (@(posedge clk) disable iff (!rst_n) !(round && port_stall) || last_load_q);

      // Idle rounds follow the start of the wait, a cancel or a ring exit
      a_wait_idle :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          (idle_early_q <= 2 &&
          12'(idle_late_q) + 12'(idle_credit_q) <= 12'(own_cancels_q) + 12'(exits_q)));

      a_wait_idle_after_loss :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(round && idle_round && rounds >= 12'd2) || idle_credit_q);

      a_wait_idle_round :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(round && idle_round) || (!u_ctx.ctx_iss_valid_q && !u_ctx.ctx_stg_ready_q &&
          !u_ctx.u_row.ctx_cl_busy_q));

      // Reports and the ring exit that end a competition
      a_wait_exit :
      assert property (@(posedge clk) disable iff (!rst_n) !waiting ||
          (exits_q <= 1 && (exits_q == 0 || u_ctx.g_ctx[c].stop_q)));

      a_wait_cancel :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(own_cancels_q) <= 12'(g_inv[c].report_cancels_q));

      a_wait_own :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          (12'(own_grants_q) <= 12'(own_cancels_q) + 12'(own_grant_q) && (!own_grant_q || busy)));

      // Grants to other contexts, bounded per competition by the round robin
      a_wait_runs :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(runs_q) <= 12'(own_grants_q) + 12'(exits_q));

      a_wait_run_end :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(counting && overtaken != 0 && !u_ctx.ctx_elig_q[c] && !grant_own) || exit_before_q);

      a_wait_marked :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(marked_passes_q) <= 12'(runs_q) * 12'd3 + 12'(overtaken));

      a_wait_unmarked :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(unmarked_passes_q) + 12'(pass_credit_q) <= 12'(exits_q) + 12'd1);

      a_wait_pass_unmarked :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(counting && grant_other && !u_ctx.ctx_elig_q[c] && !busy) || pass_credit_q);

      // Decisions, of which a grant made while the context's CLOSE is built makes none
      a_wait_builder :
      assert property (@(posedge clk) disable iff (!rst_n)
          !counting || !builder_grant_q || (grant_pending && in_builder));

      a_wait_decide :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(data_loads_q) + 12'(begins_q) + 12'(cancels_q) +
          12'(grant_pending && !builder_grant_q) <=
          12'(own_grants_q) + 12'(marked_passes_q) + 12'(unmarked_passes_q) + 12'd1);

      a_wait_decide_round :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(decisions_q) <= 12'(begins_q) + 12'(cancels_q));

      a_wait_decide_free :
      assert property (@(posedge clk) disable iff (!rst_n) !(round && decided) || !builder_grant_q);

      // Loads, of which STARTs need ids that CLOSEs have returned
      a_wait_loads :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          12'(loads_q) == 12'(starts_q) + 12'(closes_q) + 12'(data_loads_q));

      a_wait_closes :
      assert property (@(posedge clk) disable iff (!rst_n) !counting ||
          (12'(closes_q) + 12'(other_builder) <= 12'(begins_q) + 12'd1 &&
          12'(closes_taken_q) + 12'(other_close_held) <= 12'(closes_q) + 12'd1 &&
          12'(starts_q) <= 12'(others_running) + 12'(closes_taken_q)));
    end
  endgenerate
`endif
`endif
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
