// Commit, context and record properties

// Every assertion is one boolean expression, so that Yosys proves the same
// text that Verilator checks in simulation.

/* verilator lint_off DECLFILENAME */
// Three checkers share this file so that one bind list covers every proof

module plk_reg_props (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pready,
    pslverr,
    chz_frame_newest,
    ctx_snap_req,
    ctx_snap_ch,
    ctx_snap_frame,
    reg_snap_cfg,
    reg_snap_epoch,
    shadow_cfg,
    shadow_sync,
    cur_cfg,
    cur_sync,
    prev_cfg,
    prev_sync,
    cur_epoch,
    prev_epoch,
    commit_frame,
    held,
    cnt_commit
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
  `include "plk_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [APB_AW-1:0] paddr;
  input psel;
  input penable;
  input pwrite;
  input [31:0] pwdata;
  input [3:0] pstrb;
  input pready;
  input pslverr;
  input [FRAME_W-1:0] chz_frame_newest;
  input ctx_snap_req;
  input [CHN_W-1:0] ctx_snap_ch;
  input [FRAME_W-1:0] ctx_snap_frame;
  input [CFG_W-1:0] reg_snap_cfg;
  input [EPOCH_W-1:0] reg_snap_epoch;
  input [32*NUM_CH-1:0] shadow_cfg;
  input [32*NUM_CH-1:0] shadow_sync;
  input [32*NUM_CH-1:0] cur_cfg;
  input [32*NUM_CH-1:0] cur_sync;
  input [32*NUM_CH-1:0] prev_cfg;
  input [32*NUM_CH-1:0] prev_sync;
  input [EPOCH_W*NUM_CH-1:0] cur_epoch;
  input [EPOCH_W*NUM_CH-1:0] prev_epoch;
  input [FRAME_W*NUM_CH-1:0] commit_frame;
  input [NUM_CH-1:0] held;
  input [CNT_W-1:0] cnt_commit;

  localparam [FRAME_W-1:0] HOLD_LIMIT = HOLD_FRAMES;

  // Decode a COMMIT transfer at the end of its setup phase
  wire decode = psel && (!penable || !pready);
  wire access_done = psel && penable && pready;
  wire commit_write = pwrite && (paddr == REG_COMMIT) && (pstrb == 4'hF);

  reg decoded_q;
  reg commit_q;
  reg refuse_q;
  reg [NUM_CH-1:0] mask_q;
  reg [NUM_CH-1:0] move_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decoded_q <= 1'b0;
      commit_q <= 1'b0;
      refuse_q <= 1'b0;
      mask_q <= {NUM_CH{1'b0}};
      move_q <= {NUM_CH{1'b0}};
    end else begin
      if (decode) begin
        decoded_q <= 1'b1;
        commit_q <= commit_write;
        refuse_q <= |(pwdata[NUM_CH-1:0] & held);
        mask_q <= pwdata[NUM_CH-1:0];
      end else if (access_done) begin
        decoded_q <= 1'b0;
      end
      move_q <= (access_done && decoded_q && commit_q && !refuse_q) ? mask_q : {NUM_CH{1'b0}};
    end
  end

  // Refusal of a COMMIT naming a held channel
  a_commit_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(access_done && decoded_q && commit_q) || (pslverr == refuse_q));

  // Commit count
  a_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_commit == $past(
      cnt_commit
  ) + {{(CNT_W - 1) {1'b0}}, |move_q});

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      wire [FRAME_W-1:0] age = chz_frame_newest - commit_frame[FRAME_W*ch+:FRAME_W];
      wire aged = !age[FRAME_W-1] && (age >= HOLD_LIMIT);

      // Keep last cycle's banks here, because Verilator mixes up $past across generate blocks
      reg [31:0] shadow_cfg_d;
      reg [31:0] shadow_sync_d;
      reg [31:0] cur_cfg_d;
      reg [31:0] cur_sync_d;
      reg [31:0] prev_cfg_d;
      reg [31:0] prev_sync_d;
      reg [EPOCH_W-1:0] cur_epoch_d;
      reg [EPOCH_W-1:0] prev_epoch_d;
      reg [FRAME_W-1:0] commit_frame_d;
      reg [FRAME_W-1:0] newest_d;
      reg held_d;
      reg aged_d;

      always @(posedge clk) begin
        shadow_cfg_d <= shadow_cfg[32*ch+:32];
        shadow_sync_d <= shadow_sync[32*ch+:32];
        cur_cfg_d <= cur_cfg[32*ch+:32];
        cur_sync_d <= cur_sync[32*ch+:32];
        prev_cfg_d <= prev_cfg[32*ch+:32];
        prev_sync_d <= prev_sync[32*ch+:32];
        cur_epoch_d <= cur_epoch[EPOCH_W*ch+:EPOCH_W];
        prev_epoch_d <= prev_epoch[EPOCH_W*ch+:EPOCH_W];
        commit_frame_d <= commit_frame[FRAME_W*ch+:FRAME_W];
        newest_d <= chz_frame_newest;
        held_d <= held[ch];
        aged_d <= aged;
      end

      // Named channels move all banks in one step
      a_cur_from_shadow :
      assert property (@(posedge clk) disable iff (!rst_n)
          !move_q[ch] || (cur_cfg[32*ch+:32] == shadow_cfg_d &&
          cur_sync[32*ch+:32] == shadow_sync_d));

      a_prev_from_cur :
      assert property (@(posedge clk) disable iff (!rst_n)
          !move_q[ch] || (prev_cfg[32*ch+:32] == cur_cfg_d && prev_sync[32*ch+:32] == cur_sync_d &&
          prev_epoch[EPOCH_W*ch+:EPOCH_W] == cur_epoch_d));

      a_epoch_step :
      assert property (@(posedge clk) disable iff (!rst_n)
          !move_q[ch] || cur_epoch[EPOCH_W*ch+:EPOCH_W] == cur_epoch_d + 8'd1);

      a_commit_stamp :
      assert property (@(posedge clk) disable iff (!rst_n)
          !move_q[ch] || (held[ch] && commit_frame[FRAME_W*ch+:FRAME_W] == newest_d + 32'd1));

      // Other channels keep their committed banks
      a_banks_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          move_q[ch] || (cur_cfg[32*ch+:32] == cur_cfg_d && cur_sync[32*ch+:32] == cur_sync_d &&
          prev_cfg[32*ch+:32] == prev_cfg_d && prev_sync[32*ch+:32] == prev_sync_d &&
          cur_epoch[EPOCH_W*ch+:EPOCH_W] == cur_epoch_d &&
          prev_epoch[EPOCH_W*ch+:EPOCH_W] == prev_epoch_d &&
          commit_frame[FRAME_W*ch+:FRAME_W] == commit_frame_d));

      // Hold clears once the commit frame has aged out
      a_held_age :
      assert property (@(posedge clk) disable iff (!rst_n)
          move_q[ch] || (held[ch] == (held_d && !aged_d)));
    end
  endgenerate

  // Snapshot picks the current bank unless the preamble began before the commit
  wire [CH_W-1:0] snap_idx = ctx_snap_ch[CH_W-1:0];
  wire [FRAME_W-1:0] snap_age = ctx_snap_frame - commit_frame[FRAME_W*snap_idx+:FRAME_W];
  wire snap_use_cur = !held[snap_idx] || !snap_age[FRAME_W-1];
  wire [CFG_W-1:0] snap_cfg_expect = snap_use_cur ?
      {cur_sync[32*snap_idx+:32], cur_cfg[32*snap_idx+:32]} :
      {prev_sync[32*snap_idx+:32], prev_cfg[32*snap_idx+:32]};
  wire [EPOCH_W-1:0] snap_epoch_expect = snap_use_cur ? cur_epoch[EPOCH_W*snap_idx+:EPOCH_W] :
      prev_epoch[EPOCH_W*snap_idx+:EPOCH_W];

  // Reach a two-channel commit, a refusal and a lookup of the previous bank
  c_commit_both :
  cover property (@(posedge clk) disable iff (!rst_n) &move_q);

  c_refused :
  cover property (@(posedge clk) disable iff (!rst_n) access_done && commit_q && refuse_q);

  c_snapshot_prev :
  cover property (@(posedge clk) disable iff (!rst_n) ctx_snap_req && !snap_use_cur);

  reg snap_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) snap_seen_q <= 1'b0;
    else snap_seen_q <= ctx_snap_req;
  end

  a_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n) !snap_seen_q || (reg_snap_cfg == $past(
      snap_cfg_expect
  ) && reg_snap_epoch == $past(
      snap_epoch_expect
  )));

endmodule

module plk_ctx_props (
    clk,
    rst_n,
    acq_conf_valid,
    ctx_conf_ready,
    acq_conf_ch,
    ctx_tok_valid,
    ctx_tok,
    chz_tok_ready,
    out_free_valid,
    out_free_id,
    ctx_drop_evt,
    ctx_active_cnt,
    chz_frame_newest,
    chz_frame_any,
    chz_lost_valid,
    chz_lost_id,
    chz_lost_frame,
    pil_end_valid,
    pil_end_id,
    pil_end_frame,
    reg_ch_disable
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

  localparam STATE_FREE = 2'd0;
  localparam STATE_RUN = 2'd1;
  localparam STATE_CLOSED = 2'd2;

  input clk;
  input rst_n;
  input acq_conf_valid;
  input ctx_conf_ready;
  input [CHN_W-1:0] acq_conf_ch;
  input ctx_tok_valid;
  input [TOK_W-1:0] ctx_tok;
  input chz_tok_ready;
  input out_free_valid;
  input [ID_W-1:0] out_free_id;
  input ctx_drop_evt;
  input [ID_W:0] ctx_active_cnt;
  input [FRAME_W-1:0] chz_frame_newest;
  input chz_frame_any;
  input chz_lost_valid;
  input [ID_W-1:0] chz_lost_id;
  input [FRAME_W-1:0] chz_lost_frame;
  input pil_end_valid;
  input [ID_W-1:0] pil_end_id;
  input [FRAME_W-1:0] pil_end_frame;
  input [NUM_CH-1:0] reg_ch_disable;

  wire tok_acc = ctx_tok_valid && chz_tok_ready;
  wire [TOK_TYPE_W-1:0] tok_type = ctx_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [ID_W-1:0] tok_id = ctx_tok[TOK_ID_LSB+:ID_W];
  wire tok_id_ok = ({{(32 - ID_W) {1'b0}}, tok_id} < NUM_CTX);
  wire [CTX_W-1:0] tok_idx = tok_id[CTX_W-1:0];
  wire conf_acc = acq_conf_valid && ctx_conf_ready;
  wire free_id_ok = ({{(32 - ID_W) {1'b0}}, out_free_id} < NUM_CTX);
  wire [CTX_W-1:0] free_idx = out_free_id[CTX_W-1:0];

  // Track every id from START through CLOSE to its free
  reg [1:0] state_q[0:NUM_CTX-1];
  reg [ID_W:0] pend_q;
  reg [ID_W:0] used;
  integer i;

  always @(*) begin
    used = {(ID_W + 1) {1'b0}};
    for (i = 0; i < NUM_CTX; i = i + 1) begin
      if (state_q[i] != STATE_FREE) used = used + 1'b1;
    end
  end

  wire [ID_W:0] alloc_now = used + pend_q - {{ID_W{1'b0}}, ctx_drop_evt};
  wire [1:0] tok_state = state_q[tok_idx];
  wire [1:0] free_state = state_q[free_idx];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_CTX; i = i + 1) state_q[i] <= STATE_FREE;
      pend_q <= {(ID_W + 1) {1'b0}};
    end else begin
      if (out_free_valid && free_id_ok && free_state == STATE_CLOSED) begin
        state_q[free_idx] <= STATE_FREE;
      end
      if (tok_acc && tok_id_ok && tok_type == TOK_START) state_q[tok_idx] <= STATE_RUN;
      if (tok_acc && tok_id_ok && tok_type == TOK_CLOSE) state_q[tok_idx] <= STATE_CLOSED;
      pend_q <= pend_q + {{ID_W{1'b0}}, conf_acc} - {{ID_W{1'b0}}, ctx_drop_evt} -
          {{ID_W{1'b0}}, tok_acc && tok_type == TOK_START};
    end
  end

  reg full_conf_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) full_conf_q <= 1'b0;
    else full_conf_q <= conf_acc && (alloc_now == NUM_CTX[ID_W:0]);
  end

  // Token order per id
  a_tok_id :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_tok_valid || tok_id_ok);

  a_tok_type :
  assert property (@(posedge clk) disable iff (!rst_n) !ctx_tok_valid || tok_type != TOK_NONE);

  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tok_acc && tok_type == TOK_START) || tok_state == STATE_FREE);

  a_data_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tok_acc && tok_type == TOK_DATA) || tok_state == STATE_RUN);

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tok_acc && tok_type == TOK_CLOSE) || tok_state == STATE_RUN);

  // Allocation count and drops
  a_active_count :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_active_cnt == alloc_now);

  a_active_limit :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_now <= NUM_CTX[ID_W:0]);

  // One START may wait on the port while the next allocation is staged
  a_two_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pend_q - {{ID_W{1'b0}}, ctx_drop_evt} <= 2);

  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_drop_evt == full_conf_q);

  // Reach a CLOSE, a free and a second START of one id
  reg [NUM_CTX-1:0] freed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) freed_q <= {NUM_CTX{1'b0}};
    else if (out_free_valid && free_id_ok && free_state == STATE_CLOSED) freed_q[free_idx] <= 1'b1;
  end

  c_close :
  cover property (@(posedge clk) disable iff (!rst_n) tok_acc && tok_type == TOK_CLOSE);

  c_free :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_free_valid && free_id_ok && free_state == STATE_CLOSED);

  c_reuse :
  cover property (@(posedge clk) disable iff (!rst_n)
      tok_acc && tok_type == TOK_START && freed_q[tok_idx]);

`ifdef PLK_FV_PROGRESS
  // Progress of every running context
  localparam READY_WINDOW = 4;

  // Rounds of TOKEN_GAP cycles that the accounting of the context harness can charge to one
  // wait. A context loses its turn to at most two reports and one ring exit.
  localparam CANCEL_MAX = 2;
  localparam EXIT_MAX = 1;
  localparam OWN_GRANT_MAX = CANCEL_MAX + 1;
  localparam RUN_MAX = OWN_GRANT_MAX + EXIT_MAX;
  localparam PASS_MAX = (NUM_CTX - 1) * (RUN_MAX + 1) + 1 + EXIT_MAX;
  localparam GRANT_MAX = OWN_GRANT_MAX + PASS_MAX + 1;
  localparam ROUND_MAX = 2 * NUM_CTX + 9 + 5 * GRANT_MAX + CANCEL_MAX + EXIT_MAX;
  localparam TOKEN_WAIT_MAX = TOKEN_GAP * ROUND_MAX + TOKEN_GAP - 1 + 2 * READY_WINDOW - 2;
  localparam CLOSE_WAIT_MAX = CTX_REVISIT - 1 + TOKEN_WAIT_MAX;
  localparam START_WAIT_MAX = 12 + 2 * (READY_WINDOW - 1);
  localparam WAIT_W = $clog2(CLOSE_WAIT_MAX + 2);
  localparam SINCE_W = 5;
  localparam [1:0] READY_LAST = 2'(READY_WINDOW - 1);
  localparam [1:0] GAP_LAST = 2'(TOKEN_GAP - 1);
  localparam [SINCE_W-1:0] SINCE_FULL = SINCE_W'(CTX_REVISIT - 1);
  localparam NEAR_W = RING_AW + 2;
  localparam [NEAR_W-1:0] RING_KEEP = RING_DEPTH - 2;

  reg [FRAME_W-1:0] next_q[0:NUM_CTX-1];
  reg [CHN_W-1:0] chan_q[0:NUM_CTX-1];
  reg [FRAME_W-1:0] end_q[0:NUM_CTX-1];
  reg [SINCE_W-1:0] since_q[0:NUM_CTX-1];
  reg [WAIT_W-1:0] token_wait_q[0:NUM_CTX-1];
  reg [WAIT_W-1:0] close_wait_q[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] end_known_q;
  reg [NUM_CTX-1:0] stop_q;
  reg [NUM_CTX-1:0] early_q;
  reg [NUM_CTX-1:0] exempt_run_q;
  reg [NUM_CTX-1:0] exempt_wait_q;
  reg [1:0] not_ready_q;
  integer n;
  integer m;
  integer k;

  // Flag stimulus that the chain never produces
  wire ready_break = !chz_tok_ready && (not_ready_q == READY_LAST);
  reg [NUM_CTX-1:0] report_bad;
  reg [NUM_CTX-1:0] report_early;
  reg [NUM_CTX-1:0] start_shown;
  reg [1:0] recent_q;
  reg [NUM_CTX-1:0] wants;
  reg [NUM_CTX-1:0] close_due;
  reg [NUM_CTX-1:0] close_ahead;
  reg [NEAR_W-1:0] lag;
  reg [NEAR_W-1:0] next_past_end;

  always @(*) begin
    for (n = 0; n < NUM_CTX; n = n + 1) begin
      start_shown[n] = ctx_tok_valid && tok_type == TOK_START && tok_idx == n[CTX_W-1:0];
      report_early[n] = ((pil_end_valid && pil_end_id == n[ID_W-1:0]) || (chz_lost_valid &&
          chz_lost_id == n[ID_W-1:0])) && state_q[n] == STATE_FREE &&
          (start_shown[n] || recent_q != 0);
      report_bad[n] = report_early[n];

      // Count from the revisit time while a DATA or CLOSE token is owed
      lag = chz_frame_newest[NEAR_W-1:0] - next_q[n][NEAR_W-1:0];
      next_past_end = next_q[n][NEAR_W-1:0] - end_q[n][NEAR_W-1:0];
      close_due[n] = state_q[n] == STATE_RUN && !exempt_run_q[n] && !exempt_wait_q[n] && (stop_q[n] ||
          (end_known_q[n] && !next_past_end[NEAR_W-1] && next_past_end != 0) ||
          (chz_frame_any && !lag[NEAR_W-1] && lag > RING_KEEP));
      wants[n] = state_q[n] == STATE_RUN && !exempt_run_q[n] && !exempt_wait_q[n] &&
          since_q[n] == SINCE_FULL && (close_due[n] || (chz_frame_any && !lag[NEAR_W-1]));
      close_ahead[n] = {{(32 - WAIT_W) {1'b0}}, close_wait_q[n]} <=
          {{(32 - SINCE_W) {1'b0}}, since_q[n]} + {{(32 - WAIT_W) {1'b0}}, token_wait_q[n]};
    end
  end

  wire env_break = ready_break || (|report_bad);

  // Allocations waiting for their START, oldest first, with the first disable of their channel
  wire [(1<<CHN_W)-1:0] dis_mask = {{((1 << CHN_W) - NUM_CH) {1'b0}}, reg_ch_disable};
  wire alloc_take = conf_acc && (alloc_now != NUM_CTX[ID_W:0]);
  wire start_acc = tok_acc && tok_type == TOK_START;
  reg [1:0] alloc_cnt_q;
  reg [CHN_W-1:0] alloc_ch0_q;
  reg [CHN_W-1:0] alloc_ch1_q;
  reg alloc_abort0_q;
  reg alloc_abort1_q;
  reg [FRAME_W-1:0] alloc_frame0_q;
  reg [FRAME_W-1:0] alloc_frame1_q;

  // Mark each waiting allocation at the first disable of its channel
  wire abort0_now = alloc_abort0_q || (alloc_cnt_q != 0 && dis_mask[alloc_ch0_q]);
  wire abort1_now = alloc_abort1_q || (alloc_cnt_q == 2'd2 && dis_mask[alloc_ch1_q]);
  wire [FRAME_W-1:0] frame0_now = alloc_abort0_q ? alloc_frame0_q : chz_frame_newest;
  wire [FRAME_W-1:0] frame1_now = alloc_abort1_q ? alloc_frame1_q : chz_frame_newest;
  wire head_abort = abort0_now;
  wire [FRAME_W-1:0] head_end = frame0_now;
  wire conf_abort = dis_mask[acq_conf_ch];
  wire [1:0] kept_cnt = alloc_cnt_q - {1'b0, start_acc && alloc_cnt_q != 0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_cnt_q <= 2'd0;
      alloc_abort0_q <= 1'b0;
      alloc_abort1_q <= 1'b0;
    end else begin
      alloc_cnt_q <= kept_cnt + {1'b0, alloc_take};
      if (start_acc) begin
        alloc_abort0_q <= kept_cnt != 0 ? abort1_now : conf_abort;
        alloc_abort1_q <= conf_abort;
      end else begin
        alloc_abort0_q <= alloc_cnt_q != 0 ? abort0_now : conf_abort;
        alloc_abort1_q <= alloc_cnt_q == 2'd2 ? abort1_now : conf_abort;
      end
    end
  end

  always @(posedge clk) begin
    if (start_acc) begin
      alloc_ch0_q <= kept_cnt != 0 ? alloc_ch1_q : acq_conf_ch;
      alloc_frame0_q <= kept_cnt != 0 ? frame1_now : chz_frame_newest;
      alloc_ch1_q <= acq_conf_ch;
      alloc_frame1_q <= chz_frame_newest;
    end else begin
      if (alloc_cnt_q == 0) alloc_ch0_q <= acq_conf_ch;
      alloc_frame0_q <= alloc_cnt_q != 0 ? frame0_now : chz_frame_newest;
      if (alloc_cnt_q != 2'd2) alloc_ch1_q <= acq_conf_ch;
      alloc_frame1_q <= alloc_cnt_q == 2'd2 ? frame1_now : chz_frame_newest;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_ready_q <= 2'd0;
      recent_q <= 2'd0;
      end_known_q <= {NUM_CTX{1'b0}};
      stop_q <= {NUM_CTX{1'b0}};
      early_q <= {NUM_CTX{1'b0}};
      exempt_run_q <= {NUM_CTX{1'b0}};
      exempt_wait_q <= {NUM_CTX{1'b0}};
      for (m = 0; m < NUM_CTX; m = m + 1) begin
        since_q[m] <= {SINCE_W{1'b0}};
        token_wait_q[m] <= {WAIT_W{1'b0}};
        close_wait_q[m] <= {WAIT_W{1'b0}};
      end
    end else begin
      not_ready_q <= (chz_tok_ready || ready_break) ? 2'd0 : not_ready_q + 1'b1;
      if (tok_acc) recent_q <= GAP_LAST;
      else if (recent_q != 0) recent_q <= recent_q - 1'b1;
      for (m = 0; m < NUM_CTX; m = m + 1) begin
        if (tok_acc && tok_idx == m[CTX_W-1:0]) begin
          since_q[m] <= {SINCE_W{1'b0}};
          token_wait_q[m] <= {WAIT_W{1'b0}};
          exempt_wait_q[m] <= 1'b0;
        end else begin
          if (since_q[m] != SINCE_FULL) since_q[m] <= since_q[m] + 1'b1;
          if (!wants[m]) token_wait_q[m] <= {WAIT_W{1'b0}};
          else if (token_wait_q[m] != {WAIT_W{1'b1}}) token_wait_q[m] <= token_wait_q[m] + 1'b1;
          if (ready_break && state_q[m] == STATE_RUN) exempt_wait_q[m] <= 1'b1;
        end
        if (!close_due[m] || (tok_acc && tok_idx == m[CTX_W-1:0])) begin
          close_wait_q[m] <= {WAIT_W{1'b0}};
        end else if (close_wait_q[m] != {WAIT_W{1'b1}}) begin
          close_wait_q[m] <= close_wait_q[m] + 1'b1;
        end

        // Follow the next frame and the first end reason after START
        if (tok_acc && tok_idx == m[CTX_W-1:0] && tok_type == TOK_START) begin
          next_q[m] <= ctx_tok[TOK_FRAME_LSB+:FRAME_W];
          chan_q[m] <= ctx_tok[TOK_CH_LSB+:CHN_W];
          end_known_q[m] <= head_abort;
          end_q[m] <= head_end;
          stop_q[m] <= 1'b0;
          exempt_run_q[m] <= early_q[m] || report_bad[m];
          early_q[m] <= 1'b0;
        end else begin
          if (tok_acc && tok_idx == m[CTX_W-1:0] && tok_type == TOK_DATA) begin
            next_q[m] <= ctx_tok[TOK_FRAME_LSB+:FRAME_W] + 1'b1;
          end
          if (state_q[m] == STATE_RUN) begin
            if (report_bad[m]) exempt_run_q[m] <= 1'b1;
            if (chz_lost_valid && chz_lost_id == m[ID_W-1:0]) stop_q[m] <= 1'b1;
            if (!end_known_q[m]) begin
              if (pil_end_valid && pil_end_id == m[ID_W-1:0]) begin
                end_known_q[m] <= 1'b1;
                end_q[m] <= pil_end_frame;
              end else if (chz_lost_valid && chz_lost_id == m[ID_W-1:0]) begin
                end_known_q[m] <= 1'b1;
                end_q[m] <= chz_lost_frame;
              end else if (dis_mask[chan_q[m]]) begin
                end_known_q[m] <= 1'b1;
                end_q[m] <= chz_frame_newest;
              end
            end
          end else if (report_early[m]) begin
            early_q[m] <= 1'b1;
          end else if (recent_q == 0 && !start_shown[m]) begin
            early_q[m] <= 1'b0;
          end
        end
      end
    end
  end

  // Time that the oldest allocation has waited for its START
  reg [WAIT_W-1:0] start_wait_q;
  reg start_exempt_q;
  wire start_owed = pend_q != {{ID_W{1'b0}}, full_conf_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_wait_q   <= {WAIT_W{1'b0}};
      start_exempt_q <= 1'b0;
    end else if (!start_owed || (tok_acc && tok_type == TOK_START)) begin
      start_wait_q   <= {WAIT_W{1'b0}};
      start_exempt_q <= 1'b0;
    end else begin
      if (start_wait_q != {WAIT_W{1'b1}}) start_wait_q <= start_wait_q + 1'b1;
      if (ready_break) start_exempt_q <= 1'b1;
    end
  end

  a_start_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_exempt_q || start_wait_q <= START_WAIT_MAX);

  reg token_late;
  reg close_late;

  always @(*) begin
    token_late = 1'b0;
    close_late = 1'b0;
    for (k = 0; k < NUM_CTX; k = k + 1) begin
      if (token_wait_q[k] > TOKEN_WAIT_MAX) token_late = 1'b1;
      if (close_wait_q[k] > CLOSE_WAIT_MAX) close_late = 1'b1;
    end
  end

  // The token bounds need the wait accounting of the context harness, which only the
  // progress proof builds
`ifndef PLK_FV_START_ONLY
`ifndef PLK_FV_NO_BOUNDS
  a_token_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !token_late);
`endif

  // The CLOSE wait never runs ahead of the revisit time plus the token wait
  a_close_wait :
  assert property (@(posedge clk) disable iff (!rst_n) &close_ahead);

`ifndef PLK_FV_NO_BOUNDS
  a_close_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !close_late);
`endif
`endif
`endif

endmodule

module plk_out_props (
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
    out_rec_evt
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

  localparam WORD_CNT_W = PAY_W + 1;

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

  wire [TOK_TYPE_W-1:0] tok_type = llr_tok[TOK_TYPE_LSB+:TOK_TYPE_W];
  wire [CTX_W-1:0] tok_idx = llr_tok[TOK_ID_LSB+:CTX_W];
  wire tok_llr = llr_tok_valid && tok_type == TOK_DATA && llr_tok[TOK_ARG_LSB+ARG_PRESENT_BIT];
  wire beat = m_axis_tvalid && m_axis_tready;

  // Count the LLRs of every context and queue its record at CLOSE
  reg [PAY_W-1:0] count_q[0:NUM_CTX-1];
  reg [CTX_W-1:0] queue_id_q[0:NUM_CTX-1];
  reg [PAY_W-1:0] queue_count_q[0:NUM_CTX-1];
  reg [CTX_W-1:0] queue_wr_q;
  reg [CTX_W-1:0] queue_rd_q;
  reg [CTX_W:0] queue_cnt_q;
  reg [WORD_CNT_W-1:0] word_q;
  integer i;

  function automatic [WORD_CNT_W-1:0] record_words;
    input [PAY_W-1:0] count;
    begin
      record_words = HDR_WORDS[WORD_CNT_W-1:0] + {4'd0, count[PAY_W-1:3]} +
          {{(WORD_CNT_W - 1) {1'b0}}, |count[2:0]};
    end
  endfunction

  wire [CTX_W-1:0] head_id = queue_id_q[queue_rd_q];
  wire [PAY_W-1:0] head_count = queue_count_q[queue_rd_q];
  wire [WORD_CNT_W-1:0] head_words = HDR_WORDS[WORD_CNT_W-1:0] +
      {4'd0, head_count[PAY_W-1:3]} + {{(WORD_CNT_W - 1) {1'b0}}, |head_count[2:0]};
  wire [7:0] head_keep = (head_count[2:0] == 3'd0) ? 8'hFF : ~(8'hFF << head_count[2:0]);
  wire head_last = (word_q == head_words - 1'b1);
  wire pop = beat && m_axis_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= {CTX_W{1'b0}};
      queue_rd_q <= {CTX_W{1'b0}};
      queue_cnt_q <= {(CTX_W + 1) {1'b0}};
      word_q <= {WORD_CNT_W{1'b0}};
    end else begin
      if (llr_tok_valid && tok_type == TOK_START) count_q[tok_idx] <= {PAY_W{1'b0}};
      if (tok_llr && count_q[tok_idx] != MAX_PAYLOAD[PAY_W-1:0]) begin
        count_q[tok_idx] <= count_q[tok_idx] + 1'b1;
      end
      if (llr_tok_valid && tok_type == TOK_CLOSE) begin
        queue_id_q[queue_wr_q] <= tok_idx;
        queue_count_q[queue_wr_q] <= count_q[tok_idx];
        queue_wr_q <= queue_wr_q + 1'b1;
      end
      if (pop) queue_rd_q <= queue_rd_q + 1'b1;
      queue_cnt_q <= queue_cnt_q + {{CTX_W{1'b0}}, llr_tok_valid && tok_type == TOK_CLOSE} -
          {{CTX_W{1'b0}}, pop};
      if (pop) word_q <= {WORD_CNT_W{1'b0}};
      else if (beat) word_q <= word_q + 1'b1;
    end
  end

  reg beat_last_q;
  reg [CTX_W-1:0] beat_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_last_q <= 1'b0;
    else beat_last_q <= pop;
  end

  always @(posedge clk) beat_id_q <= head_id;

  // The record progress proof leaves out the data checks, so that Yosys can drop the payload path
`ifndef PLK_FV_CONTROL_ONLY
  // Handshake
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      m_axis_tvalid && !m_axis_tready
  ) || (m_axis_tvalid && m_axis_tdata == $past(
      m_axis_tdata
  ) && m_axis_tkeep == $past(
      m_axis_tkeep
  ) && m_axis_tlast == $past(
      m_axis_tlast
  )));
`endif

  // Framing against the queued record
  a_word_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid || queue_cnt_q != 0);

  a_last_at_count :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axis_tvalid || m_axis_tlast == head_last);

`ifndef PLK_FV_CONTROL_ONLY
  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_axis_tvalid || m_axis_tlast || m_axis_tkeep == 8'hFF);

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axis_tvalid && m_axis_tlast) || m_axis_tkeep == head_keep);

  a_header_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(m_axis_tvalid && word_q == 0) || (m_axis_tdata[HDR0_CTX_LSB+:8] ==
      {{(8 - CTX_W) {1'b0}}, head_id} && m_axis_tdata[HDR0_COUNT_LSB+:16] ==
      {{(16 - PAY_W) {1'b0}}, head_count}));
`endif

  // One free per record, after its last beat
  a_free_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_free_valid == beat_last_q);

  a_free_id :
  assert property (@(posedge clk) disable iff (!rst_n)
      !out_free_valid || out_free_id == {{(ID_W - CTX_W) {1'b0}}, beat_id_q});

  a_record_event :
  assert property (@(posedge clk) disable iff (!rst_n) out_rec_evt == out_free_valid);

`ifdef PLK_FV_PROGRESS
  // Progress of queued records
  localparam READY_WINDOW = 4;
  localparam WORD_GAP_MAX = 4 * READY_WINDOW;
  localparam QUEUE_WORDS_MAX = NUM_CTX * (HDR_WORDS + PAY_WORDS);
  localparam RECORD_WAIT_MAX = (WORD_GAP_MAX + 1) * QUEUE_WORDS_MAX + WORD_GAP_MAX;
  localparam GAP_W = $clog2(WORD_GAP_MAX + 2);
  localparam WAIT_W = $clog2(RECORD_WAIT_MAX + 2);
  localparam [1:0] READY_LAST = 2'(READY_WINDOW - 1);

  reg [1:0] not_ready_q;
  reg [GAP_W-1:0] gap_q;
  reg gap_exempt_q;
  reg [WAIT_W-1:0] record_wait_q[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] record_open_q;
  reg [NUM_CTX-1:0] record_exempt_q;
  integer n;
  integer m;

  // Flag a stall of m_axis_tready longer than the window
  wire ready_break = !m_axis_tready && (not_ready_q == READY_LAST);
  wire env_break = ready_break;
  wire tok_close = llr_tok_valid && tok_type == TOK_CLOSE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      not_ready_q <= 2'd0;
      gap_q <= {GAP_W{1'b0}};
      gap_exempt_q <= 1'b0;
      record_open_q <= {NUM_CTX{1'b0}};
      record_exempt_q <= {NUM_CTX{1'b0}};
      for (m = 0; m < NUM_CTX; m = m + 1) record_wait_q[m] <= {WAIT_W{1'b0}};
    end else begin
      not_ready_q <= (m_axis_tready || ready_break) ? 2'd0 : not_ready_q + 1'b1;

      // Time between words while any record is queued
      if (beat || queue_cnt_q == 0) begin
        gap_q <= {GAP_W{1'b0}};
        gap_exempt_q <= 1'b0;
      end else begin
        if (gap_q != {GAP_W{1'b1}}) gap_q <= gap_q + 1'b1;
        if (ready_break) gap_exempt_q <= 1'b1;
      end

      // Time from CLOSE to free for every record
      for (m = 0; m < NUM_CTX; m = m + 1) begin
        if (tok_close && tok_idx == m[CTX_W-1:0]) begin
          record_open_q[m]   <= 1'b1;
          record_wait_q[m]   <= {WAIT_W{1'b0}};
          record_exempt_q[m] <= ready_break || gap_exempt_q;
        end else if (out_free_valid && out_free_id == m[ID_W-1:0]) begin
          record_open_q[m] <= 1'b0;
        end else if (record_open_q[m]) begin
          if (record_wait_q[m] != {WAIT_W{1'b1}}) record_wait_q[m] <= record_wait_q[m] + 1'b1;
          if (ready_break) record_exempt_q[m] <= 1'b1;
        end
      end
    end
  end

  // Words still to send up to the end of each record
  reg [WAIT_W-1:0] words_ahead;
  reg [WAIT_W-1:0] words_left[0:NUM_CTX-1];
  reg [NUM_CTX-1:0] record_late;
  reg [NUM_CTX-1:0] record_budget_ok;
  reg [NUM_CTX-1:0] record_held;
  reg [CTX_W-1:0] slot;

  always @(*) begin
    words_ahead = {WAIT_W{1'b0}};
    record_held = {NUM_CTX{1'b0}};
    for (n = 0; n < NUM_CTX; n = n + 1) words_left[n] = {WAIT_W{1'b0}};
    if (beat_last_q) record_held[beat_id_q] = 1'b1;
    for (n = 0; n < NUM_CTX; n = n + 1) begin
      slot = queue_rd_q + n[CTX_W-1:0];
      if (n < queue_cnt_q) begin
        words_ahead = words_ahead +
            {{(WAIT_W - WORD_CNT_W) {1'b0}}, record_words(queue_count_q[slot])};
        words_left[queue_id_q[slot]] = words_ahead - {{(WAIT_W - WORD_CNT_W) {1'b0}}, word_q};
        record_held[queue_id_q[slot]] = 1'b1;
      end
    end
    for (n = 0; n < NUM_CTX; n = n + 1) begin
      record_late[n] = record_open_q[n] && !record_exempt_q[n] &&
          record_wait_q[n] > RECORD_WAIT_MAX;
      record_budget_ok[n] = !record_open_q[n] || record_exempt_q[n] || !gap_exempt_q &&
          {{(32 - WAIT_W) {1'b0}}, record_wait_q[n]} + (WORD_GAP_MAX + 1) *
          {{(32 - WAIT_W) {1'b0}}, words_left[n]} <= (WORD_GAP_MAX + 1) * QUEUE_WORDS_MAX +
          {{(32 - GAP_W) {1'b0}}, gap_q};
    end
  end

  a_word_progress :
  assert property (@(posedge clk) disable iff (!rst_n) gap_exempt_q || gap_q <= WORD_GAP_MAX);

  // A record is open exactly while it is queued or its free is due
  a_record_open :
  assert property (@(posedge clk) disable iff (!rst_n) record_open_q == record_held);

  a_record_budget :
  assert property (@(posedge clk) disable iff (!rst_n) &record_budget_ok);

  a_record_progress :
  assert property (@(posedge clk) disable iff (!rst_n) record_late == 0);
`endif

  // Reach a record with a partial last word and two records in a row
  c_partial_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      beat && m_axis_tlast && head_count > 8 && head_count[2:0] != 3'd0);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) beat_last_q && beat && word_q == 0);

endmodule

bind plk_reg plk_reg_props #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_reg_props (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pready(pready),
    .pslverr(pslverr),
    .chz_frame_newest(chz_frame_newest),
    .ctx_snap_req(ctx_snap_req),
    .ctx_snap_ch(ctx_snap_ch),
    .ctx_snap_frame(ctx_snap_frame),
    .reg_snap_cfg(reg_snap_cfg),
    .reg_snap_epoch(reg_snap_epoch),
    .shadow_cfg(reg_shadow_cfg),
    .shadow_sync(reg_shadow_sync),
    .cur_cfg(reg_cur_cfg),
    .cur_sync(reg_cur_sync),
    .prev_cfg(reg_prev_cfg),
    .prev_sync(reg_prev_sync),
    .cur_epoch(reg_cur_epoch),
    .prev_epoch(reg_prev_epoch),
    .commit_frame(reg_commit_frame),
    .held(reg_held),
    .cnt_commit(reg_cnt_commit_q)
);

bind plk_ctx plk_ctx_props #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_ctx_props (
    .clk(clk),
    .rst_n(rst_n),
    .acq_conf_valid(acq_conf_valid),
    .ctx_conf_ready(ctx_conf_ready),
    .acq_conf_ch(acq_conf_ch),
    .ctx_tok_valid(ctx_tok_valid),
    .ctx_tok(ctx_tok),
    .chz_tok_ready(chz_tok_ready),
    .out_free_valid(out_free_valid),
    .out_free_id(out_free_id),
    .ctx_drop_evt(ctx_drop_evt),
    .ctx_active_cnt(ctx_active_cnt),
    .chz_frame_newest(chz_frame_newest),
    .chz_frame_any(chz_frame_any),
    .chz_lost_valid(chz_lost_valid),
    .chz_lost_id(chz_lost_id),
    .chz_lost_frame(chz_lost_frame),
    .pil_end_valid(pil_end_valid),
    .pil_end_id(pil_end_id),
    .pil_end_frame(pil_end_frame),
    .reg_ch_disable(reg_ch_disable)
);

bind plk_out plk_out_props #(
    .NUM_CH(NUM_CH),
    .NUM_CTX(NUM_CTX),
    .ACQ_N(ACQ_N),
    .CHIRP_N(CHIRP_N),
    .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
    .MAX_PAYLOAD(MAX_PAYLOAD)
) u_out_props (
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
    .out_rec_evt(out_rec_evt)
);

/* verilator lint_on DECLFILENAME */
