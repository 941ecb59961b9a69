// Acquisition candidate table

module plk_acq_cand (
    clk,
    rst_n,
    reg_ch_enable,
    reg_acq_pre_thresh,
    reg_acq_det_thresh,
    reg_acq_conf_thresh,
    sweep_grid,
    bank_ready,
    scan_start,
    scan_bank,
    scan_ku,
    scan_kd,
    scan_done,
    scan_mu,
    scan_kp,
    scan_cu,
    scan_kq,
    scan_cd,
    scan_group_k,
    scan_group_cell,
    scan_up_pow,
    scan_up_cell,
    scan_up_z,
    scan_up_y,
    scan_dn_pow,
    scan_up_outer,
    scan_dn_outer,
    channel_done,
    hold_wen,
    hold_waddr,
    hold_wdata,
    held,
    flush,
    free_valid,
    free_index
);

  /* verilator lint_off UNUSEDPARAM */
  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  // The shared headers define more constants than one unit uses
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KW = ACQ_AW - 1;
  localparam PW = 36;
  localparam CW = 38;
  localparam QW = 42;
  localparam ZW = 19;
  localparam HW = 4 * ZW;
  localparam SW = 46;
  localparam POWER_W = 44;
  localparam HOLD_W = FRAME_W + TFRAC_W + FREQ_W + METRIC_W + POWER_W + 1;
  localparam LAG = 2 * CHIRP_N / ACQ_N;
  // At L = 1 the history also keeps the pair sums of the window
  localparam HIST_W = (LAG == 1) ? 2 * HW : LAG * HW;
  localparam PAIR_SUMS = (LAG == 1) ? 1'b1 : 1'b0;
  localparam [2:0] PHASE_LAST = (LAG == 1) ? 3'd4 : 3'd2;
  localparam ENTRIES = 2 * NUM_CH;

  // Rows beyond the entries are never used, and keep the RAM as deep as one macro
  localparam TABLE_ROWS = (ENTRIES < 128) ? 128 : ENTRIES;
  localparam TABLE_AW = $clog2(TABLE_ROWS);
  localparam integer AGE_WINDOWS = 20 * CHIRP_N / ACQ_N + 2;
  localparam [5:0] AGE_LIMIT = AGE_WINDOWS[5:0];
  localparam [5:0] COUNT_LIMIT = 6'd63;
  localparam [5:0] LAG_COUNT = LAG[5:0];
  localparam [5:0] DET_WINDOWS = LAG_COUNT + 6'd2;
  localparam [2:0] LAG_WINDOWS = LAG[2:0];
  localparam [3:0] LEVEL_LOW = 4'd3;
  localparam [3:0] LEVEL_CROSS = 4'd5;
  localparam [CH_W-1:0] LAST_CH = NUM_CH[CH_W-1:0] - 1'b1;

  // Row layout
  localparam KU_LSB = 0;
  localparam AGE_LSB = KU_LSB + KW;
  localparam CNT_LSB = AGE_LSB + 6;
  localparam Q_LSB = CNT_LSB + 6;
  localparam ZU_LSB = Q_LSB + 4 * QW;
  localparam PUP_LSB = ZU_LSB + QW;
  localparam MUP_LSB = PUP_LSB + CW;
  localparam HIST_LSB = MUP_LSB + PW;
  localparam SRE_LSB = HIST_LSB + HIST_W;
  localparam SIM_LSB = SRE_LSB + SW;
  localparam RC_LSB = SIM_LSB + SW;
  localparam KD_LSB = RC_LSB + FRAME_W;
  localparam R_LSB = KD_LSB + KW;
  localparam ZD_LSB = R_LSB + 4 * QW;
  localparam UE_LSB = ZD_LSB + QW;
  localparam DE_LSB = UE_LSB + 2 * QW;
  localparam KC_LSB = DE_LSB + 2 * QW;
  localparam ROW_W = KC_LSB + 3;

  // Entry states
  localparam [2:0] EN_FREE = 3'd0;
  localparam [2:0] EN_OPEN = 3'd1;
  localparam [2:0] EN_DET = 3'd2;
  localparam [2:0] EN_CONF = 3'd3;
  localparam [2:0] EN_HELD = 3'd4;
  localparam [2:0] EN_CROSSED = 3'd5;

  // Sequencer states
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_READ0 = 5'd1;
  localparam [4:0] ST_READ1 = 5'd2;
  localparam [4:0] ST_READ2 = 5'd3;
  localparam [4:0] ST_SCAN = 5'd4;
  localparam [4:0] ST_LOAD = 5'd5;
  localparam [4:0] ST_CROSS = 5'd6;
  localparam [4:0] ST_START_TEST = 5'd7;
  localparam [4:0] ST_START_WAIT = 5'd8;
  localparam [4:0] ST_START_SET = 5'd9;
  localparam [4:0] ST_ACC = 5'd10;
  localparam [4:0] ST_PHASE = 5'd11;
  localparam [4:0] ST_DETECT = 5'd12;
  localparam [4:0] ST_CONF = 5'd13;
  localparam [4:0] ST_CONF_TEST = 5'd14;
  localparam [4:0] ST_RESOLVE = 5'd15;
  localparam [4:0] ST_STORE = 5'd16;
  localparam [4:0] ST_OPEN = 5'd17;
  localparam [4:0] ST_PLACE = 5'd18;
  localparam [4:0] ST_WRITE0 = 5'd19;
  localparam [4:0] ST_WRITE1 = 5'd20;
  localparam [4:0] ST_DONE = 5'd21;
  localparam [4:0] ST_WAIT = 5'd22;
  localparam [4:0] ST_BACK_SUM = 5'd23;
  localparam [4:0] ST_BACK_TEST = 5'd24;
  localparam [4:0] ST_GROUP = 5'd25;
  localparam [4:0] ST_GROUP_END = 5'd26;
  localparam [4:0] ST_GROUP_TEST = 5'd27;
  localparam [4:0] ST_GROUP_WAIT = 5'd28;
  localparam [4:0] ST_LOUD = 5'd29;
  localparam [4:0] ST_RESTART = 5'd30;
  localparam [4:0] ST_RESTART_PREV = 5'd31;
  localparam GROUPS = 16;
  localparam CHIRP_AW = $clog2(CHIRP_N);
  localparam [KW-1:0] PEAK_APART = 8;

  // Sweep constants as offsets below the grid frame
  localparam [FRAME_W-1:0] CENTRE_BACK = ACQ_HOP - 1;
  localparam [FRAME_W-1:0] LIMIT_BACK = 2 * CHIRP_N - 1 - ACQ_HOP;
  localparam [FRAME_W-1:0] CUR_BACK = CENTRE_BACK + 3 * ACQ_N / 16 + 4 * (ACQ_N / 8);
  localparam [FRAME_W-1:0] PREV_BACK = CUR_BACK + ACQ_HOP;

  input clk;
  input rst_n;
  input [NUM_CH-1:0] reg_ch_enable;
  input [THR_W-1:0] reg_acq_pre_thresh;
  input [THR_W-1:0] reg_acq_det_thresh;
  input [THR_W-1:0] reg_acq_conf_thresh;
  input [FRAME_W-1:0] sweep_grid;
  input [1:0] bank_ready;
  output reg scan_start;
  output scan_bank;
  output [2*KW-1:0] scan_ku;
  output [2*KW-1:0] scan_kd;
  input scan_done;
  input [PW-1:0] scan_mu;
  input [KW-1:0] scan_kp;
  input [CW-1:0] scan_cu;
  input [KW-1:0] scan_kq;
  input [CW-1:0] scan_cd;
  input [GROUPS*KW-1:0] scan_group_k;
  input [GROUPS*CW-1:0] scan_group_cell;
  input [8*PW-1:0] scan_up_pow;
  input [2*CW-1:0] scan_up_cell;
  input [8*ZW-1:0] scan_up_z;
  input [8*ZW-1:0] scan_up_y;
  input [8*PW-1:0] scan_dn_pow;
  input [4*(PW+1)-1:0] scan_up_outer;
  input [4*(PW+1)-1:0] scan_dn_outer;
  output reg channel_done;
  output reg hold_wen;
  output reg [CH_W:0] hold_waddr;
  output reg [HOLD_W-1:0] hold_wdata;
  output [ENTRIES-1:0] held;
  output reg [NUM_CH-1:0] flush;
  input free_valid;
  input [CH_W:0] free_index;

  reg [4:0] state;
  reg [4:0] state_after_test;
  reg [CH_W-1:0] ch;
  reg [ROW_W-1:0] row[0:1];
  reg [2:0] ent_state[0:ENTRIES-1];
  reg slot;
  reg enabled;

  // Restart tests against the up peak
  reg loud;
  reg [1:0] stronger;
  reg signed [CW+1:0] before_excess;

  // Sweep constants
  reg [FRAME_W-1:0] centre;
  reg [FRAME_W-1:0] conf_limit;
  reg [FRAME_W-1:0] cur_base;
  reg [FRAME_W-1:0] prev_base;

  // Channels whose enable has been low since the sweep last processed them
  reg [NUM_CH-1:0] dropped;

  // Working copy of one entry
  reg [2:0] w_state;
  reg [KW-1:0] w_ku;
  reg [5:0] w_age;
  reg [5:0] w_cnt;
  reg [QW-1:0] w_q[0:3];
  reg [QW-1:0] w_zu;
  reg [CW-1:0] w_pup;
  reg [PW-1:0] w_mup;
  reg [HIST_W-1:0] w_hist;
  reg signed [SW-1:0] w_sre;
  reg signed [SW-1:0] w_sim;
  reg [FRAME_W-1:0] w_rc;
  reg [KW-1:0] w_kd;
  reg [QW-1:0] w_r[0:3];
  reg [QW-1:0] w_zd;
  reg [QW-1:0] w_ue[0:1];
  reg [QW-1:0] w_de[0:1];
  reg [CW-1:0] down_cell;
  reg [2:0] w_kc;

  // Down bin search among the group peaks
  reg [4:0] group;
  reg [GROUPS-1:0] group_loud;
  reg pick_valid;
  reg pick_loud;
  reg [KW-1:0] pick_k;
  reg [CW-1:0] pick_cell;
  reg [KW-1:0] best_k;
  reg [KW-1:0] best_dist;

  wire [ROW_W-1:0] row_cur = row[slot];

  // Down bin predicted from the up bin and the coarse start, one frame per M/N bins
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CHIRP_AW+ACQ_AW-1:0] start_scaled = {{ACQ_AW{1'b0}}, w_rc[CHIRP_AW-1:0]} << ACQ_AW;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KW-1:0] down_guess = w_ku + start_scaled[CHIRP_AW+KW-1:CHIRP_AW];
  wire [KW-1:0] pick_dist = fold_distance(pick_k, down_guess);
  wire [KW-1:0] kq_dist = fold_distance(scan_kq, down_guess);
  wire [KW-1:0] pick_kq_dist = fold_distance(pick_k, scan_kq);
  wire pick_strong = ({1'b0, pick_cell, 1'b0} >= {2'b00, scan_cd});
  wire pick_apart = (pick_kq_dist > PEAK_APART);
  wire [ROW_W-1:0] row_rdata;
  wire [ROW_W-1:0] row_packed;

  // Table RAM, two rows per channel
  plk_ram_1r1w #(
      .WIDTH(ROW_W),
      .DEPTH(TABLE_ROWS)
  ) u_table (
      .clk  (clk),
      .wen  ((state == ST_WRITE0) | (state == ST_WRITE1)),
      .waddr({{(TABLE_AW - CH_W - 1) {1'b0}}, ch, state == ST_WRITE1}),
      .wdata(state == ST_WRITE1 ? row[1] : row[0]),
      .ren  ((state == ST_READ0) | (state == ST_READ1)),
      .raddr({{(TABLE_AW - CH_W - 1) {1'b0}}, ch, state == ST_READ1}),
      .rdata(row_rdata)
  );

  assign scan_bank = ch[0];
  assign scan_ku   = {row[1][KU_LSB+:KW], row[0][KU_LSB+:KW]};
  assign scan_kd   = {row[1][KD_LSB+:KW], row[0][KD_LSB+:KW]};

  genvar index;
  generate
    for (index = 0; index < ENTRIES; index = index + 1) begin : g_held
      assign held[index] = (ent_state[index] == EN_HELD);
    end
  endgenerate

  // Window values of the current entry
  wire [PW-1:0] mu = scan_mu;
  wire [CW-1:0] pu = scan_up_cell[slot*CW+:CW];
  wire [HW-1:0] z_now = scan_up_z[slot*HW+:HW];
  wire [HW-1:0] z_old = w_hist[(LAG-1)*HW+:HW];
  wire [HW-1:0] y_now = scan_up_y[slot*HW+:HW];
  wire [HW-1:0] y_old = w_hist[HIST_W-HW+:HW];
  wire [QW+1:0] q_sum = {2'b00, w_q[0]} + {2'b00, w_q[1]} + {2'b00, w_q[2]} + {2'b00, w_q[3]};
  wire [QW+1:0] r_sum = {2'b00, w_r[0]} + {2'b00, w_r[1]} + {2'b00, w_r[2]} + {2'b00, w_r[3]};
  wire signed [QW+3:0] full_level = $signed({2'b00, q_sum}) - $signed({2'b00, w_zu, 2'b00});
  wire signed [CW+1:0] prev_excess = $signed({2'b00, w_pup}) - $signed({2'b00, w_mup, 2'b00});
  wire signed [CW+1:0] cur_excess = $signed({2'b00, pu}) - $signed({2'b00, mu, 2'b00});
  wire signed [CW+1:0] peak_excess = $signed({2'b00, scan_cu}) - $signed({2'b00, mu, 2'b00});
  wire [FRAME_W-1:0] end_gap = conf_limit - w_rc;
  wire last_window = ~end_gap[FRAME_W-1] & (|end_gap) & (w_kc >= LAG_WINDOWS);

  // Down cell at kd
  wire [CW-1:0] down_pair_lo = {2'b00, scan_dn_pow[(slot*4)*PW+:PW]} +
      {2'b00, scan_dn_pow[(slot*4+1)*PW+:PW]};
  wire [CW-1:0] down_pair_hi = {2'b00, scan_dn_pow[(slot*4+2)*PW+:PW]} +
      {2'b00, scan_dn_pow[(slot*4+3)*PW+:PW]};

  // Product compare unit
  reg cmp_valid_in;
  reg [47:0] cmp_a;
  reg [15:0] cmp_b;
  reg [47:0] cmp_c;
  reg [15:0] cmp_d;
  reg [1:0] cmp_tag_in;
  wire cmp_valid;
  wire cmp_ge;
  wire [1:0] cmp_tag;
  reg [4:0] issued;
  reg [4:0] returned;
  reg [3:0] level_prev;
  reg [3:0] level_cur;
  reg test_pass;

  plk_acq_mulcmp #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .TAG_W(2)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cmp_valid_in),
      .in_a(cmp_a),
      .in_b(cmp_b),
      .in_c(cmp_c),
      .in_d(cmp_d),
      .in_tag(cmp_tag_in),
      .out_valid(cmp_valid),
      .out_ge(cmp_ge),
      .out_tag(cmp_tag)
  );

  // Level tests of the previous and the crossing window
  wire [3:0] level_step = {1'b0, issued[2:0]} + 1'b1;
  wire [9:0] level_odd = {5'd0, level_step, 1'b0} - 10'd1;
  wire [9:0] level_square = level_odd * level_odd;
  wire [15:0] level_weight = {6'd0, level_square};
  wire level_of_cur = issued[3];
  wire [47:0] level_a = level_of_cur ? {{(48 - CW - 2) {cur_excess[CW+1]}}, cur_excess} :
      {{(48 - CW - 2) {prev_excess[CW+1]}}, prev_excess};

  // At one window per chirp the single up run of the crossing window reads high, so its count
  // stops at LEVEL_CROSS. A crossing window without up-chirp came one window late, and then the
  // previous window holds that run and is capped in the wait state, once both counts are final.
  wire cur_capped = (LAG == 1) & (level_cur == LEVEL_CROSS);
  wire prev_capped = (LAG == 1) & (level_cur == 4'd0) & (level_prev > LEVEL_CROSS);

  // Down-chirp start estimates from the two level counts
  wire prev_ok = (level_prev >= LEVEL_LOW) & (level_prev != 4'd8);
  wire cur_ok = (level_cur >= LEVEL_LOW) & (level_cur != 4'd8);
  wire cross_ok = (LAG == 1) | (level_cur <= LEVEL_CROSS);
  wire [FRAME_W-1:0] eighth = ACQ_N / 8;
  wire [FRAME_W-1:0] late_back = 13 * ACQ_N / 16 + CHIRP_N / 4;
  wire [FRAME_W-1:0] est_prev = prev_base + {{(FRAME_W - 4) {1'b0}}, level_prev} * eighth;
  wire [FRAME_W-1:0] est_cur = cur_base + {{(FRAME_W - 4) {1'b0}}, level_cur} * eighth;
  wire [FRAME_W-1:0] est_gap = est_cur - est_prev;
  wire [FRAME_W-1:0] est_mean = est_prev + {est_gap[FRAME_W-1], est_gap[FRAME_W-1:1]};

  // Phase products against the window one chirp earlier
  reg signed [2*ZW-1:0] prod[0:3];
  reg [2:0] phase_step;

  // Odd steps take the high half, and steps from 2 on take the pair sums
  wire prod_hi = phase_step[0];
  wire prod_sum = PAIR_SUMS & (phase_step[2] | phase_step[1]);
  wire [HW-1:0] pair_now = prod_sum ? y_now : z_now;
  wire [HW-1:0] pair_old = prod_sum ? y_old : z_old;
  wire signed [ZW-1:0] z_i = prod_hi ? pair_now[2*ZW+:ZW] : pair_now[0+:ZW];
  wire signed [ZW-1:0] z_q = prod_hi ? pair_now[3*ZW+:ZW] : pair_now[ZW+:ZW];
  wire signed [ZW-1:0] o_i = prod_hi ? pair_old[2*ZW+:ZW] : pair_old[0+:ZW];
  wire signed [ZW-1:0] o_q = prod_hi ? pair_old[3*ZW+:ZW] : pair_old[ZW+:ZW];

  // Newest difference enters slot 0
  wire [HIST_W-1:0] hist_pushed;
  generate
    if (LAG > 1) begin : g_hist
      assign hist_pushed = {w_hist[0+:(LAG-1)*HW], z_now};
    end else begin : g_hist_one
      assign hist_pushed = {y_now, z_now};
    end
  endgenerate

  // Resolution
  reg resolve_start;
  wire resolve_done;
  wire resolve_keep;
  wire [FRAME_W-1:0] resolve_frame;
  wire [TFRAC_W-1:0] resolve_frac;
  wire [FREQ_W-1:0] resolve_freq;
  wire [METRIC_W-1:0] resolve_metric;
  wire [POWER_W-1:0] resolve_power;
  wire resolve_balanced;

  plk_acq_resolve #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_resolve (
      .clk(clk),
      .rst_n(rst_n),
      .start(resolve_start),
      .in_ku(w_ku),
      .in_kd(w_kd),
      .in_q({w_q[3], w_q[2], w_q[1], w_q[0]}),
      .in_r({w_r[3], w_r[2], w_r[1], w_r[0]}),
      .in_rc(w_rc),
      .in_s_re(w_sre),
      .in_s_im(w_sim),
      .in_zd(w_zd),
      .in_count(w_cnt),
      .in_windows(w_kc),
      .in_zu(w_zu),
      .in_ue({w_ue[1], w_ue[0]}),
      .in_de({w_de[1], w_de[0]}),
      .done(resolve_done),
      .keep(resolve_keep),
      .out_frame(resolve_frame),
      .out_frac(resolve_frac),
      .out_freq(resolve_freq),
      .out_metric(resolve_metric),
      .out_power(resolve_power),
      .out_balanced(resolve_balanced)
  );

  // Pack the working copy
  genvar part;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_pack
      assign row_packed[Q_LSB+part*QW+:QW] = w_q[part];
      assign row_packed[R_LSB+part*QW+:QW] = w_r[part];
    end
  endgenerate
  assign row_packed[KU_LSB+:KW] = w_ku;
  assign row_packed[AGE_LSB+:6] = w_age;
  assign row_packed[CNT_LSB+:6] = w_cnt;
  assign row_packed[ZU_LSB+:QW] = w_zu;
  assign row_packed[PUP_LSB+:CW] = w_pup;
  assign row_packed[MUP_LSB+:PW] = w_mup;
  assign row_packed[HIST_LSB+:HIST_W] = w_hist;
  assign row_packed[SRE_LSB+:SW] = w_sre;
  assign row_packed[SIM_LSB+:SW] = w_sim;
  assign row_packed[RC_LSB+:FRAME_W] = w_rc;
  assign row_packed[KD_LSB+:KW] = w_kd;
  assign row_packed[ZD_LSB+:QW] = w_zd;
  assign row_packed[UE_LSB+:QW] = w_ue[0];
  assign row_packed[UE_LSB+QW+:QW] = w_ue[1];
  assign row_packed[DE_LSB+:QW] = w_de[0];
  assign row_packed[DE_LSB+QW+:QW] = w_de[1];
  assign row_packed[KC_LSB+:3] = w_kc;

  // Renewing, restarting and opening on the up peak
  wire [KW-1:0] dist0 = fold_distance(row[0][KU_LSB+:KW], scan_kp);
  wire [KW-1:0] dist1 = fold_distance(row[1][KU_LSB+:KW], scan_kp);
  wire [2:0] state0 = ent_state[{ch, 1'b0}];
  wire [2:0] state1 = ent_state[{ch, 1'b1}];
  wire near0 = (state0 != EN_FREE) & (dist0 <= 8);
  wire near1 = (state1 != EN_FREE) & (dist1 <= 8);
  wire active0 = near0 & ((state0 == EN_OPEN) | (state0 == EN_DET));
  wire active1 = near1 & ((state1 == EN_OPEN) | (state1 == EN_DET));
  wire restart0 = active0 & (((state0 == EN_OPEN) & (dist0 >= 2)) | stronger[0]);
  wire restart1 = active1 & (((state1 == EN_OPEN) & (dist1 >= 2)) | stronger[1]);
  wire open_any = ~near0 & ~near1;
  wire age_older = row[1][AGE_LSB+:6] > row[0][AGE_LSB+:6];
  wire open_slot = (state0 == EN_FREE) ? 1'b0 : (state1 == EN_FREE) ? 1'b1 :
      (state0 == EN_OPEN && state1 == EN_OPEN) ? age_older : (state1 == EN_OPEN);
  wire open_room = (state0 == EN_FREE) | (state1 == EN_FREE) | (state0 == EN_OPEN) |
      (state1 == EN_OPEN);

  function [KW-1:0] fold_distance;
    input [KW-1:0] bin_a;
    input [KW-1:0] bin_b;
    reg [KW-1:0] above;
    reg [KW-1:0] below;
    begin
      above = bin_a - bin_b;
      below = bin_b - bin_a;
      fold_distance = (above < below) ? above : below;
    end
  endfunction

  function [ROW_W-1:0] fresh_row;
    input [KW-1:0] bin;
    input [5:0] age;
    begin
      fresh_row = {ROW_W{1'b0}};
      fresh_row[KU_LSB+:KW] = bin;
      fresh_row[AGE_LSB+:6] = age;
    end
  endfunction

  integer clear_index;
  integer part_index;

  // Lag sweep_grid a cycle, safe as every sweep reads a whole window before its first scan
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      centre <= {FRAME_W{1'b0}};
      conf_limit <= {FRAME_W{1'b0}};
      cur_base <= {FRAME_W{1'b0}};
      prev_base <= {FRAME_W{1'b0}};
    end else begin
      centre <= sweep_grid - CENTRE_BACK;
      conf_limit <= sweep_grid - LIMIT_BACK;
      cur_base <= sweep_grid - CUR_BACK;
      prev_base <= sweep_grid - PREV_BACK;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      state_after_test <= ST_IDLE;
      ch <= {CH_W{1'b0}};
      slot <= 1'b0;
      enabled <= 1'b0;
      loud <= 1'b0;
      stronger <= 2'b00;
      before_excess <= {(CW + 2) {1'b0}};
      dropped <= {NUM_CH{1'b0}};
      flush <= {NUM_CH{1'b0}};
      scan_start <= 1'b0;
      channel_done <= 1'b0;
      hold_wen <= 1'b0;
      hold_waddr <= {(CH_W + 1) {1'b0}};
      hold_wdata <= {HOLD_W{1'b0}};
      cmp_valid_in <= 1'b0;
      cmp_a <= 48'd0;
      cmp_b <= 16'd0;
      cmp_c <= 48'd0;
      cmp_d <= 16'd0;
      cmp_tag_in <= 2'd0;
      issued <= 5'd0;
      returned <= 5'd0;
      level_prev <= 4'd0;
      level_cur <= 4'd0;
      test_pass <= 1'b0;
      phase_step <= 3'd0;
      resolve_start <= 1'b0;
      w_state <= EN_FREE;
      down_cell <= {CW{1'b0}};
      w_kc <= 3'd0;
      group <= 5'd0;
      group_loud <= {GROUPS{1'b0}};
      pick_valid <= 1'b0;
      pick_loud <= 1'b0;
      pick_k <= {KW{1'b0}};
      pick_cell <= {CW{1'b0}};
      best_k <= {KW{1'b0}};
      best_dist <= {KW{1'b0}};
      w_ku <= {KW{1'b0}};
      w_age <= 6'd0;
      w_cnt <= 6'd0;
      w_zu <= {QW{1'b0}};
      w_pup <= {CW{1'b0}};
      w_mup <= {PW{1'b0}};
      w_hist <= {HIST_W{1'b0}};
      w_sre <= {SW{1'b0}};
      w_sim <= {SW{1'b0}};
      w_rc <= {FRAME_W{1'b0}};
      w_kd <= {KW{1'b0}};
      w_zd <= {QW{1'b0}};
      w_ue[0] <= {QW{1'b0}};
      w_ue[1] <= {QW{1'b0}};
      w_de[0] <= {QW{1'b0}};
      w_de[1] <= {QW{1'b0}};
      for (clear_index = 0; clear_index < ENTRIES; clear_index = clear_index + 1) begin
        ent_state[clear_index] <= EN_FREE;
      end
      row[0] <= {ROW_W{1'b0}};
      row[1] <= {ROW_W{1'b0}};
      for (part_index = 0; part_index < 4; part_index = part_index + 1) begin
        w_q[part_index]  <= {QW{1'b0}};
        w_r[part_index]  <= {QW{1'b0}};
        prod[part_index] <= {(2 * ZW) {1'b0}};
      end
    end else begin
      scan_start <= 1'b0;
      channel_done <= 1'b0;
      hold_wen <= 1'b0;
      cmp_valid_in <= 1'b0;
      resolve_start <= 1'b0;

      // Collect compare results
      if (cmp_valid) begin
        returned  <= returned + 1'b1;
        test_pass <= cmp_ge;
        if (cmp_ge && cmp_tag[1] && !cur_capped) level_cur <= level_cur + 1'b1;
        if (cmp_ge && cmp_tag[0]) level_prev <= level_prev + 1'b1;
        if (state == ST_GROUP_TEST || state == ST_GROUP_WAIT) group_loud[returned[3:0]] <= cmp_ge;
        if (state == ST_WAIT && state_after_test == ST_LOAD) loud <= cmp_ge;
        if (state == ST_WAIT && state_after_test == ST_RESTART_PREV) stronger[slot] <= cmp_ge;
        if (state == ST_WAIT && state_after_test == ST_STORE && cmp_ge) stronger[slot] <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (bank_ready[ch[0]]) state <= ST_READ0;
        end
        ST_READ0: state <= ST_READ1;
        ST_READ1: begin
          row[0] <= row_rdata;
          state  <= ST_READ2;
        end
        ST_READ2: begin
          row[1] <= row_rdata;
          scan_start <= 1'b1;
          state <= ST_SCAN;
        end
        ST_SCAN: begin
          if (scan_done) begin
            slot <= 1'b0;
            enabled <= reg_ch_enable[ch];
            flush[ch] <= ~reg_ch_enable[ch] | dropped[ch];
            dropped[ch] <= 1'b0;
            state <= ST_LOUD;
          end
        end

        // Loud up peak, four times the opening threshold
        ST_LOUD: begin
          cmp_valid_in <= 1'b1;
          cmp_a <= {10'd0, scan_cu};
          cmp_b <= 16'd4;
          cmp_c <= {12'd0, mu};
          cmp_d <= reg_acq_pre_thresh;
          cmp_tag_in <= 2'd0;
          state_after_test <= ST_LOAD;
          state <= ST_WAIT;
        end

        // Load one entry and age it
        ST_LOAD: begin
          stronger[slot] <= 1'b0;
          w_state <= ent_state[{ch, slot}];
          w_ku <= row_cur[KU_LSB+:KW];
          w_age <= row_cur[AGE_LSB+:6] + 1'b1;
          w_cnt <= row_cur[CNT_LSB+:6];
          for (part_index = 0; part_index < 4; part_index = part_index + 1) begin
            w_q[part_index] <= row_cur[Q_LSB+part_index*QW+:QW];
            w_r[part_index] <= row_cur[R_LSB+part_index*QW+:QW];
          end
          w_zu <= row_cur[ZU_LSB+:QW];
          w_pup <= row_cur[PUP_LSB+:CW];
          w_mup <= row_cur[MUP_LSB+:PW];
          w_hist <= row_cur[HIST_LSB+:HIST_W];
          w_sre <= row_cur[SRE_LSB+:SW];
          w_sim <= row_cur[SIM_LSB+:SW];
          w_rc <= row_cur[RC_LSB+:FRAME_W];
          w_kd <= row_cur[KD_LSB+:KW];
          w_zd <= row_cur[ZD_LSB+:QW];
          w_ue[0] <= row_cur[UE_LSB+:QW];
          w_ue[1] <= row_cur[UE_LSB+QW+:QW];
          w_de[0] <= row_cur[DE_LSB+:QW];
          w_de[1] <= row_cur[DE_LSB+QW+:QW];
          w_kc <= row_cur[KC_LSB+:3];
          if (!enabled || ent_state[{ch, slot}] == EN_FREE || ent_state[{ch, slot}] == EN_HELD) begin
            state <= ST_STORE;
          end else if (ent_state[{ch, slot}] == EN_DET) begin
            // Crossing test
            cmp_valid_in <= 1'b1;
            cmp_a <= {10'd0, scan_cd};
            cmp_b <= 16'd16;
            cmp_c <= {12'd0, mu};
            cmp_d <= reg_acq_pre_thresh;
            cmp_tag_in <= 2'd0;
            state_after_test <= ST_CROSS;
            state <= ST_WAIT;
          end else if (ent_state[{ch, slot}] == EN_CONF) begin
            state <= ST_CONF;
          end else if (ent_state[{ch, slot}] == EN_CROSSED) begin
            state <= ST_BACK_SUM;
          end else begin
            state <= ST_ACC;
          end
        end
        ST_WAIT: begin
          if (cmp_valid) state <= state_after_test;
        end

        // Fall back to DETECTED if the window after the crossing still holds more up than down
        ST_BACK_SUM: begin
          down_cell <= down_pair_lo + down_pair_hi;
          state <= ST_BACK_TEST;
        end
        ST_BACK_TEST: begin
          if (pu >= down_cell) begin
            w_hist  <= {HIST_W{1'b0}};
            w_state <= EN_DET;
            state   <= ST_ACC;
          end else begin
            w_state <= EN_CONF;
            state   <= ST_CONF;
          end
        end
        ST_CROSS: begin
          if (test_pass && scan_cd > pu) begin
            issued <= 5'd0;
            returned <= 5'd0;
            level_prev <= 4'd0;
            level_cur <= 4'd0;
            state <= ST_START_TEST;
          end else begin
            state <= ST_ACC;
          end
        end

        // Sixteen level tests, eight per window
        ST_START_TEST: begin
          cmp_valid_in <= 1'b1;
          cmp_a <= level_a;
          cmp_b <= {4'd0, w_cnt, 6'd0} << 2;
          cmp_c <= {{(48 - QW - 4) {full_level[QW+3]}}, full_level};
          cmp_d <= level_weight;
          cmp_tag_in <= {level_of_cur, ~level_of_cur};
          issued <= issued + 1'b1;
          if (issued == 5'd15) state <= ST_START_WAIT;
        end
        ST_START_WAIT: begin
          if (returned == 5'd16) begin
            if (prev_capped) level_prev <= LEVEL_CROSS;
            state <= ST_START_SET;
          end
        end
        ST_START_SET: begin
          if (cross_ok) begin
            w_rc <= (prev_ok && cur_ok) ? est_mean : prev_ok ? est_prev : cur_ok ? est_cur :
                (level_prev < LEVEL_LOW) ? centre - late_back : centre - ACQ_HOP / 2;
            issued <= 5'd0;
            returned <= 5'd0;
            best_k <= scan_kq;
            state <= (LAG_COUNT == 6'd1) ? ST_GROUP_END : ST_GROUP_TEST;
          end else begin
            state <= ST_ACC;
          end
        end

        // Test every group peak against the pre-threshold
        ST_GROUP_TEST: begin
          cmp_valid_in <= 1'b1;
          cmp_a <= {10'd0, scan_group_cell[issued[3:0]*CW+:CW]};
          cmp_b <= 16'd16;
          cmp_c <= {12'd0, mu};
          cmp_d <= reg_acq_pre_thresh;
          cmp_tag_in <= 2'd0;
          issued <= issued + 1'b1;
          if (issued == 5'd15) state <= ST_GROUP_WAIT;
        end
        ST_GROUP_WAIT: begin
          group <= 5'd0;
          pick_valid <= 1'b0;
          if (returned == 5'd16) state <= ST_GROUP;
        end

        // Of the strong group peaks apart from kq, take the one nearest the predicted down bin
        ST_GROUP: begin
          if (!group[4]) begin
            pick_k <= scan_group_k[group[3:0]*KW+:KW];
            pick_cell <= scan_group_cell[group[3:0]*CW+:CW];
            pick_loud <= group_loud[group[3:0]];
            group <= group + 1'b1;
          end else begin
            state <= ST_GROUP_END;
          end
          pick_valid <= ~group[4];
          if (group == 5'd0) best_dist <= kq_dist;
          if (pick_valid && pick_loud && pick_strong && pick_apart && pick_dist < best_dist) begin
            best_k <= pick_k;
            best_dist <= pick_dist;
          end
        end
        ST_GROUP_END: begin
          w_kd <= best_k;
          w_state <= EN_CROSSED;
          state <= ST_STORE;
        end

        // Accumulate an up window
        ST_ACC: begin
          for (part_index = 0; part_index < 4; part_index = part_index + 1) begin
            w_q[part_index] <= w_q[part_index] + {{(QW - PW) {1'b0}}, scan_up_pow[(slot*4+part_index)*PW+:PW]};
          end
          w_zu <= w_zu + {{(QW - PW) {1'b0}}, mu};
          w_ue[0] <= w_ue[0] + {{(QW - PW - 1) {1'b0}}, scan_up_outer[(slot*2)*(PW+1)+:PW+1]};
          w_ue[1] <= w_ue[1] + {{(QW - PW - 1) {1'b0}}, scan_up_outer[(slot*2+1)*(PW+1)+:PW+1]};
          w_cnt <= w_cnt + 1'b1;
          w_pup <= pu;
          w_mup <= mu;
          before_excess <= prev_excess;
          phase_step <= 3'd0;
          state <= (w_cnt >= LAG_COUNT) ? ST_PHASE : ST_DETECT;
          if (w_cnt < LAG_COUNT) w_hist <= hist_pushed;
        end
        ST_PHASE: begin
          phase_step <= phase_step + 1'b1;
          prod[0] <= z_i * o_i;
          prod[1] <= z_q * o_q;
          prod[2] <= z_q * o_i;
          prod[3] <= z_i * o_q;
          if (phase_step != 3'd0) begin
            w_sre <= w_sre + {{(SW - 2 * ZW) {prod[0][2*ZW-1]}}, prod[0]} +
                {{(SW - 2 * ZW) {prod[1][2*ZW-1]}}, prod[1]};
            w_sim <= w_sim + {{(SW - 2 * ZW) {prod[2][2*ZW-1]}}, prod[2]} -
                {{(SW - 2 * ZW) {prod[3][2*ZW-1]}}, prod[3]};
          end
          if (phase_step == PHASE_LAST) begin
            w_hist <= hist_pushed;
            state  <= ST_DETECT;
          end
        end
        ST_DETECT: begin
          if (w_state == EN_OPEN && w_cnt >= DET_WINDOWS) begin
            cmp_valid_in <= 1'b1;
            cmp_a <= {4'd0, q_sum};
            cmp_b <= 16'd16;
            cmp_c <= {6'd0, w_zu};
            cmp_d <= reg_acq_det_thresh;
            cmp_tag_in <= 2'd0;
            state_after_test <= ST_PLACE;
            state <= ST_WAIT;
          end else begin
            test_pass <= 1'b0;
            state <= ST_PLACE;
          end
        end
        ST_PLACE: begin
          if (w_age >= AGE_LIMIT || w_cnt == COUNT_LIMIT) w_state <= EN_FREE;
          else if (w_state == EN_OPEN && test_pass) w_state <= EN_DET;
          state <= ST_RESTART;
        end

        // Compare the peak's excess with the mean excess the entry holds
        ST_RESTART: begin
          if (w_state == EN_OPEN || w_state == EN_DET) begin
            cmp_valid_in <= 1'b1;
            cmp_a <= {{(48 - CW - 2) {peak_excess[CW+1]}}, peak_excess};
            cmp_b <= {10'd0, w_cnt};
            cmp_c <= {{(48 - QW - 4) {full_level[QW+3]}}, full_level};
            cmp_d <= 16'd4;
            cmp_tag_in <= 2'd0;
            state_after_test <= ST_RESTART_PREV;
            state <= ST_WAIT;
          end else begin
            state <= ST_STORE;
          end
        end

        // Compare a loud peak with the entry's window before this one
        ST_RESTART_PREV: begin
          if (loud && w_cnt >= 6'd2) begin
            cmp_valid_in <= 1'b1;
            cmp_a <= {{(48 - CW - 2) {peak_excess[CW+1]}}, peak_excess};
            cmp_b <= 16'd1;
            cmp_c <= {{(48 - CW - 2) {before_excess[CW+1]}}, before_excess};
            cmp_d <= 16'd4;
            cmp_tag_in <= 2'd0;
            state_after_test <= ST_STORE;
            state <= ST_WAIT;
          end else begin
            state <= ST_STORE;
          end
        end

        // Accumulate a confirmation window
        ST_CONF: begin
          for (part_index = 0; part_index < 4; part_index = part_index + 1) begin
            w_r[part_index] <= w_r[part_index] +
                {{(QW - PW) {1'b0}}, scan_dn_pow[(slot*4+part_index)*PW+:PW]};
          end
          w_zd <= w_zd + {{(QW - PW) {1'b0}}, mu};
          if (w_kc != 3'd7) w_kc <= w_kc + 1'b1;
          w_de[0] <= w_de[0] + {{(QW - PW - 1) {1'b0}}, scan_dn_outer[(slot*2)*(PW+1)+:PW+1]};
          w_de[1] <= w_de[1] + {{(QW - PW - 1) {1'b0}}, scan_dn_outer[(slot*2+1)*(PW+1)+:PW+1]};
          state   <= ST_CONF_TEST;
        end
        ST_CONF_TEST: begin
          if (last_window) begin
            cmp_valid_in <= 1'b1;
            cmp_a <= {4'd0, r_sum};
            cmp_b <= 16'd16;
            cmp_c <= {6'd0, w_zd};
            cmp_d <= reg_acq_conf_thresh;
            cmp_tag_in <= 2'd0;
            state_after_test <= ST_RESOLVE;
            state <= ST_WAIT;
          end else begin
            state <= ST_STORE;
          end
        end
        ST_RESOLVE: begin
          if (!test_pass) begin
            w_state <= EN_FREE;
            state   <= ST_STORE;
          end else if (resolve_done) begin
            w_state <= resolve_keep ? EN_HELD : EN_FREE;
            hold_wen <= resolve_keep;
            hold_waddr <= {ch, slot};
            hold_wdata <= {
              resolve_balanced,
              resolve_power,
              resolve_metric,
              resolve_freq,
              resolve_frac,
              resolve_frame
            };
            state <= ST_STORE;
          end else if (!resolve_start && w_state == EN_CONF) begin
            resolve_start <= 1'b1;
            w_state <= EN_HELD;
          end
        end

        // Write the entry back
        ST_STORE: begin
          row[slot] <= row_packed;
          if (enabled) ent_state[{ch, slot}] <= w_state;
          if (slot) begin
            if (enabled) begin
              cmp_valid_in <= 1'b1;
              cmp_a <= {10'd0, scan_cu};
              cmp_b <= 16'd16;
              cmp_c <= {12'd0, mu};
              cmp_d <= reg_acq_pre_thresh;
              cmp_tag_in <= 2'd0;
              state_after_test <= ST_OPEN;
              state <= ST_WAIT;
            end else begin
              state <= ST_WRITE0;
            end
          end else begin
            slot  <= 1'b1;
            state <= ST_LOAD;
          end
        end

        // Renew or restart the entries near the up peak, or open one
        ST_OPEN: begin
          if (test_pass) begin
            // Only a loud peak renews the age, so that a weak steady tone near bin 0 of a
            // quiet channel cannot hold an entry past its age limit.
            if (restart0) begin
              row[0] <= fresh_row(scan_kp, loud ? 6'd0 : row[0][AGE_LSB+:6]);
              ent_state[{ch, 1'b0}] <= EN_OPEN;
            end else if (active0 && loud) begin
              row[0][AGE_LSB+:6] <= 6'd0;
            end
            if (restart1) begin
              row[1] <= fresh_row(scan_kp, loud ? 6'd0 : row[1][AGE_LSB+:6]);
              ent_state[{ch, 1'b1}] <= EN_OPEN;
            end else if (active1 && loud) begin
              row[1][AGE_LSB+:6] <= 6'd0;
            end
            if (open_any && open_room) begin
              if (open_slot) begin
                row[1] <= fresh_row(scan_kp, 6'd0);
                ent_state[{ch, 1'b1}] <= EN_OPEN;
              end else begin
                row[0] <= fresh_row(scan_kp, 6'd0);
                ent_state[{ch, 1'b0}] <= EN_OPEN;
              end
            end
          end
          state <= ST_WRITE0;
        end
        ST_WRITE0: state <= ST_WRITE1;
        ST_WRITE1: state <= ST_DONE;
        default: begin
          channel_done <= 1'b1;
          ch <= (ch == LAST_CH) ? {CH_W{1'b0}} : ch + 1'b1;
          state <= ST_IDLE;
        end
      endcase

      // Free released entries and the unconfirmed entries of disabled channels
      // A held entry outlives a disable, because its burst is already on air, and the release
      // passes it on after the sweep that finds the channel disabled. The entry being stored
      // is cleared a cycle later, so that one that turns HELD as the disable lands is kept.
      if (free_valid) ent_state[free_index] <= EN_FREE;
      for (clear_index = 0; clear_index < ENTRIES; clear_index = clear_index + 1) begin
        if (!reg_ch_enable[clear_index/2] && ent_state[clear_index] != EN_HELD &&
            !(state == ST_STORE && {ch, slot} == clear_index[CH_W:0])) begin
          ent_state[clear_index] <= EN_FREE;
        end
      end

      // Note every disable until the channel is processed
      for (clear_index = 0; clear_index < NUM_CH; clear_index = clear_index + 1) begin
        if (!reg_ch_enable[clear_index]) dropped[clear_index] <= 1'b1;
      end
    end
  end

endmodule
