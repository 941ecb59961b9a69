// Acquisition duplicate suppression and release

module plk_acq_release (
    clk,
    rst_n,
    flush,
    start,
    sweep_grid,
    finished,
    hold_wen,
    hold_waddr,
    hold_wdata,
    held,
    free_valid,
    free_index,
    acq_conf_valid,
    ctx_conf_ready,
    acq_conf_ch,
    acq_conf_tsync_frame,
    acq_conf_tsync_frac,
    acq_conf_freq,
    acq_conf_metric,
    acq_conf_disabled,
    acq_dup_evt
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

  localparam POWER_W = 44;
  localparam HOLD_W = FRAME_W + TFRAC_W + FREQ_W + METRIC_W + POWER_W + 1;
  localparam ENTRIES = 2 * NUM_CH;

  // Rows beyond the entries are never used, and keep the RAM as deep as one macro
  localparam TABLE_ROWS = (ENTRIES < 128) ? 128 : ENTRIES;
  localparam TABLE_AW = $clog2(TABLE_ROWS);
  localparam AFW = 31 + CH_W;
  localparam [FRAME_W-1:0] TIME_TOL = 64;
  localparam [AFW-1:0] FREQ_TOL = 1 << 24;
  localparam [AFW-1:0] QUARTER_TURN = 1 << 30;
  localparam [AFW-1:0] HALF_TURN = 1 << 31;
  localparam [FRAME_W-1:0] HALF_CHIRP = CHIRP_N / 2;
  localparam [FRAME_W-1:0] FULL_CHIRP = CHIRP_N;
  localparam [FREQ_W-1:0] OWN_LIMIT = 32'h4800_0000;
  localparam [METRIC_W-1:0] STRONG_METRIC = 1024;

  // A confirmation waits until every image of its burst has been confirmed too
  localparam [FRAME_W-1:0] DUE_FRAMES = CHIRP_N / 2 + 3 * ACQ_HOP / 2 + 64;
  localparam [CH_W:0] LAST_ENTRY = ENTRIES[CH_W:0] - 1'b1;
  localparam [CH_W-1:0] LAST_CH = NUM_CH[CH_W-1:0] - 1'b1;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_PICK = 4'd1;
  localparam [3:0] ST_READ = 4'd2;
  localparam [3:0] ST_NEIGHBOUR = 4'd3;
  localparam [3:0] ST_FETCH = 4'd4;
  localparam [3:0] ST_COMPARE = 4'd5;
  localparam [3:0] ST_JUDGE = 4'd6;
  localparam [3:0] ST_DECIDE = 4'd7;
  localparam [3:0] ST_OFFER = 4'd8;
  localparam [3:0] ST_END = 4'd9;
  localparam [3:0] ST_MERGE = 4'd10;
  localparam [3:0] ST_RESTART = 4'd11;
  localparam [3:0] ST_MARKED = 4'd12;

  input clk;
  input rst_n;
  input [NUM_CH-1:0] flush;
  input start;
  input [FRAME_W-1:0] sweep_grid;
  output reg finished;
  input hold_wen;
  input [CH_W:0] hold_waddr;
  input [HOLD_W-1:0] hold_wdata;
  input [ENTRIES-1:0] held;
  output reg free_valid;
  output reg [CH_W:0] free_index;
  output reg acq_conf_valid;
  input ctx_conf_ready;
  output [CHN_W-1:0] acq_conf_ch;
  output [FRAME_W-1:0] acq_conf_tsync_frame;
  output [TFRAC_W-1:0] acq_conf_tsync_frac;
  output [FREQ_W-1:0] acq_conf_freq;
  output [METRIC_W-1:0] acq_conf_metric;
  output acq_conf_disabled;
  output reg acq_dup_evt;

  reg [3:0] state;
  reg [ENTRIES-1:0] held_snap;
  reg [NUM_CH-1:0] flush_snap;
  reg flushing;
  reg marking;
  reg second_round;
  reg [ENTRIES-1:0] first_marks;
  reg [ENTRIES-1:0] shadow;
  reg [CH_W:0] entry;
  reg [2:0] neighbour;
  reg lose;
  reg own_match;
  reg alt_match;
  reg [HOLD_W-1:0] mine;
  reg [POWER_W+1:0] my_power3;

  // Registered neighbour tests
  reg nb_valid;
  reg nb_same;
  reg nb_same_alt;
  reg nb_wins;
  reg nb_image;
  reg nb_stronger;
  reg nb_shadowed;
  reg old_check;
  reg old_same;
  reg old_image;
  reg old_stronger;
  reg [CH_W:0] read_addr;
  wire [HOLD_W-1:0] read_data;

  // Released confirmations of earlier sweeps and of this one
  reg [NUM_CH-1:0] last_valid;
  reg [FRAME_W-1:0] last_frame[0:NUM_CH-1];
  reg [AFW-1:0] last_freq[0:NUM_CH-1];
  reg [POWER_W-1:0] last_power[0:NUM_CH-1];
  reg [NUM_CH-1:0] new_valid;
  reg [FRAME_W-1:0] new_frame[0:NUM_CH-1];
  reg [AFW-1:0] new_freq[0:NUM_CH-1];
  reg [POWER_W-1:0] new_power[0:NUM_CH-1];

  plk_ram_1r1w #(
      .WIDTH(HOLD_W),
      .DEPTH(TABLE_ROWS)
  ) u_hold (
      .clk  (clk),
      .wen  (hold_wen),
      .waddr({{(TABLE_AW - CH_W - 1) {1'b0}}, hold_waddr}),
      .wdata(hold_wdata),
      .ren  (1'b1),
      .raddr({{(TABLE_AW - CH_W - 1) {1'b0}}, read_addr}),
      .rdata(read_data)
  );

  wire [CH_W-1:0] my_ch = entry[CH_W:1];
  wire [CH_W-1:0] ch_below = (my_ch == {CH_W{1'b0}}) ? LAST_CH : my_ch - 1'b1;
  wire [CH_W-1:0] ch_above = (my_ch == LAST_CH) ? {CH_W{1'b0}} : my_ch + 1'b1;

  // Neighbour order: three channels, two entries each, then three released
  wire [CH_W-1:0] nb_ch = (neighbour[2:1] == 2'd0) ? ch_below :
      (neighbour[2:1] == 2'd1) ? my_ch : ch_above;
  wire [CH_W:0] nb_entry = {nb_ch, neighbour[0]};

  // Field views
  wire [FRAME_W-1:0] my_frame = mine[0+:FRAME_W];
  wire [FREQ_W-1:0] my_freq = mine[FRAME_W+TFRAC_W+:FREQ_W];
  wire [FRAME_W-1:0] rd_frame = read_data[0+:FRAME_W];
  wire [FREQ_W-1:0] rd_freq = read_data[FRAME_W+TFRAC_W+:FREQ_W];

  function [AFW-1:0] absolute;
    input [CH_W-1:0] channel;
    input [FREQ_W-1:0] offset;
    begin
      absolute = {channel, 31'd0} + {{(AFW - FREQ_W) {offset[FREQ_W-1]}}, offset};
    end
  endfunction

  function [FREQ_W-1:0] magnitude;
    input [FREQ_W-1:0] offset;
    begin
      magnitude = offset[FREQ_W-1] ? -offset : offset;
    end
  endfunction

  // Same burst, also one chirp late, or its image half a chirp and 160 kHz away, or 320 kHz away
  function [2:0] relation;
    input [FRAME_W-1:0] frame_a;
    input [AFW-1:0] freq_a;
    input [FRAME_W-1:0] frame_b;
    input [AFW-1:0] freq_b;
    reg [FRAME_W-1:0] frame_gap;
    reg [FRAME_W-1:0] half_gap;
    reg [FRAME_W-1:0] chirp_gap;
    reg [AFW-1:0] freq_gap;
    reg [AFW-1:0] quarter_gap;
    reg [AFW-1:0] half_turn_gap;
    reg time_same;
    reg time_half;
    reg time_chirp;
    begin
      frame_gap = frame_a - frame_b;
      if (frame_gap[FRAME_W-1]) frame_gap = -frame_gap;
      half_gap = frame_gap - HALF_CHIRP;
      if (half_gap[FRAME_W-1]) half_gap = -half_gap;
      chirp_gap = frame_gap - FULL_CHIRP;
      if (chirp_gap[FRAME_W-1]) chirp_gap = -chirp_gap;
      freq_gap = freq_a - freq_b;
      if (freq_gap[AFW-1]) freq_gap = -freq_gap;
      quarter_gap = freq_gap - QUARTER_TURN;
      if (quarter_gap[AFW-1]) quarter_gap = -quarter_gap;
      half_turn_gap = freq_gap - HALF_TURN;
      if (half_turn_gap[AFW-1]) half_turn_gap = -half_turn_gap;
      time_same   = (frame_gap <= TIME_TOL);
      time_half   = (half_gap <= TIME_TOL);
      time_chirp  = (chirp_gap <= TIME_TOL);
      relation[0] = (time_same | time_chirp) & (freq_gap <= FREQ_TOL);
      relation[1] = time_half & (quarter_gap <= FREQ_TOL);
      relation[2] = time_same & (half_turn_gap <= FREQ_TOL);
    end
  endfunction

  wire [POWER_W-1:0] my_power = mine[FRAME_W+TFRAC_W+FREQ_W+METRIC_W+:POWER_W];
  wire [POWER_W-1:0] rd_power = read_data[FRAME_W+TFRAC_W+FREQ_W+METRIC_W+:POWER_W];
  wire my_balanced = mine[HOLD_W-1];
  wire [METRIC_W-1:0] my_metric = mine[FRAME_W+TFRAC_W+FREQ_W+:METRIC_W];
  wire rd_balanced = read_data[HOLD_W-1];

  // Offsets and magnitudes of both entries, each with its other offset 320 kHz away
  wire [FREQ_W-1:0] alt_freq = {~my_freq[FREQ_W-1], my_freq[FREQ_W-2:0]};
  wire [FREQ_W-1:0] rd_alt_freq = {~rd_freq[FREQ_W-1], rd_freq[FREQ_W-2:0]};
  wire [FREQ_W-1:0] my_mag = magnitude(my_freq);
  wire [FREQ_W-1:0] alt_mag = magnitude(alt_freq);
  wire [FREQ_W-1:0] rd_mag = magnitude(rd_freq);
  wire [FREQ_W-1:0] rd_alt_mag = magnitude(rd_alt_freq);
  wire [AFW-1:0] my_abs = absolute(my_ch, my_freq);
  wire [AFW-1:0] alt_abs = absolute(my_ch, alt_freq);
  wire [AFW-1:0] rd_abs = absolute(nb_ch, rd_freq);
  wire [AFW-1:0] rd_alt_abs = absolute(nb_ch, rd_alt_freq);

  // A balanced entry keeps its other offset as a hypothesis while the channel owns it
  wire alt_live = my_balanced & (alt_mag <= OWN_LIMIT);
  wire rd_alt_live = rd_balanced & (rd_alt_mag <= OWN_LIMIT);

  // Relations of every pair of hypotheses, own offsets first
  wire [2:0] rel_own_own = relation(my_frame, my_abs, rd_frame, rd_abs);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] rel_own_alt = relation(my_frame, my_abs, rd_frame, rd_alt_abs);
  wire [2:0] rel_alt_own = relation(my_frame, alt_abs, rd_frame, rd_abs);
  wire [2:0] rel_alt_alt = relation(my_frame, alt_abs, rd_frame, rd_alt_abs);
  /* verilator lint_on UNUSEDSIGNAL */
  wire match_own_own = rel_own_own[0];
  wire match_own_alt = rel_own_alt[0] & rd_alt_live;
  wire match_alt_own = rel_alt_own[0] & alt_live;
  wire match_alt_alt = rel_alt_alt[0] & alt_live & rd_alt_live;

  // Other offsets count in the half-chirp test alone, as their 320 kHz images are own offsets or 640 kHz off
  wire image_any = rel_own_own[1] | rel_own_own[2] | (rel_own_alt[1] & rd_alt_live) |
      (rel_alt_own[1] & alt_live) | (rel_alt_alt[1] & alt_live & rd_alt_live);

  // The neighbour wins a match with the smaller magnitude, or the lower entry on a tie
  wire rd_first = nb_entry < entry;
  wire beat_own_own = (rd_mag < my_mag) | ((rd_mag == my_mag) & rd_first);
  wire beat_own_alt = (rd_alt_mag < my_mag) | ((rd_alt_mag == my_mag) & rd_first);
  wire beat_alt_own = (rd_mag < alt_mag) | ((rd_mag == alt_mag) & rd_first);
  wire beat_alt_alt = (rd_alt_mag < alt_mag) | ((rd_alt_mag == alt_mag) & rd_first);
  wire same_any = match_own_own | match_own_alt | match_alt_own | match_alt_alt;
  wire same_on_alt = ~match_own_own & ~match_own_alt;
  wire same_beats = match_own_own ? beat_own_own : match_own_alt ? beat_own_alt :
      match_alt_own ? beat_alt_own : beat_alt_alt;

  // Beat my power by the image margin
  function outweighs;
    input [POWER_W-1:0] power;
    begin
      outweighs = ({1'b0, power, 1'b0} >= my_power3) & (power > my_power);
    end
  endfunction

  // An image loses only to an entry with at least half as much power again
  // A weak entry keeps the plain power order, because its power is too noisy for a margin
  wire my_strong = (my_metric >= STRONG_METRIC);
  wire rd_larger = (rd_power > my_power) | ((rd_power == my_power) & rd_first);
  wire rd_margin = outweighs(rd_power);
  wire rd_stronger = my_strong ? rd_margin : rd_larger;

  // Last release of the neighbour channel
  wire [AFW-1:0] nb_last_freq = last_freq[nb_ch];
  wire [FRAME_W-1:0] nb_last_frame = last_frame[nb_ch];
  wire [POWER_W-1:0] nb_last_power = last_power[nb_ch];
  wire [2:0] old_rel_own = relation(my_frame, my_abs, nb_last_frame, nb_last_freq);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] old_rel_alt = relation(my_frame, alt_abs, nb_last_frame, nb_last_freq);
  /* verilator lint_on UNUSEDSIGNAL */
  wire old_margin = outweighs(nb_last_power);
  wire old_power_high = ~my_strong | old_margin;

  wire [FRAME_W-1:0] read_age = sweep_grid - rd_frame;
  wire read_due = ~read_age[FRAME_W-1] & (read_age >= DUE_FRAMES);

  wire adopt = alt_match & ~own_match;
  wire [FREQ_W-1:0] out_freq = adopt ? alt_freq : my_freq;
  wire [AFW-1:0] out_abs = adopt ? alt_abs : my_abs;

  // Image wins alone make the marks. The second round and the pass skip the
  // image wins of marked entries, the first round those of none.
  wire held_image = nb_valid & ~nb_same & nb_image & nb_stronger & ~nb_shadowed;
  wire old_image_dup = old_check & ~old_same & old_image & old_stronger;
  wire held_dup = (nb_valid & nb_same & nb_wins) | held_image;
  wire old_dup = (old_check & old_same) | old_image_dup;
  wire shadow_hit = held_image | old_image_dup;
  wire judged_lose = marking ? shadow_hit : (held_dup | old_dup);

  assign acq_conf_ch = {{(CHN_W - CH_W) {1'b0}}, my_ch};
  assign acq_conf_tsync_frame = my_frame;
  assign acq_conf_tsync_frac = mine[FRAME_W+:TFRAC_W];
  assign acq_conf_freq = out_freq;
  assign acq_conf_metric = mine[FRAME_W+TFRAC_W+FREQ_W+:METRIC_W];
  assign acq_conf_disabled = flushing;

  // The marks cover every held entry, and the flush pass only those of channels processed while disabled
  wire [CH_W-1:0] pick_ch = entry[CH_W:1];
  wire pick_hit = held[entry] & (marking | ~flushing | flush_snap[pick_ch]);
  wire [3:0] pass_end = marking ? ST_MARKED : flushing ? ST_MERGE : ST_END;
  wire merge = (state == ST_END) | (state == ST_MERGE);

  wire accept = (state == ST_OFFER) & ctx_conf_ready;
  wire [NUM_CH-1:0] accept_mask = {{(NUM_CH - 1) {1'b0}}, accept} << my_ch;

  integer channel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      entry <= {(CH_W + 1) {1'b0}};
      neighbour <= 3'd0;
      lose <= 1'b0;
      own_match <= 1'b0;
      alt_match <= 1'b0;
      mine <= {HOLD_W{1'b0}};
      my_power3 <= {(POWER_W + 2) {1'b0}};
      nb_valid <= 1'b0;
      nb_same <= 1'b0;
      nb_same_alt <= 1'b0;
      nb_wins <= 1'b0;
      nb_image <= 1'b0;
      nb_stronger <= 1'b0;
      nb_shadowed <= 1'b0;
      old_check <= 1'b0;
      old_same <= 1'b0;
      old_image <= 1'b0;
      old_stronger <= 1'b0;
      read_addr <= {(CH_W + 1) {1'b0}};
      finished <= 1'b0;
      free_valid <= 1'b0;
      free_index <= {(CH_W + 1) {1'b0}};
      acq_conf_valid <= 1'b0;
      acq_dup_evt <= 1'b0;
      held_snap <= {ENTRIES{1'b0}};
      flush_snap <= {NUM_CH{1'b0}};
      flushing <= 1'b0;
      marking <= 1'b0;
      second_round <= 1'b0;
      first_marks <= {ENTRIES{1'b0}};
      shadow <= {ENTRIES{1'b0}};
      last_valid <= {NUM_CH{1'b0}};
      new_valid <= {NUM_CH{1'b0}};
      for (channel = 0; channel < NUM_CH; channel = channel + 1) begin
        last_frame[channel] <= {FRAME_W{1'b0}};
        last_freq[channel]  <= {AFW{1'b0}};
        last_power[channel] <= {POWER_W{1'b0}};
        new_frame[channel]  <= {FRAME_W{1'b0}};
        new_freq[channel]   <= {AFW{1'b0}};
        new_power[channel]  <= {POWER_W{1'b0}};
      end
    end else begin
      finished <= 1'b0;
      free_valid <= 1'b0;
      acq_dup_evt <= 1'b0;

      case (state)
        // Judge the held entries of disabled channels first, due or not, then the due ones,
        // each pass after two rounds that mark the shadowed entries
        ST_IDLE: begin
          if (start) begin
            entry <= {(CH_W + 1) {1'b0}};
            held_snap <= held;
            flush_snap <= flush;
            flushing <= 1'b1;
            marking <= 1'b1;
            second_round <= 1'b0;
            first_marks <= {ENTRIES{1'b0}};
            shadow <= {ENTRIES{1'b0}};
            state <= ST_PICK;
          end
        end
        ST_RESTART: begin
          entry <= {(CH_W + 1) {1'b0}};
          held_snap <= held;
          marking <= 1'b1;
          second_round <= 1'b0;
          first_marks <= {ENTRIES{1'b0}};
          shadow <= {ENTRIES{1'b0}};
          state <= ST_PICK;
        end
        ST_MARKED: begin
          entry <= {(CH_W + 1) {1'b0}};
          marking <= ~second_round;
          second_round <= ~second_round;
          state <= ST_PICK;
        end

        // Find the next held entry
        ST_PICK: begin
          if (pick_hit) begin
            read_addr <= entry;
            state <= ST_READ;
          end else if (entry == LAST_ENTRY) begin
            state <= pass_end;
          end else begin
            entry <= entry + 1'b1;
          end
        end
        ST_READ: begin
          neighbour <= 3'd0;
          lose <= 1'b0;
          own_match <= 1'b0;
          alt_match <= 1'b0;
          state <= ST_NEIGHBOUR;
        end
        ST_NEIGHBOUR: begin
          if (neighbour == 3'd0) mine <= read_data;
          read_addr <= nb_entry;
          state <= ST_FETCH;
          if (neighbour == 3'd0 && !read_due && !flushing && !marking) begin
            state <= (entry == LAST_ENTRY) ? ST_END : ST_PICK;
            entry <= entry + 1'b1;
          end
        end
        ST_FETCH: begin
          my_power3 <= {2'b00, my_power} + {1'b0, my_power, 1'b0};
          state <= ST_COMPARE;
        end

        // Test one neighbour entry and its channel's last release
        ST_COMPARE: begin
          nb_valid <= (nb_entry != entry) & held_snap[nb_entry];
          nb_same <= same_any;
          nb_same_alt <= same_on_alt;
          nb_wins <= same_beats;
          nb_image <= image_any;
          nb_stronger <= rd_stronger;
          nb_shadowed <= marking ? second_round & first_marks[nb_entry] : shadow[nb_entry];
          old_check <= ~neighbour[0] & last_valid[nb_ch];
          old_same <= old_rel_own[0] | (old_rel_alt[0] & alt_live);
          old_image <= old_rel_own[1] | old_rel_own[2] | (old_rel_alt[1] & alt_live);
          old_stronger <= old_power_high;
          state <= ST_JUDGE;
        end
        ST_JUDGE: begin
          if (judged_lose) lose <= 1'b1;
          if (nb_valid && nb_same) begin
            if (nb_same_alt) alt_match <= 1'b1;
            else own_match <= 1'b1;
          end
          if (neighbour == 3'd5) begin
            state <= ST_DECIDE;
          end else begin
            neighbour <= neighbour + 1'b1;
            state <= ST_NEIGHBOUR;
          end
        end
        ST_DECIDE: begin
          if (marking) begin
            if (second_round) shadow[entry] <= lose;
            else first_marks[entry] <= lose;
            state <= (entry == LAST_ENTRY) ? ST_MARKED : ST_PICK;
            entry <= entry + 1'b1;
          end else if (lose || !held[entry]) begin
            acq_dup_evt <= lose & held[entry];
            free_valid <= 1'b1;
            free_index <= entry;
            state <= (entry == LAST_ENTRY) ? pass_end : ST_PICK;
            entry <= entry + 1'b1;
          end else begin
            acq_conf_valid <= 1'b1;
            state <= ST_OFFER;
          end
        end
        ST_OFFER: begin
          if (ctx_conf_ready) begin
            acq_conf_valid <= 1'b0;
            free_valid <= 1'b1;
            free_index <= entry;
            new_frame[my_ch] <= my_frame;
            new_freq[my_ch] <= out_abs;
            new_power[my_ch] <= my_power;
            state <= (entry == LAST_ENTRY) ? pass_end : ST_PICK;
            entry <= entry + 1'b1;
          end
        end

        // Make the passed entries last releases before the due entries are judged
        ST_MERGE: begin
          flushing <= 1'b0;
          state <= ST_RESTART;
        end
        default: begin
          finished <= 1'b1;
          state <= ST_IDLE;
        end
      endcase

      // Keep the releases of a disabled channel, so that its neighbours still suppress them
      if (merge) begin
        for (channel = 0; channel < NUM_CH; channel = channel + 1) begin
          if (new_valid[channel]) begin
            last_frame[channel] <= new_frame[channel];
            last_freq[channel]  <= new_freq[channel];
            last_power[channel] <= new_power[channel];
          end
        end
        last_valid <= last_valid | new_valid;
        new_valid  <= {NUM_CH{1'b0}};
      end else begin
        new_valid <= new_valid | accept_mask;
      end
    end
  end

endmodule
