// Burst context manager and token scheduler

module plk_ctx (
    clk,
    rst_n,
    acq_conf_valid,
    ctx_conf_ready,
    acq_conf_ch,
    acq_conf_tsync_frame,
    acq_conf_tsync_frac,
    acq_conf_freq,
    acq_conf_metric,
    acq_conf_disabled,
    ctx_snap_req,
    ctx_snap_ch,
    ctx_snap_frame,
    reg_snap_cfg,
    reg_snap_epoch,
    chz_frame_tick,
    chz_frame_newest,
    chz_frame_any,
    chz_swap_cnt,
    chz_swap_frame,
    chz_swap_frame_valid,
    chz_ovr_cnt,
    chz_ovr_frame,
    chz_ovr_frame_valid,
    ctx_tok_valid,
    ctx_tok,
    chz_tok_ready,
    chz_lost_valid,
    chz_lost_id,
    chz_lost_frame,
    ctx_tag_rd_valid,
    ctx_tag_rd_frame,
    chz_tag_rvalid,
    chz_tag_ts,
    chz_tag_swap_cnt,
    chz_tag_ovr_cnt,
    pil_end_valid,
    pil_end_id,
    pil_end_frame,
    pil_end_code,
    reg_ch_enable,
    reg_ch_disable,
    out_free_valid,
    out_free_id,
    ctx_drop_evt,
    ctx_ring_trunc_evt,
    ctx_abort_evt,
    ctx_active_cnt
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  /* verilator lint_off UNUSEDPARAM */
  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_GROUPS = (NUM_CTX + 7) / 8;
  localparam PAD_CTX = 8 * NUM_GROUPS;
  localparam COOL_W = $clog2(CTX_REVISIT);
  localparam STATE_FREE = 2'd0;
  localparam STATE_RUN = 2'd1;
  localparam STATE_CLOSED = 2'd2;

  // A running context's next frame and end frame stay within twice the ring
  // depth of the newest frame, so the per-context compares and the end frame
  // use only the low bits of each frame index.
  localparam NEAR_W = RING_AW + 2;
  localparam [31:0] RING_KEEP_FULL = RING_DEPTH - 2;
  localparam [NEAR_W-1:0] RING_KEEP = RING_KEEP_FULL[NEAR_W-1:0];
  localparam NUM_CH_PAD = 1 << CHN_W;

  input clk;
  input rst_n;

  input acq_conf_valid;
  output ctx_conf_ready;
  input [CHN_W-1:0] acq_conf_ch;
  input [FRAME_W-1:0] acq_conf_tsync_frame;
  input [TFRAC_W-1:0] acq_conf_tsync_frac;
  input [FREQ_W-1:0] acq_conf_freq;
  input [METRIC_W-1:0] acq_conf_metric;
  input acq_conf_disabled;

  output ctx_snap_req;
  output [CHN_W-1:0] ctx_snap_ch;
  output [FRAME_W-1:0] ctx_snap_frame;
  input [CFG_W-1:0] reg_snap_cfg;
  input [EPOCH_W-1:0] reg_snap_epoch;

  /* verilator lint_off UNUSEDSIGNAL */
  // Ring membership is taken from chz_frame_newest in every cycle
  input chz_frame_tick;
  /* verilator lint_on UNUSEDSIGNAL */
  input [FRAME_W-1:0] chz_frame_newest;
  input chz_frame_any;
  input [SWAPC_W-1:0] chz_swap_cnt;
  input [FRAME_W-1:0] chz_swap_frame;
  input chz_swap_frame_valid;
  input [OVRC_W-1:0] chz_ovr_cnt;
  input [FRAME_W-1:0] chz_ovr_frame;
  input chz_ovr_frame_valid;

  output ctx_tok_valid;
  output [TOK_W-1:0] ctx_tok;
  input chz_tok_ready;
  input chz_lost_valid;
  input [ID_W-1:0] chz_lost_id;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the low frame bits of a loss or end report are kept
  input [FRAME_W-1:0] chz_lost_frame;
  /* verilator lint_on UNUSEDSIGNAL */

  output ctx_tag_rd_valid;
  output [FRAME_W-1:0] ctx_tag_rd_frame;
  input chz_tag_rvalid;
  input [TS_W-1:0] chz_tag_ts;
  input [SWAPC_W-1:0] chz_tag_swap_cnt;
  input [OVRC_W-1:0] chz_tag_ovr_cnt;

  input pil_end_valid;
  input [ID_W-1:0] pil_end_id;
  /* verilator lint_off UNUSEDSIGNAL */
  input [FRAME_W-1:0] pil_end_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  input [END_CODE_W-1:0] pil_end_code;

  input [NUM_CH-1:0] reg_ch_enable;
  input [NUM_CH-1:0] reg_ch_disable;

  input out_free_valid;
  input [ID_W-1:0] out_free_id;

  output ctx_drop_evt;
  output ctx_ring_trunc_evt;
  output ctx_abort_evt;
  output [ID_W:0] ctx_active_cnt;

  genvar c;
  integer i;

  // Round phase, one token load per round in phase 0
  reg [1:0] ctx_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_phase_q <= 2'd0;
    else ctx_phase_q <= ctx_phase_q + 1'b1;
  end

  wire ctx_ph0 = (ctx_phase_q == 2'd0);
  wire ctx_ph2 = (ctx_phase_q == 2'd2);

  // Disable and enable masks padded to the channel field
  wire [(1<<CHN_W)-1:0] ctx_dis_mask = {{((1 << CHN_W) - NUM_CH) {1'b0}}, reg_ch_disable};
  wire [(1<<CHN_W)-1:0] ctx_en_mask = {{((1 << CHN_W) - NUM_CH) {1'b1}}, reg_ch_enable};

  // Wrap-safe frame compares
  function automatic after_frame;
    input [FRAME_W-1:0] a;
    input [FRAME_W-1:0] b;
    reg [FRAME_W-1:0] diff;
    begin
      diff = a - b;
      after_frame = !diff[FRAME_W-1] && (diff != 0);
    end
  endfunction


  // Round-robin pick among eight, starting after the last winner
  function automatic [3:0] pick8;
    input [7:0] req;
    input [2:0] last;
    reg [15:0] twice;
    reg [2:0] offset;
    reg found;
    integer k;
    begin
      twice  = {req, req} >> ({1'b0, last} + 4'd1);
      offset = 3'd0;
      found  = 1'b0;
      for (k = 7; k >= 0; k = k - 1) begin
        if (twice[k]) begin
          offset = k[2:0];
          found  = 1'b1;
        end
      end
      pick8 = {found, last + 3'd1 + offset};
    end
  endfunction

  // Free pool

  reg [CTX_W:0] ctx_fresh_q;
  reg [CTX_W-1:0] ctx_pool_q[0:NUM_CTX-1];
  reg [CTX_W-1:0] ctx_pool_wr_q;
  reg [CTX_W-1:0] ctx_pool_rd_q;
  reg [CTX_W:0] ctx_pool_cnt_q;

  wire ctx_fresh_left = (ctx_fresh_q != NUM_CTX[CTX_W:0]);
  wire ctx_id_avail = ctx_fresh_left | (ctx_pool_cnt_q != 0);
  wire [CTX_W-1:0] ctx_pool_head = ctx_fresh_left ? ctx_fresh_q[CTX_W-1:0] :
      ctx_pool_q[ctx_pool_rd_q];

  wire ctx_conf_acc = acq_conf_valid & ctx_conf_ready;
  wire ctx_alloc = ctx_conf_acc & ctx_id_avail;
  wire ctx_free_ok;
  wire [CTX_W-1:0] ctx_free_idx = out_free_id[CTX_W-1:0];

  always @(posedge clk) begin
    if (ctx_free_ok) ctx_pool_q[ctx_pool_wr_q] <= ctx_free_idx;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_fresh_q <= {(CTX_W + 1) {1'b0}};
      ctx_pool_wr_q <= {CTX_W{1'b0}};
      ctx_pool_rd_q <= {CTX_W{1'b0}};
      ctx_pool_cnt_q <= {(CTX_W + 1) {1'b0}};
    end else begin
      if (ctx_alloc && ctx_fresh_left) ctx_fresh_q <= ctx_fresh_q + 1'b1;
      if (ctx_free_ok) ctx_pool_wr_q <= ctx_pool_wr_q + 1'b1;
      if (ctx_alloc && !ctx_fresh_left) ctx_pool_rd_q <= ctx_pool_rd_q + 1'b1;
      ctx_pool_cnt_q <= ctx_pool_cnt_q + {{CTX_W{1'b0}}, ctx_free_ok} -
          {{CTX_W{1'b0}}, ctx_alloc & !ctx_fresh_left};
    end
  end

  // Allocated count
  reg [ID_W:0] ctx_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_active_q <= {(ID_W + 1) {1'b0}};
    else ctx_active_q <= ctx_active_q + {{ID_W{1'b0}}, ctx_alloc} - {{ID_W{1'b0}}, ctx_free_ok};
  end

  assign ctx_active_cnt = ctx_active_q;

  // Allocation and START staging

  reg ctx_stg_busy_q;
  reg [2:0] ctx_stg_step_q;
  reg ctx_stg_ready_q;
  reg [CTX_W-1:0] ctx_stg_id_q;
  reg [CHN_W-1:0] ctx_stg_ch_q;
  reg [FRAME_W-1:0] ctx_stg_tsync_q;
  reg [TFRAC_W-1:0] ctx_stg_tfrac_q;
  reg [FREQ_W-1:0] ctx_stg_freq_q;
  reg [METRIC_W-1:0] ctx_stg_metric_q;
  reg [FRAME_W-1:0] ctx_stg_pre_q;
  reg [FRAME_W-1:0] ctx_stg_first_q;
  reg [CFG_W-1:0] ctx_stg_cfg_q;
  reg [EPOCH_W-1:0] ctx_stg_epoch_q;
  reg ctx_stg_abort_q;
  reg [NEAR_W-1:0] ctx_stg_abort_frame_q;
  reg [FRAME_W-1:0] ctx_stg_newest_q;
  reg [FRAME_W-1:0] ctx_stg_swap_frame_q;
  reg [SWAPC_W-1:0] ctx_stg_swap_cnt_q;
  reg [FRAME_W-1:0] ctx_stg_ovr_frame_q;
  reg [OVRC_W-1:0] ctx_stg_ovr_cnt_q;
  reg ctx_stg_swap_hit_q;
  reg ctx_stg_ovr_hit_q;
  reg ctx_stg_ahead_q;
  reg ctx_drop_q;

  wire ctx_start_load;
  wire ctx_stg_dis = ctx_dis_mask[ctx_stg_ch_q];

  // Disable frame of every channel, the newest frame when its disable pulse arrives
  wire [NEAR_W*NUM_CH_PAD-1:0] ctx_dis_frame_flat;

  generate
    for (c = 0; c < NUM_CH_PAD; c = c + 1) begin : g_dis_frame
      if (c < NUM_CH) begin : g_live
        reg [NEAR_W-1:0] frame_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) frame_q <= {NEAR_W{1'b0}};
          else if (reg_ch_disable[c]) frame_q <= chz_frame_newest[NEAR_W-1:0];
        end

        assign ctx_dis_frame_flat[NEAR_W*c+:NEAR_W] = frame_q;
      end else begin : g_idle
        assign ctx_dis_frame_flat[NEAR_W*c+:NEAR_W] = {NEAR_W{1'b0}};
      end
    end
  endgenerate

  // A confirmation that acquisition passed on because of a disable, or that arrives while its
  // channel is disabled, ends as aborted at the channel's disable frame. A pulse in the
  // acceptance cycle has not reached the stamp yet, so the newest frame is taken directly.
  wire ctx_conf_off = acq_conf_disabled | ~ctx_en_mask[acq_conf_ch];
  wire ctx_conf_dis = ctx_dis_mask[acq_conf_ch];
  wire [NEAR_W-1:0] ctx_conf_end = ctx_conf_dis ? chz_frame_newest[NEAR_W-1:0] :
      ctx_dis_frame_flat[NEAR_W*acq_conf_ch+:NEAR_W];

  // Hold the confirmation port closed until the first cycle out of reset
  reg ctx_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_live_q <= 1'b0;
    else ctx_live_q <= 1'b1;
  end

  assign ctx_conf_ready = ctx_live_q && !ctx_stg_busy_q;

  // Earliest recent swap and overrun after the preamble start
  wire [FRAME_W-1:0] ctx_swap_hist_frame;
  wire ctx_swap_hist_hit;
  wire [FRAME_W-1:0] ctx_ovr_hist_frame;
  wire ctx_ovr_hist_hit;

  plk_ctx_hist #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_swap_hist (
      .clk(clk),
      .rst_n(rst_n),
      .chz_event_frame(chz_swap_frame),
      .chz_event_valid(chz_swap_frame_valid),
      .chz_frame_newest(chz_frame_newest),
      .ctx_pre_frame(ctx_stg_pre_q),
      .ctx_hist_frame(ctx_swap_hist_frame),
      .ctx_hist_hit(ctx_swap_hist_hit)
  );

  plk_ctx_hist #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_ovr_hist (
      .clk(clk),
      .rst_n(rst_n),
      .chz_event_frame(chz_ovr_frame),
      .chz_event_valid(chz_ovr_frame_valid),
      .chz_frame_newest(chz_frame_newest),
      .ctx_pre_frame(ctx_stg_pre_q),
      .ctx_hist_frame(ctx_ovr_hist_frame),
      .ctx_hist_hit(ctx_ovr_hist_hit)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_stg_busy_q <= 1'b0;
      ctx_stg_step_q <= 3'd0;
      ctx_stg_ready_q <= 1'b0;
      ctx_stg_abort_q <= 1'b0;
      ctx_drop_q <= 1'b0;
    end else begin
      ctx_drop_q <= ctx_conf_acc & !ctx_id_avail;
      if (ctx_alloc) begin
        ctx_stg_busy_q  <= 1'b1;
        ctx_stg_step_q  <= 3'd1;
        ctx_stg_abort_q <= ctx_conf_dis | ctx_conf_off;
      end else begin
        if (ctx_stg_busy_q && ctx_stg_dis) ctx_stg_abort_q <= 1'b1;
        if (ctx_stg_step_q != 3'd0 && ctx_stg_step_q != 3'd4) begin
          ctx_stg_step_q <= ctx_stg_step_q + 1'b1;
        end
        if (ctx_stg_step_q == 3'd3) ctx_stg_ready_q <= 1'b1;
        if (ctx_start_load) begin
          ctx_stg_busy_q  <= 1'b0;
          ctx_stg_ready_q <= 1'b0;
          ctx_stg_step_q  <= 3'd0;
        end
      end
    end
  end

  // Capture the confirmation
  always @(posedge clk) begin
    if (ctx_alloc) begin
      ctx_stg_id_q <= ctx_pool_head;
      ctx_stg_ch_q <= acq_conf_ch;
      ctx_stg_tsync_q <= acq_conf_tsync_frame;
      ctx_stg_tfrac_q <= acq_conf_tsync_frac;
      ctx_stg_freq_q <= acq_conf_freq;
      ctx_stg_metric_q <= acq_conf_metric;
      ctx_stg_pre_q <= acq_conf_tsync_frame - PREAMBLE_FRAMES[FRAME_W-1:0];
      ctx_stg_abort_frame_q <= ctx_conf_end;
    end else if (ctx_stg_busy_q && !ctx_stg_abort_q && ctx_stg_dis) begin
      ctx_stg_abort_frame_q <= chz_frame_newest[NEAR_W-1:0];
    end

    // Note the frame status while the snapshot is looked up
    if (ctx_stg_step_q == 3'd1) begin
      ctx_stg_newest_q <= chz_frame_newest;
      ctx_stg_swap_frame_q <= ctx_swap_hist_frame;
      ctx_stg_swap_hit_q <= ctx_swap_hist_hit;
      ctx_stg_swap_cnt_q <= chz_swap_cnt;
      ctx_stg_ovr_frame_q <= ctx_ovr_hist_frame;
      ctx_stg_ovr_hit_q <= ctx_ovr_hist_hit;
      ctx_stg_ovr_cnt_q <= chz_ovr_cnt;
    end

    // Take the snapshot and derive the first data frame
    if (ctx_stg_step_q == 3'd2) begin
      ctx_stg_cfg_q <= reg_snap_cfg;
      ctx_stg_epoch_q <= reg_snap_epoch;
      ctx_stg_first_q <= ctx_stg_tsync_q -
          ({{(FRAME_W - 6) {1'b0}}, 6'd32} << reg_snap_cfg[CFG_RATE_LSB+:CFG_RATE_W]);
    end

    if (ctx_stg_step_q == 3'd3) begin
      ctx_stg_ahead_q <= after_frame(ctx_stg_first_q, ctx_stg_newest_q);
    end
  end

  assign ctx_snap_req = (ctx_stg_step_q == 3'd1);
  assign ctx_snap_ch = ctx_stg_ch_q;
  assign ctx_snap_frame = ctx_stg_pre_q;
  assign ctx_drop_evt = ctx_drop_q;

  // Abort state the new context starts with
  wire ctx_init_abort = ctx_stg_abort_q | ctx_stg_dis;
  wire [NEAR_W-1:0] ctx_init_end = ctx_stg_abort_q ? ctx_stg_abort_frame_q :
      chz_frame_newest[NEAR_W-1:0];

  // Per-context state

  wire [2*NUM_CTX-1:0] ctx_state_flat;
  wire [CHN_W*NUM_CTX-1:0] ctx_ch_flat;
  wire [FRAME_W*NUM_CTX-1:0] ctx_next_flat;
  wire [NEAR_W*NUM_CTX-1:0] ctx_ahead_flat;
  wire [NUM_CTX-1:0] ctx_end_valid_flat;
  wire [NUM_CTX-1:0] ctx_stop_flat;
  wire [NUM_CTX-1:0] ctx_lost_flat;
  wire [2*NUM_CTX-1:0] ctx_reason_flat;
  wire [2*NUM_CTX-1:0] ctx_cause_flat;
  wire [NUM_CTX-1:0] ctx_elig;

  // Token acceptance and load events shared by every context
  wire ctx_tok_acc;
  reg [TOK_W-1:0] ctx_tok_q;
  wire [CTX_W-1:0] ctx_acc_id = ctx_tok_q[TOK_ID_LSB+:CTX_W];
  wire ctx_acc_close = (ctx_tok_q[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_CLOSE);
  wire ctx_data_load;
  wire ctx_cancel;
  wire ctx_gnt_take;
  wire [CTX_W-1:0] ctx_gnt_id;
  reg [CTX_W-1:0] ctx_iss_id_q;
  reg [FRAME_W-1:0] ctx_iss_next_q;
  wire ctx_close_begin;
  wire ctx_close_load;
  wire ctx_cl_busy;
  wire ctx_cl_ready;

  generate
    for (c = 0; c < NUM_CTX; c = c + 1) begin : g_ctx
      reg [1:0] state_q;
      reg [CHN_W-1:0] ch_q;
      reg [FRAME_W-1:0] next_q;
      reg [NEAR_W-1:0] end_q;
      reg end_valid_q;
      reg [1:0] reason_q;
      reg [1:0] cause_q;
      reg stop_q;
      reg lost_q;
      reg busy_q;
      reg [COOL_W-1:0] cool_q;
      reg ring_ok_q;
      reg gone_q;
      reg le_end_q;

      wire [NEAR_W-1:0] lag = chz_frame_newest[NEAR_W-1:0] - next_q[NEAR_W-1:0];
      wire [NEAR_W-1:0] ahead_end = end_q - next_q[NEAR_W-1:0];
      wire init = ctx_start_load && (ctx_stg_id_q == c);
      wire running = (state_q == STATE_RUN);
      wire idle = running && !busy_q && (cool_q == 0);
      wire ev_pil = pil_end_valid && (pil_end_id == c);
      wire ev_lost = chz_lost_valid && (chz_lost_id == c);
      // Look for a lost next frame only when idle, so that a loss report from
      // plk_chz for the previous token always arrives first.
      wire ev_gone = idle && gone_q && !stop_q;
      wire ev_dis = ctx_dis_mask[ch_q];
      wire acc = ctx_tok_acc && (ctx_acc_id == c);

      // Ring position and end compares, registered
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_ok_q <= 1'b0;
          gone_q <= 1'b0;
          le_end_q <= 1'b0;
        end else begin
          ring_ok_q <= chz_frame_any && !lag[NEAR_W-1] && (lag <= RING_KEEP);
          gone_q <= chz_frame_any && !lag[NEAR_W-1] && (lag > RING_KEEP);
          le_end_q <= !end_valid_q || !ahead_end[NEAR_W-1];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= STATE_FREE;
          end_valid_q <= 1'b0;
          stop_q <= 1'b0;
          lost_q <= 1'b0;
          busy_q <= 1'b0;
          cool_q <= {COOL_W{1'b0}};
        end else if (init) begin
          state_q <= STATE_RUN;
          end_valid_q <= ctx_init_abort;
          stop_q <= 1'b0;
          lost_q <= 1'b0;
          busy_q <= 1'b1;
          cool_q <= {COOL_W{1'b0}};
        end else begin
          if (cool_q != 0) cool_q <= cool_q - 1'b1;

          // Grant, cancel and acceptance
          if (ctx_gnt_take && (ctx_gnt_id == c)) busy_q <= 1'b1;
          if (ctx_cancel && (ctx_iss_id_q == c)) busy_q <= 1'b0;
          if (acc) begin
            busy_q <= 1'b0;
            cool_q <= CTX_REVISIT[COOL_W-1:0] - 1'b1;
            if (ctx_acc_close) state_q <= STATE_CLOSED;
          end
          if (ctx_free_ok && (ctx_free_idx == c)) state_q <= STATE_FREE;

          // End reasons, the first one wins
          if (running && !end_valid_q && (ev_pil || ev_lost || ev_gone || ev_dis)) begin
            end_valid_q <= 1'b1;
          end
          if (running && (ev_lost || ev_gone)) stop_q <= 1'b1;
          if (running && ev_lost) lost_q <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (init) begin
          ch_q <= ctx_stg_ch_q;
          next_q <= ctx_stg_first_q;
          end_q <= ctx_init_end;
          reason_q <= REASON_ABORTED;
          cause_q <= CAUSE_NONE;
        end else begin
          if (ctx_data_load && (ctx_iss_id_q == c)) next_q <= ctx_iss_next_q + 1'b1;
          if (running && !end_valid_q) begin
            if (ev_pil) begin
              end_q <= pil_end_frame[NEAR_W-1:0];
              reason_q <= (pil_end_code == END_COMPLETE) ? REASON_COMPLETE : REASON_TRUNCATED;
              cause_q <= (pil_end_code == END_TRUNC_LOCK) ? CAUSE_LOCK : CAUSE_SYNC;
            end else if (ev_lost) begin
              end_q <= chz_lost_frame[NEAR_W-1:0];
              reason_q <= REASON_TRUNCATED;
              cause_q <= CAUSE_RING;
            end else if (ev_gone) begin
              end_q <= next_q[NEAR_W-1:0];
              reason_q <= REASON_TRUNCATED;
              cause_q <= CAUSE_RING;
            end else if (ev_dis) begin
              end_q <= chz_frame_newest[NEAR_W-1:0];
              reason_q <= REASON_ABORTED;
              cause_q <= CAUSE_NONE;
            end
          end
        end
      end

      // Keep a closing context's request while the CLOSE builder is busy, so
      // that no grant passes it. Its grant then waits in the issue stage.
      assign ctx_elig[c] = idle && (stop_q || !le_end_q || ring_ok_q);

      assign ctx_state_flat[2*c+:2] = state_q;
      assign ctx_ch_flat[CHN_W*c+:CHN_W] = ch_q;
      assign ctx_next_flat[FRAME_W*c+:FRAME_W] = next_q;
      assign ctx_ahead_flat[NEAR_W*c+:NEAR_W] = ahead_end;
      assign ctx_end_valid_flat[c] = end_valid_q;
      assign ctx_stop_flat[c] = stop_q;
      assign ctx_lost_flat[c] = lost_q;
      assign ctx_reason_flat[2*c+:2] = reason_q;
      assign ctx_cause_flat[2*c+:2] = cause_q;
    end
  endgenerate

  assign ctx_free_ok = out_free_valid && ({{(32 - ID_W) {1'b0}}, out_free_id} < NUM_CTX) &&
      (ctx_state_flat[2*ctx_free_idx+:2] == STATE_CLOSED);

  // Arbiter, groups of eight then the groups

  reg [PAD_CTX-1:0] ctx_elig_q;
  reg [2:0] ctx_grp_last_q[0:7];
  reg [2:0] ctx_grp_win_q[0:7];
  reg [7:0] ctx_grp_any_q;
  reg [2:0] ctx_top_last_q;
  reg ctx_iss_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_elig_q <= {PAD_CTX{1'b0}};
    else ctx_elig_q <= {{(PAD_CTX - NUM_CTX) {1'b0}}, ctx_elig};
  end

  // Give groups beyond NUM_CTX no requests, so that every winner bit is a
  // real flop in every build
  wire [7:0] ctx_grp_elig[0:7];
  genvar grp;
  generate
    for (grp = 0; grp < 8; grp = grp + 1) begin : g_grp_elig
      if (grp < NUM_GROUPS) begin : g_live
        assign ctx_grp_elig[grp] = ctx_elig_q[8*grp+:8];
      end else begin : g_idle
        assign ctx_grp_elig[grp] = 8'd0;
      end
    end
  endgenerate

  // Group winners
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_grp_any_q <= 8'd0;
      for (i = 0; i < 8; i = i + 1) ctx_grp_win_q[i] <= 3'd0;
    end else begin
      for (i = 0; i < 8; i = i + 1) begin
        {ctx_grp_any_q[i], ctx_grp_win_q[i]} <= pick8(ctx_grp_elig[i], ctx_grp_last_q[i]);
      end
    end
  end

  // Winning group
  wire [3:0] ctx_top_pick = pick8(ctx_grp_any_q, ctx_top_last_q);
  wire [2:0] ctx_top_grp = ctx_top_pick[2:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // The upper bits stay zero in builds below 64 contexts
  wire [5:0] ctx_gnt_full = {ctx_top_grp, ctx_grp_win_q[ctx_top_grp]};
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctx_gnt_id   = ctx_gnt_full[CTX_W-1:0];
  assign ctx_gnt_take = ctx_ph2 && ctx_top_pick[3] && !ctx_iss_valid_q && !ctx_stg_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_top_last_q <= 3'd7;
      for (i = 0; i < 8; i = i + 1) ctx_grp_last_q[i] <= 3'd7;
    end else if (ctx_gnt_take) begin
      ctx_top_last_q <= ctx_top_grp;
      ctx_grp_last_q[ctx_top_grp] <= ctx_grp_win_q[ctx_top_grp];
    end
  end

  // Issue stage

  reg ctx_gnt_q;
  reg [CTX_W-1:0] ctx_gnt_id_q;
  reg [CHN_W-1:0] ctx_iss_ch_q;
  reg [NEAR_W-1:0] ctx_iss_ahead_q;
  reg ctx_iss_end_valid_q;
  reg ctx_iss_stop_q;
  reg ctx_iss_lost_q;
  reg [1:0] ctx_iss_reason_q;
  reg [1:0] ctx_iss_cause_q;
  reg ctx_iss_hit_q;

  // Reports that change the context in the issue stage cancel its decision.
  // A report that the context already had changes nothing and must not cancel,
  // or a repeated report could hold the context off forever.
  wire [CTX_W-1:0] ctx_snoop_id = ctx_gnt_q ? ctx_gnt_id_q : ctx_iss_id_q;
  wire ctx_snoop_hit = (pil_end_valid && (pil_end_id == {{(ID_W - CTX_W) {1'b0}}, ctx_snoop_id}) &&
      !ctx_end_valid_flat[ctx_snoop_id]) ||
      (chz_lost_valid && (chz_lost_id == {{(ID_W - CTX_W) {1'b0}}, ctx_snoop_id}) &&
      !ctx_lost_flat[ctx_snoop_id]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_gnt_q <= 1'b0;
      ctx_iss_valid_q <= 1'b0;
      ctx_iss_hit_q <= 1'b0;
    end else begin
      ctx_gnt_q <= ctx_gnt_take;
      if (ctx_gnt_q) begin
        ctx_iss_valid_q <= 1'b1;
        ctx_iss_hit_q   <= ctx_snoop_hit;
      end else if (ctx_iss_valid_q) begin
        if (ctx_data_load || ctx_cancel || ctx_close_begin) begin
          ctx_iss_valid_q <= 1'b0;
          ctx_iss_hit_q   <= 1'b0;
        end else if (ctx_snoop_hit) begin
          ctx_iss_hit_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ctx_gnt_take) ctx_gnt_id_q <= ctx_gnt_id;
    if (ctx_gnt_q) begin
      ctx_iss_id_q <= ctx_gnt_id_q;
      ctx_iss_ch_q <= ctx_ch_flat[CHN_W*ctx_gnt_id_q+:CHN_W];
      ctx_iss_next_q <= ctx_next_flat[FRAME_W*ctx_gnt_id_q+:FRAME_W];
      ctx_iss_ahead_q <= ctx_ahead_flat[NEAR_W*ctx_gnt_id_q+:NEAR_W];
      ctx_iss_end_valid_q <= ctx_end_valid_flat[ctx_gnt_id_q];
      ctx_iss_stop_q <= ctx_stop_flat[ctx_gnt_id_q];
      ctx_iss_lost_q <= ctx_lost_flat[ctx_gnt_id_q];
      ctx_iss_reason_q <= ctx_reason_flat[2*ctx_gnt_id_q+:2];
      ctx_iss_cause_q <= ctx_cause_flat[2*ctx_gnt_id_q+:2];
    end
  end

  // Decide in phase 0
  wire ctx_iss_closing = ctx_iss_stop_q || (ctx_iss_end_valid_q && ctx_iss_ahead_q[NEAR_W-1]);

  // Rebuild the full end frame from the next frame for the CLOSE token
  wire [FRAME_W-1:0] ctx_iss_end = ctx_iss_next_q +
      {{(FRAME_W - NEAR_W) {ctx_iss_ahead_q[NEAR_W-1]}}, ctx_iss_ahead_q};
  wire ctx_decide = ctx_ph0 && ctx_iss_valid_q;
  wire ctx_iss_hit = ctx_iss_hit_q || ctx_snoop_hit;
  reg ctx_tok_full_q;
  wire ctx_out_free = !ctx_tok_full_q || ctx_tok_acc;
  assign ctx_close_load = ctx_ph0 && ctx_cl_ready && ctx_out_free && !ctx_stg_ready_q;

  assign ctx_start_load = ctx_ph0 && ctx_stg_ready_q && ctx_out_free;
  assign ctx_close_begin = ctx_decide && !ctx_iss_hit && ctx_iss_closing && !ctx_cl_busy;
  assign ctx_data_load = ctx_decide && !ctx_iss_hit && !ctx_iss_closing && ctx_out_free &&
      !ctx_stg_ready_q && !ctx_cl_ready;
  assign ctx_cancel = ctx_decide && ctx_iss_hit;

  // Context rows, tag tracking and CLOSE tokens
  wire [TOK_W-1:0] ctx_cl_tok;

  plk_ctx_row #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_row (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_start_load(ctx_start_load),
      .ctx_stg_id_q(ctx_stg_id_q),
      .ctx_stg_tsync_q(ctx_stg_tsync_q),
      .ctx_stg_ahead_q(ctx_stg_ahead_q),
      .ctx_stg_swap_frame_q(ctx_stg_swap_frame_q),
      .ctx_stg_swap_hit_q(ctx_stg_swap_hit_q),
      .ctx_stg_swap_cnt_q(ctx_stg_swap_cnt_q),
      .ctx_stg_ovr_frame_q(ctx_stg_ovr_frame_q),
      .ctx_stg_ovr_hit_q(ctx_stg_ovr_hit_q),
      .ctx_stg_ovr_cnt_q(ctx_stg_ovr_cnt_q),
      .ctx_data_load(ctx_data_load),
      .ctx_close_begin(ctx_close_begin),
      .ctx_close_load(ctx_close_load),
      .ctx_iss_id_q(ctx_iss_id_q),
      .ctx_iss_ch_q(ctx_iss_ch_q),
      .ctx_iss_next_q(ctx_iss_next_q),
      .ctx_iss_end_q(ctx_iss_end),
      .ctx_iss_lost_q(ctx_iss_lost_q),
      .ctx_iss_reason_q(ctx_iss_reason_q),
      .ctx_iss_cause_q(ctx_iss_cause_q),
      .chz_swap_frame(chz_swap_frame),
      .chz_swap_frame_valid(chz_swap_frame_valid),
      .chz_ovr_frame(chz_ovr_frame),
      .chz_ovr_frame_valid(chz_ovr_frame_valid),
      .ctx_tag_rd_valid(ctx_tag_rd_valid),
      .ctx_tag_rd_frame(ctx_tag_rd_frame),
      .chz_tag_rvalid(chz_tag_rvalid),
      .chz_tag_ts(chz_tag_ts),
      .chz_tag_swap_cnt(chz_tag_swap_cnt),
      .chz_tag_ovr_cnt(chz_tag_ovr_cnt),
      .ctx_cl_busy(ctx_cl_busy),
      .ctx_cl_ready(ctx_cl_ready),
      .ctx_cl_tok(ctx_cl_tok)
  );

  // Token output

  reg [1:0] ctx_gap_q;
  wire [TOK_ARG_W-1:0] ctx_start_arg = {
    ctx_stg_tsync_q,
    ctx_stg_metric_q,
    ctx_stg_freq_q,
    ctx_stg_tfrac_q,
    ctx_stg_epoch_q,
    ctx_stg_cfg_q
  };

  // Hold each token until TOKEN_GAP cycles after the last acceptance, because
  // plk_chz can take tokens in adjacent cycles.
  assign ctx_tok_valid = ctx_tok_full_q && (ctx_gap_q == 2'd0);
  assign ctx_tok_acc = ctx_tok_valid && chz_tok_ready;
  assign ctx_tok = ctx_tok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_tok_full_q <= 1'b0;
      ctx_gap_q <= 2'd0;
    end else begin
      if (ctx_start_load || ctx_close_load || ctx_data_load) ctx_tok_full_q <= 1'b1;
      else if (ctx_tok_acc) ctx_tok_full_q <= 1'b0;
      if (ctx_tok_acc) ctx_gap_q <= TOKEN_GAP[1:0] - 2'd1;
      else if (ctx_gap_q != 2'd0) ctx_gap_q <= ctx_gap_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ctx_start_load) begin
      ctx_tok_q <= {
        ctx_start_arg,
        ctx_stg_first_q,
        ctx_stg_ch_q,
        {{(ID_W - CTX_W) {1'b0}}, ctx_stg_id_q},
        TOK_START
      };
    end else if (ctx_close_load) begin
      ctx_tok_q <= ctx_cl_tok;
    end else if (ctx_data_load) begin
      ctx_tok_q <= {
        {TOK_ARG_W{1'b0}},
        ctx_iss_next_q,
        ctx_iss_ch_q,
        {{(ID_W - CTX_W) {1'b0}}, ctx_iss_id_q},
        TOK_DATA
      };
    end
  end

  // Abort and ring truncation are counted as their CLOSE leaves
  reg ctx_abort_q;
  reg ctx_trunc_q;
  wire [1:0] ctx_acc_reason = ctx_tok_q[TOK_ARG_LSB+ARG_STATUS_LSB+ST_REASON_LSB+:ST_REASON_W];
  wire [1:0] ctx_acc_cause = ctx_tok_q[TOK_ARG_LSB+ARG_STATUS_LSB+ST_CAUSE_LSB+:ST_CAUSE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_abort_q <= 1'b0;
      ctx_trunc_q <= 1'b0;
    end else begin
      ctx_abort_q <= ctx_tok_acc && ctx_acc_close && (ctx_acc_reason == REASON_ABORTED);
      ctx_trunc_q <= ctx_tok_acc && ctx_acc_close && (ctx_acc_reason == REASON_TRUNCATED) &&
          (ctx_acc_cause == CAUSE_RING);
    end
  end

  assign ctx_abort_evt = ctx_abort_q;
  assign ctx_ring_trunc_evt = ctx_trunc_q;

endmodule
