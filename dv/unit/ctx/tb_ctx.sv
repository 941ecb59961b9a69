// Context manager unit testbench

module tb_ctx;

  parameter NUM_CH = 16;
  parameter NUM_CTX = 8;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter SEED = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam longint WATCHDOG = 4_000_000;
  localparam int PLAN_NONE = 0;
  localparam int PLAN_COMPLETE = 1;
  localparam int PLAN_SYNC = 2;
  localparam int PLAN_LOCK = 3;

  // DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic acq_conf_valid = 1'b0;
  logic ctx_conf_ready;
  logic [CHN_W-1:0] acq_conf_ch = '0;
  logic [FRAME_W-1:0] acq_conf_tsync_frame = '0;
  logic [TFRAC_W-1:0] acq_conf_tsync_frac = '0;
  logic [FREQ_W-1:0] acq_conf_freq = '0;
  logic [METRIC_W-1:0] acq_conf_metric = '0;
  logic acq_conf_disabled = 1'b0;
  logic ctx_snap_req;
  logic [CHN_W-1:0] ctx_snap_ch;
  logic [FRAME_W-1:0] ctx_snap_frame;
  logic [CFG_W-1:0] reg_snap_cfg = '0;
  logic [EPOCH_W-1:0] reg_snap_epoch = '0;
  logic chz_frame_tick = 1'b0;
  logic [FRAME_W-1:0] chz_frame_newest = '1;
  logic chz_frame_any = 1'b0;
  logic [SWAPC_W-1:0] chz_swap_cnt = '0;
  logic [FRAME_W-1:0] chz_swap_frame = '0;
  logic chz_swap_frame_valid = 1'b0;
  logic [OVRC_W-1:0] chz_ovr_cnt = '0;
  logic [FRAME_W-1:0] chz_ovr_frame = '0;
  logic chz_ovr_frame_valid = 1'b0;
  logic ctx_tok_valid;
  logic [TOK_W-1:0] ctx_tok;
  logic chz_tok_ready = 1'b0;
  logic chz_lost_valid = 1'b0;
  logic [ID_W-1:0] chz_lost_id = '0;
  logic [FRAME_W-1:0] chz_lost_frame = '0;
  logic ctx_tag_rd_valid;
  logic [FRAME_W-1:0] ctx_tag_rd_frame;
  logic chz_tag_rvalid = 1'b0;
  logic [TS_W-1:0] chz_tag_ts = '0;
  logic [SWAPC_W-1:0] chz_tag_swap_cnt = '0;
  logic [OVRC_W-1:0] chz_tag_ovr_cnt = '0;
  logic pil_end_valid = 1'b0;
  logic [ID_W-1:0] pil_end_id = '0;
  logic [FRAME_W-1:0] pil_end_frame = '0;
  logic [END_CODE_W-1:0] pil_end_code = '0;
  logic [NUM_CH-1:0] reg_ch_enable = '1;
  logic [NUM_CH-1:0] reg_ch_disable = '0;
  logic out_free_valid = 1'b0;
  logic [ID_W-1:0] out_free_id = '0;
  logic ctx_drop_evt;
  logic ctx_ring_trunc_evt;
  logic ctx_abort_evt;
  logic [ID_W:0] ctx_active_cnt;

  plk_ctx #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .acq_conf_valid(acq_conf_valid),
      .ctx_conf_ready(ctx_conf_ready),
      .acq_conf_ch(acq_conf_ch),
      .acq_conf_tsync_frame(acq_conf_tsync_frame),
      .acq_conf_tsync_frac(acq_conf_tsync_frac),
      .acq_conf_freq(acq_conf_freq),
      .acq_conf_metric(acq_conf_metric),
      .acq_conf_disabled(acq_conf_disabled),
      .ctx_snap_req(ctx_snap_req),
      .ctx_snap_ch(ctx_snap_ch),
      .ctx_snap_frame(ctx_snap_frame),
      .reg_snap_cfg(reg_snap_cfg),
      .reg_snap_epoch(reg_snap_epoch),
      .chz_frame_tick(chz_frame_tick),
      .chz_frame_newest(chz_frame_newest),
      .chz_frame_any(chz_frame_any),
      .chz_swap_cnt(chz_swap_cnt),
      .chz_swap_frame(chz_swap_frame),
      .chz_swap_frame_valid(chz_swap_frame_valid),
      .chz_ovr_cnt(chz_ovr_cnt),
      .chz_ovr_frame(chz_ovr_frame),
      .chz_ovr_frame_valid(chz_ovr_frame_valid),
      .ctx_tok_valid(ctx_tok_valid),
      .ctx_tok(ctx_tok),
      .chz_tok_ready(chz_tok_ready),
      .chz_lost_valid(chz_lost_valid),
      .chz_lost_id(chz_lost_id),
      .chz_lost_frame(chz_lost_frame),
      .ctx_tag_rd_valid(ctx_tag_rd_valid),
      .ctx_tag_rd_frame(ctx_tag_rd_frame),
      .chz_tag_rvalid(chz_tag_rvalid),
      .chz_tag_ts(chz_tag_ts),
      .chz_tag_swap_cnt(chz_tag_swap_cnt),
      .chz_tag_ovr_cnt(chz_tag_ovr_cnt),
      .pil_end_valid(pil_end_valid),
      .pil_end_id(pil_end_id),
      .pil_end_frame(pil_end_frame),
      .pil_end_code(pil_end_code),
      .reg_ch_enable(reg_ch_enable),
      .reg_ch_disable(reg_ch_disable),
      .out_free_valid(out_free_valid),
      .out_free_id(out_free_id),
      .ctx_drop_evt(ctx_drop_evt),
      .ctx_ring_trunc_evt(ctx_ring_trunc_evt),
      .ctx_abort_evt(ctx_abort_evt),
      .ctx_active_cnt(ctx_active_cnt)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------

  typedef struct {
    int id;
    int ch;
    logic [31:0] tsync;
    logic [7:0] tfrac;
    logic [31:0] freq;
    logic [15:0] metric;
    logic [63:0] cfg;
    logic [7:0] epoch;
    logic [31:0] first;
    logic [31:0] pre;
    longint conf_cycle;
    bit noted;
    logic [31:0] newest_alloc;
    logic [31:0] swap_alloc;
    bit swap_valid_alloc;
    logic [7:0] swap_cnt_alloc;
    logic [31:0] ovr_alloc;
    bit ovr_valid_alloc;
    logic [7:0] ovr_cnt_alloc;
    bit started;
    bit closed;
    logic [31:0] next;
    int data_count;
    bit reason_set;
    int reason;
    int cause;
    logic [31:0] end_frame;
    longint reason_cycle;
    bit lost_seen;
    longint lost_cycle;
    logic [31:0] lost_frame;
    bit ts_got;
    bit ref_swap_known;
    bit ref_ovr_known;
    logic [7:0] ref_swap;
    logic [7:0] ref_ovr;
    bit diff_swap;
    bit diff_ovr;
    logic [31:0] diff_swap_frame;
    logic [31:0] diff_ovr_frame;
    int plan;
    logic [31:0] plan_end;
    bit lose_en;
    logic [31:0] lose_frame;
    bit race;
    int race_pil;
    int race_dis;
    bit expect_gone;
    bit alloc_near_tick;
    int end_offset;
    bit noted_passed;
  } burst_t;

  typedef struct {
    longint cycle;
    int kind;
    int serial;
    int id;
    logic [31:0] frame;
    int code;
    logic [NUM_CH-1:0] mask;
  } event_t;

  localparam int EV_PIL = 0;
  localparam int EV_LOST = 1;
  localparam int EV_DIS = 2;
  localparam int EV_FREE = 3;

  burst_t bursts[int];
  int id_serial[NUM_CTX];
  int pending[$];
  int next_serial = 0;
  event_t events[$];
  longint cycle = 0;
  int passed = 0;
  int failed = 0;
  int closes = 0;
  int allocated = 0;
  int drops_expected = 0;
  int drops_seen = 0;
  int aborts_expected = 0;
  int aborts_seen = 0;
  int truncs_expected = 0;
  int truncs_seen = 0;
  int inexact_flags = 0;
  int start_latency = 0;
  int window_tokens = 0;
  int best_window = 0;
  int open_count = 0;
  int crossed_seen = 0;
  int overrun_seen = 0;
  int flags_checked = 0;
  int flags_skipped = 0;
  longint last_tick_cycle = 0;
  longint last_event_cycle = -100;
  longint pres_cycle = 0;
  logic prev_valid = 1'b0;
  logic prev_acc = 1'b0;

  // Stimulus knobs
  int frame_period = 64;
  int ready_pct = 100;
  int dis_ppm = 0;
  int swap_pct = 0;
  int ovr_pct = 0;
  int lose_pct = 0;
  int plan_none_pct = 10;
  int free_delay_max = 40;

  // Confirmation requests waiting to be driven
  typedef struct {
    int ch;
    logic [31:0] tsync;
    int plan;
    bit race;
    int race_pil;
    int race_dis;
    bit gone;
    int dis_delay;
    int end_offset;
    bit with_free;
    bit passed;
  } conf_t;
  conf_t confs[$];
  bit conf_shown = 0;

  // Swap and overrun history
  logic [31:0] swap_frames[$];
  logic [31:0] ovr_frames[$];

  // The same frames as plk_ctx has seen them since its last reset
  logic [31:0] seen_swaps[$];
  logic [31:0] forced_swaps[$];
  logic [31:0] forced_ovrs[$];
  bit exact_flags = 0;
  logic [31:0] seen_ovrs[$];
  logic [63:0] cfg_table[1<<CHN_W];
  logic [7:0] epoch_table[1<<CHN_W];

  // Newest frame at the last disable pulse of each channel
  logic [31:0] dis_frame[NUM_CH];
  int passed_closes = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 60) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic bit after(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] d;
    d = a - b;
    return !d[31] && d != 0;
  endfunction

  function automatic bit not_after(input logic [31:0] a, input logic [31:0] b);
    return !after(a, b);
  endfunction

  function automatic logic [7:0] count_upto(ref logic [31:0] frames[$], input logic [31:0] f);
    int n;
    n = 0;
    foreach (frames[k]) if (not_after(frames[k], f)) n++;
    return 8'(n);
  endfunction

  // Earliest of the last four kept frames after the preamble start
  task automatic earliest_recent(ref logic [31:0] frames[$], input logic [31:0] pre, output bit hit,
                                 output logic [31:0] frame);
    int n;
    hit = 0;
    frame = '0;
    n = frames.size();
    for (int k = n - 1; k >= 0 && k >= n - 4; k--) begin
      if ((chz_frame_newest - frames[k]) < HOLD_FRAMES && after(frames[k], pre)) begin
        hit   = 1;
        frame = frames[k];
      end
    end
  endtask

  function automatic logic [63:0] ts_of(input logic [31:0] f);
    return 64'h0123_0000_0000_0000 + 64'(f) * 37;
  endfunction

  // First reason wins, applied in plk_pil, ring, disable order within a cycle
  task automatic note_end(input int serial, input int reason, input int cause,
                          input logic [31:0] frame);
    if (bursts[serial].closed || bursts[serial].reason_set) return;
    bursts[serial].reason_set = 1;
    bursts[serial].reason = reason;
    bursts[serial].cause = cause;
    bursts[serial].end_frame = frame;
    bursts[serial].reason_cycle = cycle;
  endtask

  task automatic schedule(input longint at, input int kind, input int serial, input int id,
                          input logic [31:0] frame, input int code, input logic [NUM_CH-1:0] mask);
    event_t ev;
    ev.cycle = at;
    ev.kind = kind;
    ev.serial = serial;
    ev.id = id;
    ev.frame = frame;
    ev.code = code;
    ev.mask = mask;
    events.push_back(ev);
  endtask

  // ---------------------------------------------------------------------
  // Monitor, runs on every rising edge with the values the DUT saw
  // ---------------------------------------------------------------------

  bit snap_seen = 0;
  logic [TOK_W-1:0] tag_tok_q[2];
  bit tag_pending_q[2];
  int tag_serial_q[2];

  always @(posedge clk) begin
    if (rst_n) begin : monitor
      bit acc;
      int tok_type;
      int tok_id;
      logic [31:0] tok_frame;
      logic [TOK_ARG_W-1:0] arg;
      acc = ctx_tok_valid && chz_tok_ready;

      // Active count reflects events up to the previous cycle
      check(int'(ctx_active_cnt) == allocated, $sformatf(
            "ctx_active_cnt %0d, expected %0d", ctx_active_cnt, allocated));

      // Presentation cycle of the token on the port
      if (ctx_tok_valid && (!prev_valid || prev_acc)) pres_cycle = cycle;
      prev_valid = ctx_tok_valid;
      prev_acc   = acc;

      // Tokens per frame-long window of 520 cycles
      if (acc) window_tokens++;
      if (cycle % 520 == 519) begin
        if (window_tokens > best_window) best_window = window_tokens;
        window_tokens = 0;
      end

      // Event pulses
      if (ctx_drop_evt) drops_seen++;
      if (ctx_abort_evt) aborts_seen++;
      if (ctx_ring_trunc_evt) truncs_seen++;

      // Confirmation handshake
      if (acq_conf_valid && ctx_conf_ready) begin
        conf_t cf;
        cf = confs.pop_front();
        conf_shown = 0;
        if (allocated == NUM_CTX) begin
          drops_expected++;
        end else begin
          burst_t b;
          b = '{default: 0};
          b.id = -1;
          b.ch = cf.ch;
          b.tsync = acq_conf_tsync_frame;
          b.tfrac = acq_conf_tsync_frac;
          b.freq = acq_conf_freq;
          b.metric = acq_conf_metric;
          b.pre = acq_conf_tsync_frame - PREAMBLE_FRAMES;
          b.conf_cycle = cycle;
          b.plan = cf.plan;
          b.race = cf.race;
          b.race_pil = cf.race_pil;
          b.race_dis = cf.race_dis;
          b.end_offset = cf.end_offset;
          b.expect_gone = cf.gone;
          if (cf.dis_delay > 0) begin
            logic [NUM_CH-1:0] mask;
            mask = '0;
            mask[cf.ch] = 1'b1;
            schedule(cycle + cf.dis_delay, EV_DIS, next_serial, -1, 0, 0, mask);
          end
          bursts[next_serial] = b;

          // A confirmation passed on by a disable, or taken while its channel is off, ends at
          // the channel's disable frame
          if (acq_conf_disabled || !reg_ch_enable[cf.ch]) begin
            note_end(next_serial, REASON_ABORTED, CAUSE_NONE,
                     reg_ch_disable[cf.ch] ? chz_frame_newest : dis_frame[cf.ch]);
            bursts[next_serial].noted_passed = 1;
          end
          check(pending.size() < 2, "at most two allocations in flight");
          pending.push_back(next_serial);
          open_count++;
          next_serial++;
          allocated++;
        end
      end

      // Snapshot request, the frame status is noted in the same cycle
      snap_seen = ctx_snap_req;
      if (ctx_snap_req) begin
        check(pending.size() != 0, "snapshot request without a confirmation");
        if (pending.size() != 0) begin
          burst_t b;
          b = bursts[pending[$]];
          check(int'(ctx_snap_ch) == b.ch, "snapshot channel");
          check(ctx_snap_frame == b.pre, $sformatf(
                "snapshot frame %h, expected %h", ctx_snap_frame, b.pre));
          b.cfg = cfg_table[b.ch];
          b.epoch = epoch_table[b.ch];
          b.first = b.tsync - (32 << b.cfg[CFG_RATE_LSB+:CFG_RATE_W]);
          b.noted = 1;
          b.newest_alloc = chz_frame_newest;
          earliest_recent(seen_swaps, b.pre, b.swap_valid_alloc, b.swap_alloc);
          b.swap_cnt_alloc = chz_swap_cnt;
          earliest_recent(seen_ovrs, b.pre, b.ovr_valid_alloc, b.ovr_alloc);
          b.ovr_cnt_alloc = chz_ovr_cnt;
          b.alloc_near_tick = (last_event_cycle == cycle);
          b.ref_swap_known = after(b.first, chz_frame_newest);
          b.ref_ovr_known = b.ref_swap_known;
          b.ref_swap = chz_swap_cnt;
          b.ref_ovr = chz_ovr_cnt;
          bursts[pending[$]] = b;
        end
      end

      // Tag reads, answered TAG_RD_LAT cycles later by the driver
      tag_pending_q[1] <= tag_pending_q[0];
      tag_tok_q[1] <= tag_tok_q[0];
      tag_serial_q[1] <= tag_serial_q[0];
      tag_pending_q[0] <= ctx_tag_rd_valid;
      tag_tok_q[0] <= ctx_tok;
      tag_serial_q[0] <= id_serial[ctx_tok[TOK_ID_LSB+:CTX_W]];
      if (ctx_tag_rd_valid) begin
        check(
            ctx_tok[TOK_TYPE_LSB+:TOK_TYPE_W] == TOK_DATA &&
                  ctx_tok[TOK_FRAME_LSB+:FRAME_W] == ctx_tag_rd_frame,
            "tag read names the DATA token being presented");
      end

      // Tag returns update the reference flag tracking
      if (chz_tag_rvalid && tag_pending_q[1]) begin
        int s;
        logic [31:0] f;
        s = tag_serial_q[1];
        f = tag_tok_q[1][TOK_FRAME_LSB+:FRAME_W];
        if (bursts.exists(s)) begin
          if (f == bursts[s].tsync) bursts[s].ts_got = 1;
          if (!bursts[s].ref_swap_known) begin
            bursts[s].ref_swap_known = 1;
            bursts[s].ref_swap = chz_tag_swap_cnt;
          end else if (!bursts[s].diff_swap && chz_tag_swap_cnt != bursts[s].ref_swap) begin
            bursts[s].diff_swap = 1;
            bursts[s].diff_swap_frame = f;
          end
          if (!bursts[s].ref_ovr_known) begin
            bursts[s].ref_ovr_known = 1;
            bursts[s].ref_ovr = chz_tag_ovr_cnt;
          end else if (!bursts[s].diff_ovr && chz_tag_ovr_cnt != bursts[s].ref_ovr) begin
            bursts[s].diff_ovr = 1;
            bursts[s].diff_ovr_frame = f;
          end
        end
      end

      // Accepted tokens
      if (acc) begin
        tok_type = int'(ctx_tok[TOK_TYPE_LSB+:TOK_TYPE_W]);
        tok_id = int'(ctx_tok[TOK_ID_LSB+:ID_W]);
        tok_frame = ctx_tok[TOK_FRAME_LSB+:FRAME_W];
        arg = ctx_tok[TOK_ARG_LSB+:TOK_ARG_W];
        case (tok_type)
          TOK_START: accept_start(tok_id, tok_frame, arg);
          TOK_DATA:  accept_data(tok_id, tok_frame);
          TOK_CLOSE: accept_close(tok_id, tok_frame, arg);
          default:   check(0, "token of type none");
        endcase
      end

      // Events driven in this cycle, in priority order
      if (pil_end_valid) begin
        int s;
        s = id_serial[pil_end_id[CTX_W-1:0]];
        note_end(s, (pil_end_code == END_COMPLETE) ? REASON_COMPLETE : REASON_TRUNCATED,
                 (pil_end_code == END_TRUNC_LOCK) ? CAUSE_LOCK : CAUSE_SYNC, pil_end_frame);
      end
      if (chz_lost_valid) begin
        int s;
        s = id_serial[chz_lost_id[CTX_W-1:0]];
        note_end(s, REASON_TRUNCATED, CAUSE_RING, chz_lost_frame);
        bursts[s].lost_seen  = 1;
        bursts[s].lost_cycle = cycle;
        bursts[s].lost_frame = chz_lost_frame;
      end
      if (reg_ch_disable != 0) begin
        foreach (bursts[s]) begin
          if (!bursts[s].closed && reg_ch_disable[bursts[s].ch]) begin
            note_end(s, REASON_ABORTED, CAUSE_NONE, chz_frame_newest);
          end
        end
        for (int c = 0; c < NUM_CH; c++) if (reg_ch_disable[c]) dis_frame[c] = chz_frame_newest;
      end
      if (out_free_valid) begin
        allocated--;
      end

      cycle = cycle + 1;
    end
  end

  // START token
  task automatic accept_start(input int id, input logic [31:0] frame,
                              input logic [TOK_ARG_W-1:0] arg);
    burst_t b;
    int serial;
    check(pending.size() != 0, "START without a confirmation");
    if (pending.size() == 0) return;
    serial = pending.pop_front();
    b = bursts[serial];
    b.id = id;
    b.started = 1;
    b.next = b.first;
    if (cycle - b.conf_cycle > start_latency) start_latency = int'(cycle - b.conf_cycle);
    if (ready_pct == 100) begin
      check(cycle - b.conf_cycle <= 12, $sformatf(
            "START accepted %0d cycles after its confirmation", cycle - b.conf_cycle));
    end
    check(int'(ctx_tok[TOK_CH_LSB+:CHN_W]) == b.ch, "START channel");
    check(frame == b.first, $sformatf("START frame %h, expected %h", frame, b.first));
    check(arg[ARG_CFG_LSB+:64] == b.cfg, "START configuration");
    check(arg[ARG_EPOCH_LSB+:8] == b.epoch, "START epoch");
    check(arg[ARG_TFRAC_LSB+:8] == b.tfrac, "START t_sync fraction");
    check(arg[ARG_FREQ_LSB+:32] == b.freq, "START frequency");
    check(arg[ARG_METRIC_LSB+:16] == b.metric, "START metric");
    check(arg[ARG_TSYNC_LSB+:32] == b.tsync, "START t_sync frame");

    // Choose the end report and the losses for this burst
    b.plan_end = b.first + ((b.end_offset >= 0) ? b.end_offset : $urandom_range(0, 60));
    if (b.plan != PLAN_NONE) b.plan = $urandom_range(PLAN_COMPLETE, PLAN_LOCK);
    if ($urandom_range(0, 99) < lose_pct || b.race) begin
      b.lose_en = 1;
      b.lose_frame = b.first + $urandom_range(0, 40);
    end
    bursts[serial] = b;
    id_serial[id]  = serial;
  endtask

  // DATA token
  task automatic accept_data(input int id, input logic [31:0] frame);
    int s;
    s = id_serial[id];
    check(bursts[s].started && !bursts[s].closed, "DATA of a running context");
    check(frame == bursts[s].next, $sformatf(
          "ctx %0d DATA frame %h, expected %h", id, frame, bursts[s].next));
    check(chz_frame_any && not_after(frame, chz_frame_newest), $sformatf(
          "DATA frame %h not ahead of the newest frame", frame));
    if (bursts[s].reason_set && pres_cycle >= bursts[s].reason_cycle + 6) begin
      check(not_after(frame, bursts[s].end_frame), $sformatf(
            "ctx %0d DATA frame %h after end frame %h", id, frame, bursts[s].end_frame));
    end
    if (bursts[s].lost_seen && pres_cycle >= bursts[s].lost_cycle + 6) begin
      check(0, $sformatf("ctx %0d DATA frame %h after a ring loss", id, frame));
    end
    bursts[s].next = frame + 1;
    bursts[s].data_count++;

    // Report a planned loss, otherwise plan the end report
    if (bursts[s].lose_en && frame == bursts[s].lose_frame) begin
      schedule(cycle + 4, EV_LOST, s, id, frame, 0, '0);
      if (bursts[s].race) begin
        if (bursts[s].race_pil != 99) begin
          schedule(cycle + 4 + bursts[s].race_pil, EV_PIL, s, id, frame - 1, END_TRUNC_LOCK, '0);
        end
        if (bursts[s].race_dis != 99) begin
          logic [NUM_CH-1:0] mask;
          mask = '0;
          mask[bursts[s].ch] = 1'b1;
          schedule(cycle + 4 + bursts[s].race_dis, EV_DIS, s, id, 0, 0, mask);
        end
      end
    end else if (bursts[s].plan != PLAN_NONE && frame == bursts[s].plan_end) begin
      schedule(cycle + $urandom_range(20, 150), EV_PIL, s, id, frame,
               (bursts[s].plan == PLAN_COMPLETE) ? END_COMPLETE :
               (bursts[s].plan == PLAN_SYNC) ? END_TRUNC_SYNC : END_TRUNC_LOCK,
               '0);
    end
  endtask

  // CLOSE token against the termination rules
  task automatic accept_close(input int id, input logic [31:0] frame,
                              input logic [TOK_ARG_W-1:0] arg);
    int s;
    burst_t b;
    logic [7:0] status;
    bit ts_valid;
    bit crossed;
    bit overrun;
    bit exact_crossed;
    bit exact_overrun;
    s = id_serial[id];
    b = bursts[s];
    status = arg[ARG_STATUS_LSB+:8];
    check(b.started && !b.closed, "CLOSE of a running context");
    // A context whose next frame has left the ring ends there
    if (!b.reason_set && status[1:0] == REASON_TRUNCATED && status[3:2] == CAUSE_RING &&
        frame == b.next && ((chz_frame_newest - frame) > RING_DEPTH - 2)) begin
      bursts[s].reason_set = 1;
      bursts[s].reason = REASON_TRUNCATED;
      bursts[s].cause = CAUSE_RING;
      bursts[s].end_frame = frame;
      b = bursts[s];
    end
    check(b.reason_set, $sformatf("ctx %0d CLOSE without an end reason", id));
    check(frame == b.end_frame, $sformatf(
          "ctx %0d CLOSE frame %h, expected %h", id, frame, b.end_frame));
    check(int'(status[1:0]) == b.reason, $sformatf(
          "ctx %0d reason %0d, expected %0d", id, status[1:0], b.reason));
    check(int'(status[3:2]) == b.cause, $sformatf(
          "ctx %0d cause %0d, expected %0d", id, status[3:2], b.cause));
    check(status[7] == 1'b0, "reserved status bit");
    check(arg[TOK_ARG_W-1:ARG_TS_LSB+64] == '0, "close argument above the timestamp");
    if (b.expect_gone) begin
      check(
          b.data_count == 0 && b.reason == REASON_TRUNCATED && b.cause == CAUSE_RING &&
                frame == b.first,
          "burst whose first frame had left the ring");
    end

    // Timestamp
    ts_valid = b.ts_got && not_after(b.tsync, b.end_frame) &&
        !(b.lost_seen && b.lost_frame == b.tsync);
    check(status[ST_TS_VALID_BIT] == ts_valid, $sformatf(
          "ctx %0d ts_valid %0d, expected %0d", id, status[ST_TS_VALID_BIT], ts_valid));
    check(arg[ARG_TS_LSB+:64] == (ts_valid ? ts_of(b.tsync) : 64'd0), "close timestamp");

    // Flags, unless a swap or overrun landed while the close was built
    crossed = (b.swap_valid_alloc && after(b.swap_alloc, b.pre) &&
               not_after(b.swap_alloc, b.end_frame)) ||
        (chz_swap_frame_valid && after(chz_swap_frame, b.pre) &&
         not_after(chz_swap_frame, b.end_frame)) ||
        (b.diff_swap && not_after(b.diff_swap_frame, b.end_frame) &&
         !(b.lost_seen && b.diff_swap_frame == b.lost_frame));
    overrun = (b.ovr_valid_alloc && after(b.ovr_alloc, b.pre) && not_after(b.ovr_alloc, b.end_frame)
        ) || (chz_ovr_frame_valid && after(chz_ovr_frame, b.pre) &&
              not_after(chz_ovr_frame, b.end_frame)) ||
        (b.diff_ovr && not_after(b.diff_ovr_frame, b.end_frame) &&
         !(b.lost_seen && b.diff_ovr_frame == b.lost_frame));
    if (cycle - last_event_cycle > 40 && !b.alloc_near_tick) begin
      flags_checked++;
      if (status[ST_CROSSED_BIT] != crossed || status[ST_OVERRUN_BIT] != overrun) begin
        $display(
            "  flags of ctx %0d: P %h D %h N %h E %h alloc %0d/%h close %0d/%h diff %0d/%h lost %0d",
            id, b.pre, b.first, b.newest_alloc, b.end_frame, b.swap_valid_alloc, b.swap_alloc,
            chz_swap_frame_valid, chz_swap_frame, b.diff_swap, b.diff_swap_frame, b.lost_seen);
        foreach (swap_frames[k]) $display("        swap at %h", swap_frames[k]);
      end
      check(status[ST_CROSSED_BIT] == crossed, $sformatf(
            "ctx %0d crossed %0d, expected %0d", id, status[ST_CROSSED_BIT], crossed));
      check(status[ST_OVERRUN_BIT] == overrun, $sformatf(
            "ctx %0d overrun %0d, expected %0d", id, status[ST_OVERRUN_BIT], overrun));
    end else begin
      flags_skipped++;
    end

    // Exact spans for the report
    exact_crossed = 0;
    foreach (swap_frames[k]) begin
      if (after(swap_frames[k], b.pre) && not_after(swap_frames[k], b.end_frame)) exact_crossed = 1;
    end
    exact_overrun = 0;
    foreach (ovr_frames[k]) begin
      if (after(ovr_frames[k], b.pre) && not_after(ovr_frames[k], b.end_frame)) exact_overrun = 1;
    end
    if (exact_flags) begin
      $display("  ctx %0d closed at frame %h with crossed %0d and overrun %0d", id, frame,
               status[ST_CROSSED_BIT], status[ST_OVERRUN_BIT]);
      check(status[ST_CROSSED_BIT] == exact_crossed && status[ST_OVERRUN_BIT] == exact_overrun,
            $sformatf(
            "ctx %0d flags %0d%0d, exact span %0d%0d",
            id,
            status[ST_CROSSED_BIT],
            status[ST_OVERRUN_BIT],
            exact_crossed,
            exact_overrun
            ));
    end
    if (exact_crossed != crossed || exact_overrun != overrun) begin
      inexact_flags++;
      if (inexact_flags < 5) begin
        $display("  note: ctx %0d flags %0d%0d, exact span %0d%0d, P %h D %h N %h E %h lost %0d",
                 id, crossed, overrun, exact_crossed, exact_overrun, b.pre, b.first,
                 b.newest_alloc, b.end_frame, b.lost_seen);
        foreach (ovr_frames[k]) begin
          if (after(ovr_frames[k], b.pre - 100) && not_after(ovr_frames[k], b.newest_alloc + 10))
            $display("        overrun at %h", ovr_frames[k]);
        end
        foreach (swap_frames[k]) begin
          if (after(swap_frames[k], b.pre - 100) && not_after(swap_frames[k], b.newest_alloc + 10))
            $display("        swap at %h", swap_frames[k]);
        end
      end
    end
    if (crossed) crossed_seen++;
    if (overrun) overrun_seen++;

    if (b.reason == REASON_ABORTED) aborts_expected++;
    if (b.noted_passed) passed_closes++;
    if (b.reason == REASON_TRUNCATED && b.cause == CAUSE_RING) truncs_expected++;
    b.closed  = 1;
    bursts[s] = b;
    closes++;
    open_count--;
    if (closes % 200 == 0) $display("  %0d bursts closed", closes);
    schedule(cycle + $urandom_range(1, free_delay_max), EV_FREE, s, id, 0, 0, '0);
  endtask

  // ---------------------------------------------------------------------
  // Driver, sets the inputs for the next rising edge
  // ---------------------------------------------------------------------

  always @(negedge clk) begin
    if (rst_n) begin : driver
      int kept;
      event_t rest[$];
      bit pil_busy;
      bit lost_busy;
      bit free_busy;
      bit free_due;
      logic [NUM_CH-1:0] dis_mask;
      logic [NUM_CH-1:0] random_mask;
      rest.delete();
      pil_end_valid  <= 1'b0;
      chz_lost_valid <= 1'b0;
      reg_ch_disable <= '0;
      out_free_valid <= 1'b0;
      chz_frame_tick <= 1'b0;
      chz_tag_rvalid <= 1'b0;

      // Frame source, swaps and overruns
      if (cycle % frame_period == 0) begin
        logic [31:0] f;
        f = chz_frame_newest + 1;
        chz_frame_newest <= f;
        chz_frame_any <= 1'b1;
        chz_frame_tick <= 1'b1;
        last_tick_cycle = cycle;
        if ($urandom_range(
                0, 999
            ) < swap_pct || (forced_swaps.size() != 0 && forced_swaps[0] == f)) begin
          if (forced_swaps.size() != 0 && forced_swaps[0] == f) void'(forced_swaps.pop_front());
          last_event_cycle = cycle;
          swap_frames.push_back(f);
          seen_swaps.push_back(f);
          chz_swap_frame <= f;
          chz_swap_frame_valid <= 1'b1;
        end else if (chz_swap_frame_valid && (f - chz_swap_frame) >= HOLD_FRAMES) begin
          chz_swap_frame_valid <= 1'b0;
        end
        if ($urandom_range(
                0, 999
            ) < ovr_pct || (forced_ovrs.size() != 0 && forced_ovrs[0] == f)) begin
          if (forced_ovrs.size() != 0 && forced_ovrs[0] == f) void'(forced_ovrs.pop_front());
          last_event_cycle = cycle;
          ovr_frames.push_back(f);
          seen_ovrs.push_back(f);
          chz_ovr_frame <= f;
          chz_ovr_frame_valid <= 1'b1;
        end else if (chz_ovr_frame_valid && (f - chz_ovr_frame) >= HOLD_FRAMES) begin
          chz_ovr_frame_valid <= 1'b0;
        end
        chz_swap_cnt <= count_upto(swap_frames, f);
        chz_ovr_cnt  <= count_upto(ovr_frames, f);
      end

      // Hold a confirmation marked for a free until a free is driven with it
      free_due = 0;
      foreach (events[k]) if (events[k].kind == EV_FREE && events[k].cycle <= cycle) free_due = 1;

      // Confirmation source
      if (confs.size() != 0 && (!confs[0].with_free || free_due || conf_shown)) begin
        conf_shown = 1;
        acq_conf_valid <= 1'b1;
        acq_conf_ch <= CHN_W'(confs[0].ch);
        acq_conf_tsync_frame <= confs[0].tsync;
        acq_conf_disabled <= confs[0].passed;
        if (confs[0].dis_delay == 0 && ctx_conf_ready) begin
          logic [NUM_CH-1:0] mask;
          mask = '0;
          mask[confs[0].ch] = 1'b1;
          reg_ch_disable <= mask;
        end
      end else begin
        acq_conf_valid <= 1'b0;
        acq_conf_disabled <= 1'($urandom);
      end
      if (!(acq_conf_valid && !ctx_conf_ready)) begin
        acq_conf_tsync_frac <= 8'($urandom);
        acq_conf_freq <= $urandom;
        acq_conf_metric <= 16'($urandom);
      end

      // Snapshot data in the cycle after the request
      if (snap_seen) begin
        reg_snap_cfg   <= cfg_table[ctx_snap_ch];
        reg_snap_epoch <= epoch_table[ctx_snap_ch];
      end else begin
        reg_snap_cfg   <= {$urandom, $urandom};
        reg_snap_epoch <= 8'($urandom);
      end

      // Tag returns
      if (tag_pending_q[1]) begin
        logic [31:0] f;
        int s;
        f = tag_tok_q[1][TOK_FRAME_LSB+:FRAME_W];
        s = tag_serial_q[1];
        chz_tag_rvalid <= 1'b1;
        if (bursts.exists(s) && bursts[s].lose_en && bursts[s].lose_frame == f) begin
          chz_tag_ts <= {$urandom, $urandom};
          chz_tag_swap_cnt <= 8'($urandom);
          chz_tag_ovr_cnt <= 8'($urandom);
        end else begin
          chz_tag_ts <= ts_of(f);
          chz_tag_swap_cnt <= count_upto(swap_frames, f);
          chz_tag_ovr_cnt <= count_upto(ovr_frames, f);
        end
      end

      chz_tok_ready <= ($urandom_range(1, 100) <= ready_pct);

      // Random disables
      random_mask = '0;
      if (dis_ppm != 0 && $urandom_range(0, 999_999) < dis_ppm) begin
        random_mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
        if ($urandom_range(0, 3) == 0) random_mask[$urandom_range(0, NUM_CH-1)] = 1'b1;
        reg_ch_disable <= random_mask;
      end

      // Scheduled events due in the next cycle, one of each kind per cycle
      pil_busy  = 0;
      lost_busy = 0;
      free_busy = 0;
      dis_mask  = '0;
      foreach (events[k]) begin
        event_t ev;
        ev = events[k];
        if (ev.cycle > cycle) begin
          rest.push_back(ev);
          continue;
        end
        case (ev.kind)
          EV_PIL: begin
            if (pil_busy) begin
              rest.push_back(ev);
            end else if (!bursts[ev.serial].closed) begin
              pil_busy = 1;
              pil_end_valid <= 1'b1;
              pil_end_id <= ID_W'(ev.id);
              pil_end_frame <= ev.frame;
              pil_end_code <= END_CODE_W'(ev.code);
            end
          end
          EV_LOST: begin
            if (lost_busy) begin
              rest.push_back(ev);
            end else begin
              lost_busy = 1;
              chz_lost_valid <= 1'b1;
              chz_lost_id <= ID_W'(ev.id);
              chz_lost_frame <= ev.frame;
            end
          end
          EV_DIS: dis_mask |= ev.mask;
          default: begin
            if (free_busy) begin
              rest.push_back(ev);
            end else begin
              free_busy = 1;
              out_free_valid <= 1'b1;
              out_free_id <= ID_W'(ev.id);
            end
          end
        endcase
      end
      if (dis_mask != 0) reg_ch_disable <= dis_mask | random_mask;
      events = rest;
    end
  end

  // ---------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic add_conf(input int ch, input logic [31:0] tsync, input int plan,
                          input int dis_delay = -1, input bit gone = 0, input bit race = 0,
                          input int race_pil = 99, input int race_dis = 99,
                          input int end_offset = -1, input bit with_free = 0,
                          input bit passed = 0);
    conf_t cf;
    cf.ch = ch;
    cf.tsync = tsync;
    cf.plan = plan;
    cf.race = race;
    cf.race_pil = race_pil;
    cf.race_dis = race_dis;
    cf.gone = gone;
    cf.dis_delay = dis_delay;
    cf.end_offset = end_offset;
    cf.with_free = with_free;
    cf.passed = passed;
    confs.push_back(cf);
  endtask


  // Wait until every burst is closed and freed
  task automatic settle(input int limit, input string what);
    int waited;
    waited = 0;
    while ((open_count != 0 || confs.size() != 0 || events.size() != 0 || allocated != 0) &&
           waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(open_count == 0 && allocated == 0, {what, ": every burst closed and freed"});
    if (open_count != 0) begin
      foreach (bursts[s]) begin
        if (!bursts[s].closed) begin
          $display("  open: serial %0d id %0d ch %0d started %0d reason %0d next %h end %h", s,
                   bursts[s].id, bursts[s].ch, bursts[s].started, bursts[s].reason_set,
                   bursts[s].next, bursts[s].end_frame);
        end
      end
    end
  endtask

  // Reset the DUT alone with bursts in flight and forget them
  task automatic mid_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    acq_conf_valid <= 1'b0;
    pil_end_valid  <= 1'b0;
    chz_lost_valid <= 1'b0;
    chz_tag_rvalid <= 1'b0;
    reg_ch_disable <= '0;
    out_free_valid <= 1'b0;
    tag_pending_q[0] = 0;
    tag_pending_q[1] = 0;
    snap_seen = 0;
    seen_swaps.delete();
    seen_ovrs.delete();
    if (chz_swap_frame_valid) seen_swaps.push_back(chz_swap_frame);
    if (chz_ovr_frame_valid) seen_ovrs.push_back(chz_ovr_frame);
    confs.delete();
    conf_shown = 0;
    events.delete();
    pending.delete();
    bursts.delete();
    for (int k = 0; k < NUM_CTX; k++) id_serial[k] = -1;
    allocated  = 0;
    open_count = 0;
    prev_valid = 0;
    repeat (4) begin
      @(posedge clk);
      check(!ctx_tok_valid && !ctx_conf_ready && !ctx_tag_rd_valid && !ctx_snap_req,
            "no transfer offered in reset");
      check(ctx_active_cnt == 0, "no context allocated in reset");
    end
    @(negedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic logic [31:0] recent(input int back);
    return chz_frame_newest - back;
  endfunction

  // Disable every channel in the next cycle
  task automatic disable_all();
    schedule(cycle + 1, EV_DIS, -1, -1, 0, 0, '1);
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($urandom(seed));
    for (int c = 0; c < (1 << CHN_W); c++) begin
      cfg_table[c]   = {$urandom, $urandom};
      epoch_table[c] = 8'($urandom);
    end
    for (int k = 0; k < NUM_CTX; k++) id_serial[k] = -1;
    $display("tb_ctx: NUM_CTX=%0d NUM_CH=%0d RING_DEPTH=%0d seed %0d", NUM_CTX, NUM_CH, RING_DEPTH,
             SEED);

    // Start close to the frame index wrap with a full ring
    chz_frame_newest = 32'hFFFF_FA00;
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    frame_period = 1;
    wait_cycles(1200);
    frame_period = (NUM_CTX > 16) ? 256 : 64;

    $display("single burst, complete");
    add_conf(3, recent(10), PLAN_COMPLETE);
    settle(50000, "single burst");

    $display("every context busy, two bursts dropped");
    for (int k = 0; k < NUM_CTX + 2; k++) add_conf(k % NUM_CH, recent(k % 20), PLAN_NONE);
    while (confs.size() != 0) wait_cycles(1);
    wait_cycles(20);
    check(drops_seen == 2 && drops_expected == 2, $sformatf(
          "drops seen %0d, expected %0d", drops_seen, drops_expected));
    check(int'(ctx_active_cnt) == NUM_CTX, "all contexts allocated");
    disable_all();
    settle(100000, "drop");

    $display("disable in the cycles after a confirmation");
    for (int delay = 0; delay < 12; delay++) begin
      add_conf(5, recent(-300 + delay), PLAN_NONE, delay);
      settle(20000, "disable before the first data frame");
      add_conf(6, recent(2 + delay), PLAN_NONE, delay);
      settle(20000, "disable during the backlog");
    end
    add_conf(7, recent(4), PLAN_NONE, 40);
    settle(20000, "disable after the first DATA token");

    $display("burst whose first frame has left the ring");
    add_conf(7, recent(RING_DEPTH + 76), PLAN_NONE, -1, 1);
    settle(20000, "ring truncation");
    check(truncs_seen == truncs_expected && truncs_seen >= 1, "ring truncation counted");

    $display("end reasons racing in the same and adjacent cycles");
    for (int dp = -2; dp <= 2; dp++) begin
      for (int dd = -2; dd <= 3; dd++) begin
        add_conf(dp + 2, recent(5), PLAN_NONE, -1, 0, 1, dp, (dd == 3) ? 99 : dd);
      end
    end
    settle(200000, "races");

    $display("swap in a preamble, two swaps three frames apart, overruns inside and after a burst");
    exact_flags = 1;
    begin
      logic [31:0] base;
      int period;
      period = frame_period;

      // Age out every earlier event first
      frame_period = 1;
      wait_cycles(HOLD_FRAMES + 100);
      frame_period = period;
      base = chz_frame_newest;
      forced_swaps.push_back(base + 3);
      wait_cycles(frame_period * 12);
      add_conf(1, base + 10, PLAN_COMPLETE, -1, 0, 0, 99, 99, 300);
      settle(200000, "swap in the preamble");

      base = chz_frame_newest;
      add_conf(2, base - 2, PLAN_COMPLETE, -1, 0, 0, 99, 99, 400);
      forced_swaps.push_back(base + 4);
      forced_swaps.push_back(base + 7);
      forced_ovrs.push_back(base + 9);
      settle(200000, "two swaps inside a burst");

      frame_period = 1;
      wait_cycles(HOLD_FRAMES + 100);
      frame_period = period;
      base = chz_frame_newest;
      add_conf(3, base + 10 + (32 << cfg_table[3][CFG_RATE_LSB+:CFG_RATE_W]), PLAN_COMPLETE, -1, 0,
               0, 99, 99, 32);
      forced_ovrs.push_back(base + 42);
      forced_swaps.push_back(base + 43);
      settle(200000, "overrun at the end frame, swap just after it");
    end
    exact_flags = 0;

    $display("context freed and reused at once");
    free_delay_max = 1;
    for (int k = 0; k < NUM_CTX + 24; k++) add_conf(k % NUM_CH, recent(1), PLAN_COMPLETE);
    settle(400000, "reuse");
    free_delay_max = 40;

    $display("frees in the cycles of allocations");
    free_delay_max = 3;
    for (int k = 0; k < 4 * NUM_CTX; k++) add_conf(k % NUM_CH, recent(2), PLAN_NONE, 2 + k % 7);
    settle(400000, "frees during allocations");
    free_delay_max = 40;

    // Acquisition passes a held confirmation on after the sweep that finds its channel disabled,
    // with the channel still off or already on again, and a confirmation released just before the
    // disable arrives while the channel is off. Each ends at the stamped disable frame, with DATA
    // tokens up to it when its first data frame lies at or before it.
    $display("confirmations passed on by a disable and confirmations on a disabled channel");
    for (int k = 0; k < 4; k++) begin
      int ch;
      ch = 9 + k;
      schedule(cycle + 2, EV_DIS, -1, -1, 0, 0, NUM_CH'(1) << ch);
      reg_ch_enable[ch] <= 1'b0;
      wait_cycles(frame_period * (3 + k));
      if (k >= 2) reg_ch_enable[ch] <= 1'b1;
      add_conf(ch, recent(40 + 20 * k), PLAN_NONE, -1, 0, 0, 99, 99, -1, 0, 1);
      add_conf(ch, recent(-300), PLAN_NONE, -1, 0, 0, 99, 99, -1, 0, 1);
      if (k < 2) add_conf(ch, recent(30), PLAN_NONE);
      settle(100000, "confirmation passed on by a disable");
      reg_ch_enable[ch] <= 1'b1;
      wait_cycles(2);
    end
    add_conf(4, recent(20), PLAN_NONE, 0, 0, 0, 99, 99, -1, 0, 1);
    settle(20000, "passed confirmation with a disable pulse in its cycle");
    check(passed_closes == 11, $sformatf("%0d closes of passed confirmations, expected 11",
                                         passed_closes));

    $display("random traffic with backpressure, disables, swaps, overruns and losses");
    ready_pct = 60;
    dis_ppm   = 400;
    swap_pct  = 4;
    ovr_pct   = 6;
    lose_pct  = 10;
    for (int k = 0; k < 250; k++) begin
      int back;
      back = $urandom_range(0, 40);
      if ($urandom_range(0, 9) == 0) back = -$urandom_range(1, 300);
      add_conf($urandom_range(0, NUM_CH - 1), recent(back), ($urandom_range(0, 99
               ) < plan_none_pct) ? PLAN_NONE : PLAN_COMPLETE);
      wait_cycles($urandom_range(0, 2000));
    end
    dis_ppm = 0;
    disable_all();
    settle(400000, "random");

    $display("reset in the middle of traffic, confirmation in the first cycle after it");
    ready_pct = 100;
    for (int k = 0; k < NUM_CTX / 2; k++) add_conf(k, recent(k), PLAN_COMPLETE);
    wait_cycles(300);
    mid_reset();
    add_conf(2, recent(4), PLAN_COMPLETE);
    settle(100000, "after reset");

    // The run of confirmations above meets no free, because the first NUM_CTX fill the pool and
    // the rest are dropped long before the first close. Here every other confirmation waits for the
    // next free and is driven in its cycle.
    $display("confirmations in the cycles of frees");
    for (int k = 0; k < 6; k++) begin
      add_conf(k % NUM_CH, recent(2), PLAN_NONE, 4);
      add_conf((k + 3) % NUM_CH, recent(2), PLAN_NONE, 4, 0, 0, 99, 99, -1, 1);
    end
    settle(100000, "confirmations in the cycles of frees");

    check(drops_seen == drops_expected, $sformatf(
          "drops seen %0d, expected %0d", drops_seen, drops_expected));
    check(aborts_seen == aborts_expected, $sformatf(
          "aborts seen %0d, expected %0d", aborts_seen, aborts_expected));
    check(truncs_seen == truncs_expected, $sformatf(
          "ring truncations seen %0d, expected %0d", truncs_seen, truncs_expected));
    $display("tb_ctx: %0d bursts closed, %0d drops, %0d aborts, %0d ring truncations", closes,
             drops_seen, aborts_seen, truncs_seen);
    $display("tb_ctx: %0d closes of confirmations passed on by a disable or taken while disabled",
             passed_closes);
    $display("tb_ctx: flags checked on %0d closes, skipped on %0d, %0d differ from the exact span",
             flags_checked, flags_skipped, inexact_flags);
    $display("tb_ctx: %0d closes with crossed, %0d with overrun", crossed_seen, overrun_seen);
    $display("tb_ctx: longest confirmation to START acceptance %0d cycles", start_latency);
    $display("tb_ctx: most tokens accepted in a 520-cycle window %0d", best_window);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_ctx failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(WATCHDOG * 10);
    $display("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_ctx watchdog");
  end

endmodule
