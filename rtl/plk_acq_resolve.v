// Acquisition time and frequency resolution

module plk_acq_resolve (
    clk,
    rst_n,
    start,
    in_ku,
    in_kd,
    in_q,
    in_r,
    in_rc,
    in_s_re,
    in_s_im,
    in_zd,
    in_count,
    in_windows,
    in_zu,
    in_ue,
    in_de,
    done,
    keep,
    out_frame,
    out_frac,
    out_freq,
    out_metric,
    out_power,
    out_balanced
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
  localparam QW = 42;
  localparam VW = QW + 3;
  localparam EW = 56;
  localparam SW = 46;
  localparam CHIRP_LOG = $clog2(CHIRP_N);
  localparam S0_W = CHIRP_LOG + 8;
  localparam [31:0] OWN_LIMIT = 32'h4800_0000;
  // At ACQ_N 1024 the one confirmation window can put the down halves in the wrong order, so
  // peaks count as split from a power ratio of 4 there, with the noise of the sums taken out
  localparam WIDE_SPLIT = (ACQ_N == 1024);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SUMS = 4'd1;
  localparam [3:0] ST_TEST = 4'd2;
  localparam [3:0] ST_WAIT = 4'd3;
  localparam [3:0] ST_PLACE = 4'd4;
  localparam [3:0] ST_SPLIT = 4'd5;
  localparam [3:0] ST_COARSE = 4'd6;
  localparam [3:0] ST_ALIAS = 4'd7;
  localparam [3:0] ST_NORM = 4'd8;
  localparam [3:0] ST_ANGLE = 4'd9;
  localparam [3:0] ST_FINE = 4'd10;
  localparam [3:0] ST_DONE = 4'd11;
  localparam [3:0] ST_WEIGH = 4'd12;
  localparam [3:0] ST_WEIGH_SUM = 4'd13;

  input clk;
  input rst_n;
  input start;
  input [KW-1:0] in_ku;
  input [KW-1:0] in_kd;
  input [4*QW-1:0] in_q;
  input [4*QW-1:0] in_r;
  input [FRAME_W-1:0] in_rc;
  input [SW-1:0] in_s_re;
  input [SW-1:0] in_s_im;
  input [QW-1:0] in_zd;
  input [5:0] in_count;
  input [2:0] in_windows;
  input [QW-1:0] in_zu;
  input [2*QW-1:0] in_ue;
  input [2*QW-1:0] in_de;
  output reg done;
  output reg keep;
  output reg [FRAME_W-1:0] out_frame;
  output reg [TFRAC_W-1:0] out_frac;
  output reg [FREQ_W-1:0] out_freq;
  output reg [METRIC_W-1:0] out_metric;
  output reg [QW+1:0] out_power;
  output reg out_balanced;

  reg [3:0] state;
  reg [5:0] issue;
  reg [5:0] returned;
  reg [4:0] up_count;
  reg [4:0] dn_count;

  reg [QW:0] up_a0;
  reg [QW:0] up_a1;
  reg [QW:0] dn_a0;
  reg [QW:0] dn_a1;
  reg [QW:0] up_lo;
  reg [QW:0] up_hi;
  reg [QW:0] dn_lo;
  reg [QW:0] dn_hi;
  reg [QW+1:0] dn_sum;
  reg [KW-1:0] ku;
  reg [KW-1:0] kd;
  reg [FRAME_W-1:0] rc;
  reg [SW-1:0] s_re;
  reg [SW-1:0] s_im;
  reg [QW-1:0] zd;

  reg [31:0] up_word;
  reg [31:0] dn_word;
  reg [QW:0] peak_weak;
  reg [QW:0] peak_strong;
  reg [QW:0] noise_sum;
  reg [QW+4:0] split_bound;
  reg balanced;
  reg split;
  reg [31:0] coarse;
  reg [S0_W-1:0] s0;
  reg [15:0] angle;
  reg [5:0] norm_shift;
  reg [22:0] norm_x;
  reg [22:0] norm_y;
  reg angle_go;

  // Centroid of the four word powers around each peak, noise removed
  reg signed [VW-1:0] up_v[0:3];
  reg signed [VW-1:0] dn_v[0:3];
  reg signed [EW-1:0] up_total;
  reg signed [EW-1:0] up_weighted;
  reg signed [EW-1:0] dn_total;
  reg signed [EW-1:0] dn_weighted;
  reg signed [EW-1:0] up_outer;
  reg signed [EW-1:0] dn_outer;
  wire test_down = issue[5];
  wire [4:0] test_index = issue[4:0];
  wire signed [5:0] test_step = $signed({1'b0, test_index}) - 6'sd7;
  wire [15:0] test_scale = test_step[5] ? {10'd0, -test_step} : {10'd0, test_step};
  wire signed [EW-1:0] test_total = test_down ? dn_total : up_total;
  wire signed [EW-1:0] test_double = test_total <<< 1;
  wire [EW-1:0] test_a = test_down ? dn_weighted : up_weighted;
  wire [EW-1:0] test_c = test_step[5] ? -test_double : test_double;
  wire cmp_valid;
  wire cmp_ge;
  wire cmp_tag;

  plk_acq_mulcmp #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .TAG_W(1),
      .AW(EW)
  ) u_cmp (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(state == ST_TEST),
      .in_a(test_a),
      .in_b(16'd1),
      .in_c(test_c),
      .in_d(test_scale),
      .in_tag(test_down),
      .out_valid(cmp_valid),
      .out_ge(cmp_ge),
      .out_tag(cmp_tag)
  );

  // Eighths from the lower bin, or the cell centre when no signal is left
  wire [5:0] up_place = (up_total > 0) ? {1'b0, up_count} - 6'd8 : 6'd4;
  wire [5:0] dn_place = (dn_total > 0) ? {1'b0, dn_count} - 6'd8 : 6'd4;

  // Peak positions in 1/8 bin and as frequency words
  wire [ACQ_AW+2:0] up_eighths = {ku, 3'b000} + {{(ACQ_AW - 3) {up_place[5]}}, up_place} +
      {(up_hi > up_lo), {(ACQ_AW + 2) {1'b0}}};
  wire [ACQ_AW+2:0] dn_eighths = {kd, 3'b000} + {{(ACQ_AW - 3) {dn_place[5]}}, dn_place} +
      {(dn_hi > dn_lo), {(ACQ_AW + 2) {1'b0}}};
  wire [QW:0] split_weak = ((up_lo < up_hi) ? up_lo : up_hi) + ((dn_lo < dn_hi) ? dn_lo : dn_hi);
  wire [QW:0] split_strong = ((up_lo < up_hi) ? up_hi : up_lo) + ((dn_lo < dn_hi) ? dn_hi : dn_lo);
  wire peaks_balanced = ({peak_weak, 1'b0} >= {1'b0, peak_strong});
  wire peaks_split = WIDE_SPLIT && ({2'b00, peak_weak, 2'b00} >= split_bound);

  // Offset and start from the two peaks
  wire [31:0] diff = dn_word - up_word;
  // A fold that the wide test alone asks for must land s0 within 5N/16 to 11N/16
  wire near_quarter = (diff[31:28] == 4'b0011) | (diff[31:28] == 4'b1100);
  wire fold = split & (diff[31] == diff[30]) & (balanced | ~near_quarter);
  /* verilator lint_off UNUSEDSIGNAL */
  // Bit 0 of the difference is below the resolution of the start and the offset
  wire [31:0] diff_used = fold ? diff ^ 32'h8000_0000 : diff;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] coarse_raw = up_word + {1'b0, diff_used[31:1]} - {diff_used[31], 31'd0};
  wire [31:0] coarse_alt = coarse + 32'h8000_0000;
  wire [31:0] coarse_mag = coarse[31] ? -coarse : coarse;
  wire [31:0] alt_mag = coarse_alt[31] ? -coarse_alt : coarse_alt;

  // Down-chirp start nearest the coarse estimate, then t_sync
  wire [S0_W-1:0] rc_phase = {rc[CHIRP_LOG-1:0], 8'd0};
  wire [S0_W-1:0] phase_diff = s0 - rc_phase;
  wire signed [S0_W-1:0] phase_step = phase_diff;
  wire [FRAME_W+7:0] start_fine = {rc, 8'd0} + {{(FRAME_W + 8 - S0_W) {phase_step[S0_W-1]}}, phase_step};
  wire [FRAME_W+7:0] tsync_fine = start_fine + (CHIRP_N * 2 * 256);

  // Normalize S for the CORDIC
  wire [SW-1:0] mag_re = s_re[SW-1] ? -s_re : s_re;
  wire [SW-1:0] mag_im = s_im[SW-1] ? -s_im : s_im;
  wire [SW-1:0] mag_max = (mag_re > mag_im) ? mag_re : mag_im;
  reg [5:0] top_bit;
  integer bit_pos;
  integer part;

  function signed [EW-1:0] wide;
    input signed [VW-1:0] value;
    begin
      wide = {{(EW - VW) {value[VW-1]}}, value};
    end
  endfunction

  function signed [EW-1:0] times16;
    input signed [VW-1:0] value;
    begin
      times16 = {{(EW - VW - 4) {value[VW-1]}}, value, 4'd0};
    end
  endfunction

  function signed [EW-1:0] times32;
    input signed [VW-1:0] value;
    begin
      times32 = {{(EW - VW - 5) {value[VW-1]}}, value, 5'd0};
    end
  endfunction
  always @(*) begin
    top_bit = 6'd0;
    for (bit_pos = 0; bit_pos < SW; bit_pos = bit_pos + 1) begin
      if (mag_max[bit_pos]) top_bit = bit_pos[5:0];
    end
  end
  wire [5:0] shift_need = (top_bit > 6'd21) ? top_bit - 6'd21 : 6'd0;
  /* verilator lint_off UNUSEDSIGNAL */
  // After the shift the sum fits the 23-bit CORDIC input
  wire [SW-1:0] re_shift = $signed(s_re) >>> norm_shift;
  wire [SW-1:0] im_shift = $signed(s_im) >>> norm_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire angle_valid;
  wire [15:0] angle_out;

  plk_acq_cordic #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(angle_go),
      .in_x(norm_x),
      .in_y(norm_y),
      .out_valid(angle_valid),
      .out_angle(angle_out)
  );

  // Fine offset inside one chirp bin
  wire [31:0] fine_word = {{CHIRP_LOG{1'b0}}, angle, {(16 - CHIRP_LOG) {1'b0}}};
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the difference modulo one chirp bin (2^23) is used
  wire [31:0] fine_delta = fine_word - coarse;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] fine_step = {{9{fine_delta[22]}}, fine_delta[22:0]};
  wire [31:0] offset = (s_re == {SW{1'b0}} && s_im == {SW{1'b0}}) ? coarse : coarse + fine_step;
  wire [31:0] offset_mag = offset[31] ? -offset : offset;

  // Metric by restoring division of 16 times the down sum by zd, one quotient bit per cycle
  reg [QW+5:0] metric_num;
  reg [QW:0] metric_rem;
  reg [METRIC_W-1:0] metric_quot;
  reg [4:0] metric_step;
  reg metric_sat;
  wire [QW+1:0] metric_trial = {metric_rem, metric_num[METRIC_W-1]};
  wire metric_fits = (metric_trial >= {2'b00, zd});
  wire [QW:0] metric_head = {{(METRIC_W - 5) {1'b0}}, dn_sum[QW+1:METRIC_W-4]};

  // Best pair of neighbouring word powers around each peak
  function [QW+1:0] max3;
    input [QW+1:0] first;
    input [QW+1:0] middle;
    input [QW+1:0] last;
    begin
      if (first >= middle && first >= last) max3 = first;
      else if (middle >= last) max3 = middle;
      else max3 = last;
    end
  endfunction

  reg [QW+1:0] up_pair[0:2];
  reg [QW+1:0] dn_pair[0:2];
  reg [QW+1:0] up_best;
  reg [QW+1:0] dn_best;
  wire [QW+1:0] up_best_next = max3(up_pair[0], up_pair[1], up_pair[2]);
  wire [QW+1:0] dn_best_next = max3(dn_pair[0], dn_pair[1], dn_pair[2]);
  wire [QW+2:0] up_excess = {1'b0, up_best} - {1'b0, in_zu, 2'b00};
  wire [QW+2:0] dn_excess = {1'b0, dn_best} - {1'b0, zd, 2'b00};

  // Up power per accumulated window and down power per confirmation window, by restoring
  // division of each excess, both in one run of the same length
  reg [QW+1:0] up_power;
  reg [QW+1:0] dn_power;
  reg [5:0] up_rem;
  reg [2:0] dn_rem;
  reg [5:0] power_step;
  reg [5:0] count;
  reg [2:0] windows;
  wire [6:0] up_trial = {up_rem, up_power[QW+1]};
  wire [5:0] up_less = up_trial[5:0] - count;
  wire up_fits = (up_trial >= {1'b0, count});
  wire [3:0] dn_trial = {dn_rem, dn_power[QW+1]};
  wire [2:0] dn_less = dn_trial[2:0] - windows;
  wire dn_fits = (dn_trial >= {1'b0, windows});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      issue <= 6'd0;
      returned <= 6'd0;
      up_count <= 5'd0;
      dn_count <= 5'd0;
      up_total <= {EW{1'b0}};
      up_weighted <= {EW{1'b0}};
      dn_total <= {EW{1'b0}};
      dn_weighted <= {EW{1'b0}};
      up_outer <= {EW{1'b0}};
      dn_outer <= {EW{1'b0}};
      for (part = 0; part < 4; part = part + 1) begin
        up_v[part] <= {VW{1'b0}};
        dn_v[part] <= {VW{1'b0}};
      end
      up_a0 <= {(QW + 1) {1'b0}};
      up_a1 <= {(QW + 1) {1'b0}};
      dn_a0 <= {(QW + 1) {1'b0}};
      dn_a1 <= {(QW + 1) {1'b0}};
      up_lo <= {(QW + 1) {1'b0}};
      up_hi <= {(QW + 1) {1'b0}};
      dn_lo <= {(QW + 1) {1'b0}};
      dn_hi <= {(QW + 1) {1'b0}};
      dn_sum <= {(QW + 2) {1'b0}};
      ku <= {KW{1'b0}};
      kd <= {KW{1'b0}};
      rc <= {FRAME_W{1'b0}};
      s_re <= {SW{1'b0}};
      s_im <= {SW{1'b0}};
      zd <= {QW{1'b0}};
      up_word <= 32'd0;
      dn_word <= 32'd0;
      peak_weak <= {(QW + 1) {1'b0}};
      peak_strong <= {(QW + 1) {1'b0}};
      noise_sum <= {(QW + 1) {1'b0}};
      split_bound <= {(QW + 5) {1'b0}};
      balanced <= 1'b0;
      split <= 1'b0;
      coarse <= 32'd0;
      s0 <= {S0_W{1'b0}};
      angle <= 16'd0;
      norm_shift <= 6'd0;
      norm_x <= 23'd0;
      norm_y <= 23'd0;
      angle_go <= 1'b0;
      done <= 1'b0;
      keep <= 1'b0;
      out_frame <= {FRAME_W{1'b0}};
      out_frac <= {TFRAC_W{1'b0}};
      out_freq <= {FREQ_W{1'b0}};
      out_metric <= {METRIC_W{1'b0}};
      out_power <= {(QW + 2) {1'b0}};
      out_balanced <= 1'b0;
      for (part = 0; part < 3; part = part + 1) begin
        up_pair[part] <= {(QW + 2) {1'b0}};
        dn_pair[part] <= {(QW + 2) {1'b0}};
      end
      up_best <= {(QW + 2) {1'b0}};
      dn_best <= {(QW + 2) {1'b0}};
      up_power <= {(QW + 2) {1'b0}};
      dn_power <= {(QW + 2) {1'b0}};
      up_rem <= 6'd0;
      dn_rem <= 3'd0;
      power_step <= 6'd0;
      count <= 6'd0;
      windows <= 3'd0;
      metric_num <= {(QW + 6) {1'b0}};
      metric_rem <= {(QW + 1) {1'b0}};
      metric_quot <= {METRIC_W{1'b0}};
      metric_step <= 5'd0;
      metric_sat <= 1'b0;
    end else begin
      done <= 1'b0;
      angle_go <= 1'b0;

      // Start the metric division once the down sum is in, and step it beside the centroid tests
      if (state == ST_WEIGH) begin
        metric_num  <= {dn_sum, 4'd0};
        metric_rem  <= metric_head;
        metric_sat  <= (metric_head >= {1'b0, zd});
        metric_step <= 5'd16;
      end else if (metric_step != 5'd0) begin
        metric_rem  <= metric_fits ? metric_trial[QW:0] - {1'b0, zd} : metric_trial[QW:0];
        metric_quot <= {metric_quot[METRIC_W-2:0], metric_fits};
        metric_num  <= {metric_num[QW+4:0], 1'b0};
        metric_step <= metric_step - 1'b1;
      end

      // Start both power divisions once the excesses are in
      if (state == ST_WEIGH_SUM) begin
        up_power   <= up_excess[QW+2] ? {(QW + 2) {1'b0}} : up_excess[QW+1:0];
        dn_power   <= dn_excess[QW+2] ? {(QW + 2) {1'b0}} : dn_excess[QW+1:0];
        up_rem     <= 6'd0;
        dn_rem     <= 3'd0;
        power_step <= QW[5:0] + 6'd2;
      end else if (power_step != 6'd0) begin
        up_rem     <= up_fits ? up_less : up_trial[5:0];
        up_power   <= {up_power[QW:0], up_fits};
        dn_rem     <= dn_fits ? dn_less : dn_trial[2:0];
        dn_power   <= {dn_power[QW:0], dn_fits};
        power_step <= power_step - 1'b1;
      end
      if (cmp_valid && cmp_ge) begin
        if (cmp_tag) dn_count <= dn_count + 1'b1;
        else up_count <= up_count + 1'b1;
      end
      if (cmp_valid) returned <= returned + 1'b1;

      case (state)
        ST_IDLE: begin
          if (start) begin
            ku <= in_ku;
            kd <= in_kd;
            rc <= in_rc;
            s_re <= in_s_re;
            s_im <= in_s_im;
            zd <= in_zd;
            count <= in_count;
            windows <= in_windows;
            up_a0 <= {1'b0, in_q[0+:QW]} + {1'b0, in_q[2*QW+:QW]};
            up_a1 <= {1'b0, in_q[QW+:QW]} + {1'b0, in_q[3*QW+:QW]};
            up_lo <= {1'b0, in_q[0+:QW]} + {1'b0, in_q[QW+:QW]};
            up_hi <= {1'b0, in_q[2*QW+:QW]} + {1'b0, in_q[3*QW+:QW]};
            dn_a0 <= {1'b0, in_r[0+:QW]} + {1'b0, in_r[2*QW+:QW]};
            dn_a1 <= {1'b0, in_r[QW+:QW]} + {1'b0, in_r[3*QW+:QW]};
            dn_lo <= {1'b0, in_r[0+:QW]} + {1'b0, in_r[QW+:QW]};
            dn_hi <= {1'b0, in_r[2*QW+:QW]} + {1'b0, in_r[3*QW+:QW]};
            state <= ST_SUMS;
          end
        end
        ST_SUMS: begin
          dn_sum <= {1'b0, dn_lo} + {1'b0, dn_hi};
          up_pair[0] <= {2'b00, in_ue[0+:QW]} + {1'b0, up_a0};
          up_pair[1] <= {1'b0, up_a0} + {1'b0, up_a1};
          up_pair[2] <= {1'b0, up_a1} + {2'b00, in_ue[QW+:QW]};
          dn_pair[0] <= {2'b00, in_de[0+:QW]} + {1'b0, dn_a0};
          dn_pair[1] <= {1'b0, dn_a0} + {1'b0, dn_a1};
          dn_pair[2] <= {1'b0, dn_a1} + {2'b00, in_de[QW+:QW]};
          up_v[0] <= $signed({3'b000, in_ue[0+:QW]}) - $signed({2'b00, in_zu, 1'b0});
          up_v[1] <= $signed({2'b00, up_a0}) - $signed({2'b00, in_zu, 1'b0});
          up_v[2] <= $signed({2'b00, up_a1}) - $signed({2'b00, in_zu, 1'b0});
          up_v[3] <= $signed({3'b000, in_ue[QW+:QW]}) - $signed({2'b00, in_zu, 1'b0});
          dn_v[0] <= $signed({3'b000, in_de[0+:QW]}) - $signed({2'b00, zd, 1'b0});
          dn_v[1] <= $signed({2'b00, dn_a0}) - $signed({2'b00, zd, 1'b0});
          dn_v[2] <= $signed({2'b00, dn_a1}) - $signed({2'b00, zd, 1'b0});
          dn_v[3] <= $signed({3'b000, in_de[QW+:QW]}) - $signed({2'b00, zd, 1'b0});
          issue <= 6'd0;
          returned <= 6'd0;
          up_count <= 5'd0;
          dn_count <= 5'd0;
          state <= ST_WEIGH;
        end
        ST_WEIGH: begin
          // Split the weighted sum over two cycles to keep each add short
          up_total <= wide(up_v[0]) + wide(up_v[1]) + wide(up_v[2]) + wide(up_v[3]);
          dn_total <= wide(dn_v[0]) + wide(dn_v[1]) + wide(dn_v[2]) + wide(dn_v[3]);
          up_weighted <= wide(up_v[1]) + wide(up_v[2]) + times16(up_v[2]);
          dn_weighted <= wide(dn_v[1]) + wide(dn_v[2]) + times16(dn_v[2]);
          up_outer <= wide(up_v[3]) + times32(up_v[3]) + wide(up_v[0]) - times16(up_v[0]);
          dn_outer <= wide(dn_v[3]) + times32(dn_v[3]) + wide(dn_v[0]) - times16(dn_v[0]);
          peak_weak <= split_weak;
          peak_strong <= split_strong;
          noise_sum <= {1'b0, in_zu} + {1'b0, zd};
          up_best <= up_best_next;
          dn_best <= dn_best_next;
          state <= ST_WEIGH_SUM;
        end
        ST_WEIGH_SUM: begin
          up_weighted <= up_weighted + up_outer;
          dn_weighted <= dn_weighted + dn_outer;
          split_bound <= {4'd0, peak_strong} + {1'b0, noise_sum, 3'b000} - {3'b000, noise_sum, 1'b0};
          state <= ST_TEST;
        end

        // Twenty-four centroid tests per peak
        ST_TEST: begin
          issue <= issue + 1'b1;
          if (issue[4:0] == 5'd23) issue <= {~issue[5], 5'd0};
          if (issue == 6'd55) state <= ST_WAIT;
        end
        ST_WAIT: begin
          if (returned == 6'd48) state <= ST_PLACE;
        end
        ST_PLACE: begin
          up_word <= {{(32 - ACQ_AW - 3) {1'b0}}, up_eighths} << (29 - ACQ_AW);
          dn_word <= {{(32 - ACQ_AW - 3) {1'b0}}, dn_eighths} << (29 - ACQ_AW);
          balanced <= peaks_balanced;
          split <= peaks_balanced | peaks_split;
          state <= ST_SPLIT;
        end
        ST_SPLIT: begin
          if (fold) dn_word <= dn_word ^ 32'h8000_0000;
          s0 <= diff_used[31:32-S0_W];
          coarse <= coarse_raw;
          state <= ST_COARSE;
        end

        // Keep the smaller of two offsets 320 kHz apart when the split is balanced
        ST_COARSE: begin
          if (balanced && alt_mag < coarse_mag) coarse <= coarse_alt;
          state <= ST_ALIAS;
        end
        ST_ALIAS: begin
          out_frame <= tsync_fine[FRAME_W+7:8];
          out_frac <= tsync_fine[7:0];
          norm_shift <= shift_need;
          state <= ST_NORM;
        end
        ST_NORM: begin
          norm_x <= re_shift[22:0];
          norm_y <= im_shift[22:0];
          angle_go <= 1'b1;
          state <= ST_ANGLE;
        end
        ST_ANGLE: begin
          if (angle_valid) begin
            angle <= angle_out;
            state <= ST_FINE;
          end
        end
        ST_FINE: begin
          if (metric_step == 5'd0 && power_step == 6'd0) state <= ST_DONE;
          out_freq <= offset;
          keep <= (offset_mag <= OWN_LIMIT);
          out_metric <= metric_sat ? {METRIC_W{1'b1}} : metric_quot;
          out_power <= (dn_power < up_power) ? dn_power : up_power;
          out_balanced <= balanced;
        end
        default: begin
          done  <= 1'b1;
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
