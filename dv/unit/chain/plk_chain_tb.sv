// Demodulation chain test, plk_rot to plk_llr

module plk_chain_tb;
  import plk_model_pkg::*;

  localparam int NUM_CTX = 64;
  localparam int MAX_PILOT_SPACING = 512;

  localparam int MAX_SLOTS = 80;
  localparam int MAX_SYM = 3200;
  localparam int LEAD_SYM = 16;
  localparam longint WATCHDOG = 64'd60000000;
  localparam real DRIFT_LIMIT = 2e-4;
  localparam longint unsigned RNG_SEED = 64'h2545f4914f6cdd1d;

  `include "plk_chain_wires.svh"

  // Tokens driven straight into plk_pil for directed cases
  logic direct_mode = 1'b0;
  logic direct_valid = 1'b0;
  logic [TOK_W-1:0] direct_tok = '0;
  assign pil_in_valid = direct_mode ? direct_valid : tim_tok_valid;
  assign pil_in_tok   = direct_mode ? direct_tok : tim_tok;

  `include "plk_chain_front.svh"
  `include "plk_chain_back.svh"
  `include "plk_chain_results.svh"
  `include "plk_chain_random.svh"
  `include "plk_chain_channel.svh"
  `include "plk_chain_score.svh"

  // Bursts of the running scenario, one per slot
  int s_pl[MAX_SLOTS];
  int s_ps[MAX_SLOTS];
  int s_pay[MAX_SLOTS];
  int s_interp[MAX_SLOTS];
  int unsigned s_sync[MAX_SLOTS];
  int unsigned s_sync_cfg[MAX_SLOTS];
  int s_turn_from[MAX_SLOTS];
  int s_max_frames[MAX_SLOTS];
  int s_abort_at[MAX_SLOTS];
  int s_abort_blocks[MAX_SLOTS];
  bit s_out_closed[MAX_SLOTS];
  int s_after[MAX_SLOTS];
  bit s_closed[MAX_SLOTS];
  bit s_ended[MAX_SLOTS];
  int unsigned s_end_frame[MAX_SLOTS];
  int s_end_code[MAX_SLOTS];
  int s_data_bit[MAX_SLOTS][0:MAX_PAYLOAD-1];
  int s_llrs[MAX_SLOTS];
  int s_errors[MAX_SLOTS];
  int s_snr[MAX_SLOTS];
  int s_blocks[MAX_SLOTS];
  int s_grid_symbol[MAX_SLOTS];
  int s_grid_left[MAX_SLOTS];
  real s_grid_worst[MAX_SLOTS];
  int s_off_grid[MAX_SLOTS];
  int s_crossings[MAX_SLOTS];
  int s_rate_est[MAX_SLOTS];
  int s_wrap_first[MAX_SLOTS][2];
  int s_wrap_last[MAX_SLOTS][2];
  int slot_of_id[NUM_CTX];

  int updates_seen;
  int ends_seen;
  int pending_tokens;

  // Carrier that turns by half a turn at the start of every segment from s_turn_from on
  function automatic real carrier_turn(int slot, real symbols);
    if (s_turn_from[slot] < 0 || symbols < real'(s_turn_from[slot])) return 0.0;
    return PI * (1.0 + $floor((symbols - real'(s_turn_from[slot])) / real'(s_ps[slot] + s_pl[slot])));
  endfunction

  function automatic logic [159:0] start_arg(int slot);
    logic [159:0] arg;
    arg = '0;
    arg[1:0] = 2'(s_rcode[slot]);
    arg[2] = s_rolloff[slot][0];
    arg[3] = (s_pl[slot] == 16);
    arg[4] = s_interp[slot][0];
    arg[17:8] = 10'(s_ps[slot]);
    arg[31:20] = 12'(s_pay[slot]);
    arg[63:32] = s_sync_cfg[slot];
    arg[79:72] = 8'(s_tfrac[slot]);
    arg[111:80] = s_acq_word[slot];
    arg[159:128] = s_f0[slot] + 32'(32 << s_rcode[slot]);
    return arg;
  endfunction

  // Run one token through the reference model and queue what each stage emits
  task automatic model_push(logic [TOK_W-1:0] tok);
    bit [TOK_W-1:0] out;
    int n, id;
    if (plk_chain_push_tok(tok) < 0) $fatal(1, "reference model refused a token: %s", plk_model_error());
    for (int stage = STAGE_ROT; stage <= STAGE_LLR; stage++) begin
      n = plk_stage_out_count(stage);
      for (int i = 0; i < n; i++) begin
        void'(plk_stage_out_tok(stage, i, out));
        id = int'(out[7:2]);
        case (stage)
          STAGE_ROT: exp_rot.push_back(out);
          STAGE_MF: exp_mf.push_back(out);
          STAGE_TIM: exp_tim.push_back(out);
          STAGE_PIL: exp_pil.push_back(out);
          STAGE_CPI: exp_cpi[id].push_back(out);
          default: exp_llr[id].push_back(out);
        endcase
      end
      plk_stage_out_clear(stage);
    end
  endtask

  always @(posedge clk) begin
    int id, slot, index;
    if (rst_n) begin
      compare_front();
      compare_back();

      // Close a burst right after a chosen pilot block
      if (pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[45+33+:2] == 2'd2) begin
        slot = slot_of_id[int'(pil_tok[7:2])];
        if (slot >= 0 && s_abort_blocks[slot] > 0) begin
          s_abort_blocks[slot]--;
          if (s_abort_blocks[slot] == 0) s_abort_at[slot] = s_next[slot];
        end
      end
      if (llr_tok_valid) begin
        id = int'(llr_tok[7:2]);
        slot = slot_of_id[id];
        if (llr_tok[1:0] == 2'd2 && slot >= 0) begin
          index = s_llrs[slot];
          if (index < s_pay[slot]) begin
            if (($signed(llr_tok[52:45]) < 0) != (s_data_bit[slot][index] != 0)) s_errors[slot]++;
          end
          s_llrs[slot]++;
        end
        if (llr_tok[1:0] == 2'd3 && slot >= 0) begin
          s_snr[slot] = int'($signed(llr_tok[45+136+:16]));
          s_out_closed[slot] = 1'b1;
          pending_tokens--;
        end
      end
    end
  end

  // Position of a burst symbol inside its pilot block, or -1 outside the pilot blocks
  function automatic int pilot_position(int slot, int symbol);
    int q, left, length;
    q = symbol - 32;
    if (q < 0) return -1;
    if (q < s_pl[slot]) return q;
    q -= s_pl[slot];
    left = s_pay[slot];
    while (left > 0) begin
      length = left < s_ps[slot] ? left : s_ps[slot];
      if (q < length) return -1;
      q -= length;
      if (q < s_pl[slot]) return q;
      q -= s_pl[slot];
      left -= length;
    end
    return -1;
  endfunction

  // Note a Farrow wrap between the strobes of burst symbols symbol - 1 and symbol
  task automatic note_wrap(int slot, int symbol, int spacing);
    int direction, position_before, position_after;
    bit first, last;
    direction = spacing > 4 ? 1 : 0;
    position_before = pilot_position(slot, symbol - 1);
    position_after = pilot_position(slot, symbol);
    first = position_before == 0 || position_after == 0;
    last = position_before == s_pl[slot] - 1 || position_after == s_pl[slot] - 1;
    if (first) s_wrap_first[slot][direction]++;
    if (last) s_wrap_last[slot][direction]++;
    if ((first || last) && s_wrap_first[slot][direction] + s_wrap_last[slot][direction] <= 2)
      $display("    wrap id %0d: strobes of symbols %0d and %0d are %0d samples apart, on the %0s pilot symbol of a block",
               s_id[slot], symbol - 1, symbol, spacing, first ? "first" : "last");
  endtask

  // Results of the directed cases
  int s_direct_code = -1;
  int unsigned s_direct_frame;
  int s_direct_llrs = 0;
  int s_direct_positive = 0;
  int s_direct_updates = 0;
  int s_direct_first_index = -1;

  always @(posedge clk) begin
    if (rst_n && direct_mode && pil_end_valid && pil_end_id == 6'd62) begin
      s_direct_code  = int'(pil_end_code);
      s_direct_frame = pil_end_frame;
    end

    // A direct token waits 40 cycles for the next, so the one sent last caused the update
    if (rst_n && direct_mode && pil_upd_valid && pil_upd_id == 6'd62) begin
      if (s_direct_updates == 0) s_direct_first_index = int'(direct_tok[45+33+:16]);
      s_direct_updates++;
    end
    if (rst_n && direct_mode && llr_tok_valid && llr_tok[7:2] == 6'd62 && llr_tok[1:0] == 2'd2) begin
      s_direct_llrs++;
      if ($signed(llr_tok[52:45]) > 0) s_direct_positive++;
    end
  end

  // Count interpolator wraps from the strobe spacing in samples
  int samples_seen[NUM_CTX];
  int last_strobe_sample[NUM_CTX];
  int wraps[NUM_CTX];

  always @(posedge clk) begin
    int id, slot, spacing;
    if (rst_n && mf_tok_valid && mf_tok[1:0] == 2'd2 && mf_tok[45+32]) begin
      id = int'(mf_tok[7:2]);
      samples_seen[id]++;
    end
    if (rst_n && tim_tok_valid && tim_tok[1:0] == 2'd1) begin
      id = int'(tim_tok[7:2]);
      last_strobe_sample[id] = -1;
      wraps[id] = 0;
    end
    if (rst_n && tim_tok_valid && tim_tok[1:0] == 2'd2 && tim_tok[45+32]) begin
      id = int'(tim_tok[7:2]);
      spacing = samples_seen[id] - last_strobe_sample[id];
      if (last_strobe_sample[id] >= 0 && spacing != 4) begin
        wraps[id]++;
        slot = slot_of_id[id];
        if (slot >= 0) note_wrap(slot, int'(tim_tok[45+33+:16]) - 8, spacing);
      end
      last_strobe_sample[id] = samples_seen[id];
    end
  end

  // Check the pilot grid in time: the token that completes pilot block k carries the strobe of the block's last
  // symbol, which the channel model placed. Its frame lies 20.5 x 2^r - 3 channel samples after that symbol's
  // centre, give or take half a sample period, because the frame does not show the interpolation fraction. A
  // strobe more than half a symbol plus that half sample from its symbol has left the grid.
  int grid_blocks = 0;
  int grid_off = 0;

  task automatic check_grid(int slot, int unsigned block_frame);
    real symbol_len, centre, deviation;
    int length;
    symbol_len = 4.0 * real'(1 << s_rcode[slot]);
    centre = s_toff[slot] + (real'(s_grid_symbol[slot]) + 0.5) * symbol_len * (1.0 + s_drift[slot]);
    deviation = (real'(block_frame - s_f0[slot]) - centre - (20.5 * real'(1 << s_rcode[slot]) - 3.0)) /
        symbol_len;
    if (s_grid_symbol[slot] < s_nsym[slot]) begin
      grid_blocks++;
      if (deviation > s_grid_worst[slot]) s_grid_worst[slot] = deviation;
      if (-deviation > s_grid_worst[slot]) s_grid_worst[slot] = -deviation;
      if (deviation >= 0.625 || deviation <= -0.625) begin
        grid_off++;
        s_off_grid[slot]++;
        $display("  grid: id %0d block %0d completed %0.2f symbol away from symbol %0d", s_id[slot],
                 s_blocks[slot], deviation, s_grid_symbol[slot]);
      end
    end
    length = s_grid_left[slot] < s_ps[slot] ? s_grid_left[slot] : s_ps[slot];
    s_grid_left[slot] -= length;
    s_grid_symbol[slot] += length + s_pl[slot];
    s_blocks[slot]++;
  endtask

  // Carrier phase through plus or minus pi between pilot blocks, and the final rate estimate
  int s_segments[MAX_SLOTS];

  always @(posedge clk) begin
    int slot, length;
    real start, stop;
    if (rst_n && pil_tok_valid && pil_tok[1:0] == 2'd1 && slot_of_id[int'(pil_tok[7:2])] >= 0)
      s_segments[slot_of_id[int'(pil_tok[7:2])]] = 0;
    if (rst_n && pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[45+33+:2] == 2'd2) begin
      slot = slot_of_id[int'(pil_tok[7:2])];
      if (slot >= 0) begin
        length = s_pay[slot] - s_segments[slot] * s_ps[slot];
        if (length > s_ps[slot]) length = s_ps[slot];
        s_segments[slot]++;
        start = real'($signed(pil_tok[45+35+:16]));
        stop = start + real'($signed(pil_tok[45+51+:24])) * real'(length + s_pl[slot]) / 256.0;
        if (stop >= 32768.0 || stop < -32768.0) s_crossings[slot]++;
      end
    end
    if (rst_n && pil_tok_valid && pil_tok[1:0] == 2'd3) begin
      slot = slot_of_id[int'(pil_tok[7:2])];
      if (slot >= 0) s_rate_est[slot] = int'($signed(pil_tok[45+104+:32]));
    end
  end

  // Updates and end reports against the model
  always @(posedge clk) begin
    if (rst_n && pil_upd_valid) begin
      updates_seen++;
      if (slot_of_id[pil_upd_id] >= 0) check_grid(slot_of_id[pil_upd_id], pil_upd_frame - 32'd16);
      check_update();
    end
    if (rst_n && pil_end_valid) begin
      ends_seen++;
      check_end();
      if (slot_of_id[pil_end_id] >= 0) begin
        s_ended[slot_of_id[pil_end_id]] = 1'b1;
        s_end_frame[slot_of_id[pil_end_id]] = pil_end_frame;
        s_end_code[slot_of_id[pil_end_id]] = int'(pil_end_code);
      end
    end
  end

  // Set up one slot
  task automatic add_slot(int id, int rcode, int rolloff, int pl, int ps, int pay, int interp,
                          real residual, real rate, real drift, real snr_db, int after);
    int slot, k, segs, sym;
    real terr;
    slot = n_slots++;
    s_id[slot] = id;
    s_rcode[slot] = rcode;
    s_rolloff[slot] = rolloff;
    s_pl[slot] = pl;
    s_ps[slot] = ps;
    s_pay[slot] = pay;
    s_interp[slot] = interp;
    s_sync[slot] = rnd32();
    s_sync_cfg[slot] = s_sync[slot];
    s_after[slot] = after;
    s_abort_at[slot] = -1;
    s_abort_blocks[slot] = -1;
    s_out_closed[slot] = 1'b0;
    segs = (pay + ps - 1) / ps;
    s_nsym[slot] = 32 + pl * (1 + segs) + pay;
    s_turn_from[slot] = -1;
    s_max_frames[slot] = (s_nsym[slot] + 40) * (4 << rcode);
    s_next[slot] = -1;
    s_f0[slot] = rnd32();
    s_tfrac[slot] = int'(rnd32() % 256);
    terr = (uniform() - 0.5) * 0.4 * real'(1 << rcode);
    s_toff[slot] = real'(32 << rcode) + real'(s_tfrac[slot]) / 256.0 + terr;
    s_freq[slot] = (uniform() - 0.5) * 200000.0;
    s_acq_word[slot] = freq_word(s_freq[slot] - residual);
    s_rate[slot] = rate;
    s_theta[slot] = 2.0 * PI * uniform();
    s_drift[slot] = drift;
    s_amp[slot] = 3000.0;
    s_sigma[slot] = 3000.0 / $sqrt(2.0) * $pow(10.0, -snr_db / 20.0);
    s_last_issue[slot] = -1000;
    s_closed[slot] = 1'b0;
    s_ended[slot] = 1'b0;
    s_end_code[slot] = -1;
    s_llrs[slot] = 0;
    s_errors[slot] = 0;
    s_snr[slot] = 0;
    s_blocks[slot] = 0;
    s_grid_symbol[slot] = 32 + pl - 1;
    s_grid_left[slot] = pay;
    s_grid_worst[slot] = 0.0;
    s_off_grid[slot] = 0;
    s_crossings[slot] = 0;
    s_rate_est[slot] = 0;
    s_wrap_first[slot] = '{0, 0};
    s_wrap_last[slot] = '{0, 0};

    // Lead-in, sync word, pilot blocks and data
    for (k = -LEAD_SYM; k < 0; k++) s_symbol[slot][k] = (rnd32() & 1) ? -1 : 1;
    for (k = 0; k < 32; k++) s_symbol[slot][k] = s_sync[slot][31-k] ? -1 : 1;
    sym = 32;
    for (k = 0; k < pl; k++) s_symbol[slot][sym++] = 1;
    for (int d = 0; d < pay; d++) begin
      s_data_bit[slot][d] = int'(rnd32() & 1);
      s_symbol[slot][sym++] = s_data_bit[slot][d] ? -1 : 1;
      if ((d + 1) % ps == 0 || d == pay - 1) for (k = 0; k < pl; k++) s_symbol[slot][sym++] = 1;
    end
    for (k = sym; k < MAX_SYM; k++) s_symbol[slot][k] = 0;
  endtask

  // Slot with tokens left whose predecessor on the same id has sent its record
  function automatic bit slot_ready(int slot);
    return !s_closed[slot] && (s_after[slot] < 0 || s_out_closed[s_after[slot]]);
  endfunction

  `include "plk_chain_schedule.svh"

  // Issue the next token of a slot, as the context manager would
  task automatic issue(int slot);
    logic [TOK_W-1:0] tok;
    logic [159:0] arg;
    int offset;
    int unsigned frame;
    offset = s_next[slot];
    arg = '0;
    frame = s_f0[slot] + 32'(offset);
    if (offset < 0) begin
      tok = make_tok(1, s_id[slot], s_f0[slot], start_arg(slot));
      slot_of_id[s_id[slot]] = slot;
      pending_tokens++;
    end else if ((s_ended[slot] && frame - s_end_frame[slot] < 32'h8000_0000 && frame != s_end_frame[slot])
                 || offset >= s_max_frames[slot] || offset == s_abort_at[slot]) begin
      // Close at the end frame, or at the last frame issued
      arg[7:0] = 8'h40;
      tok = make_tok(3, s_id[slot], s_ended[slot] ? s_end_frame[slot] : frame - 1, arg);
      s_closed[slot] = 1'b1;
    end else begin
      arg[31:0] = channel_sample(slot, offset);
      tok = make_tok(2, s_id[slot], frame, arg);
    end
    s_next[slot]++;
    s_last_issue[slot] = cycle;
    chz_tok_valid <= 1'b1;
    chz_tok <= tok;
    model_push(tok);
  endtask

  // Run the slots to completion, one token every 4 cycles at most
  task automatic run_slots(string name, int extra_gap);
    longint last_global;
    int rr, slot, active;
    $display("scenario %s: %0d bursts", name, n_slots);
    last_global = -100;
    rr = 0;
    forever begin
      @(negedge clk);
      cycle++;
      chz_tok_valid <= 1'b0;
      if (cycle > WATCHDOG) $fatal(1, "watchdog expired in scenario %s", name);

      active = 0;
      for (int i = 0; i < n_slots; i++) if (!s_closed[i]) active++;
      if (active == 0 && pending_tokens == 0) break;
      if (cycle - last_global < 4 + extra_gap) continue;
      slot = pick_slot(rr);
      if (slot >= 0) begin
        issue(slot);
        last_global = cycle;
      end
    end
    repeat (80) @(negedge clk);
    cycle += 80;
  endtask

  // Drive one token straight into plk_pil, then keep the context's token spacing
  task automatic direct_send(logic [TOK_W-1:0] tok);
    @(negedge clk);
    direct_valid <= 1'b1;
    direct_tok <= tok;
    model_push_pil(tok);
    @(negedge clk);
    direct_valid <= 1'b0;
    repeat (40) @(negedge clk);
  endtask

  // Sync word whose first searched symbol comes straight after START. The first symbol after START has strobe
  // index 9 and the word is placed so that the hit falls on index 39 with exactly 28 agreements, which needs
  // the first symbol's differential bit. START clears the previous symbol, so that bit is 0, as is bit 30 of
  // the differential pattern of a word whose two first bits are equal. plk_tim always starts at index 0, so
  // only a token driven straight into plk_pil reaches this case.
  // Symbol token argument: equal I and Q of one sign, with its strobe index
  function automatic logic [159:0] symbol_arg(int n, int sign);
    logic [159:0] arg = '0;
    arg[15:0] = 16'(sign * 8000);
    arg[31:16] = 16'(sign * 8000);
    arg[32] = 1'b1;
    arg[48:33] = 16'(n);
    return arg;
  endfunction

  // Close a direct context at a frame and let the chain drain
  task automatic direct_close(int id, int unsigned frame, int cycles);
    logic [159:0] arg = '0;
    arg[7:0] = 8'h40;
    direct_send(make_tok(3, id, frame, arg));
    repeat (cycles) @(negedge clk);
    direct_mode <= 1'b0;
  endtask

  task automatic run_first_symbol_sync();
    int unsigned word, pattern, frame;
    logic [159:0] start, arg;
    int id, index, sign, n;
    id = 62;
    word = 32'h3A5C96E1;
    pattern = (word ^ (word >> 1)) & 32'h7FFF_FFFF;
    frame = 32'h0100_0000;
    start = '0;
    start[17:8] = 10'd32;
    start[31:20] = 12'd32;
    start[63:32] = word;
    start[159:128] = frame + 32'd32;
    $display("scenario first-symbol sync: sync word %08h straight into plk_pil", word);
    direct_mode <= 1'b1;

    // Zero the sync buffer first, because the read-back takes one entry from before the first symbol
    direct_send(make_tok(1, id, frame, start));
    for (int t = 1; t <= 4 * 32; t++) begin
      arg = '0;
      if (t % 4 == 0) begin
        arg[32] = 1'b1;
        arg[48:33] = 16'(t / 4 - 1);
      end
      direct_send(make_tok(2, id, frame + 32'(t), arg));
    end
    arg = '0;
    arg[7:0] = 8'h40;
    direct_send(make_tok(3, id, frame + 32'd128, arg));
    repeat (200) @(negedge clk);

    // Send one symbol every fourth token, as plk_tim does at rate code 0
    frame += 32'h1000;
    start[159:128] = frame + 32'd32;
    direct_send(make_tok(1, id, frame, start));
    sign = 1;
    for (int t = 1; t <= 4 * 92 && s_direct_code < 0; t++) begin
      arg = '0;
      if (t % 4 == 0) begin
        // Flip the sign where the pattern wants a change, and miss it three times
        n = 8 + t / 4;
        index = 39 - n;
        if (n > 9 && n <= 39 && (pattern[index] ^ (n == 18 || n == 28 || n == 38))) sign = -sign;
        arg = symbol_arg(n, sign);
      end
      direct_send(make_tok(2, id, frame + 32'(t), arg));
    end
    direct_close(id, s_direct_frame, 400);
    check(s_direct_code == 0 && s_direct_llrs == 32 && s_direct_positive == 32, $sformatf(
          "sync word ending on the first searched symbol's bit found: end code %0d, %0d LLRs, %0d positive",
          s_direct_code, s_direct_llrs, s_direct_positive));
  endtask

  // Sync word ending on the last searched symbol, 24 symbols after its place on time. The symbols
  // before it keep one sign, so that no earlier symbol of the window reaches the threshold, and
  // pilot block 0 must complete on strobe index 63 + PL.
  task automatic run_last_symbol_sync();
    int unsigned word, frame;
    logic [159:0] start, arg;
    int id, n, sign;
    id = 62;
    word = 32'h3A5C96E1;
    frame = 32'h0200_0000;
    start = '0;
    start[17:8] = 10'd32;
    start[31:20] = 12'd32;
    start[63:32] = word;
    start[159:128] = frame + 32'd32;
    $display("scenario last-symbol sync: sync word %08h 24 symbols late, straight into plk_pil", word);
    s_direct_code = -1;
    s_direct_llrs = 0;
    s_direct_positive = 0;
    s_direct_updates = 0;
    s_direct_first_index = -1;
    direct_mode <= 1'b1;

    // Send one symbol every fourth token from strobe index 0, as plk_tim does at rate code 0
    direct_send(make_tok(1, id, frame, start));
    for (int t = 1; t <= 4 * 112 && s_direct_code < 0; t++) begin
      arg = '0;
      if (t % 4 == 0) begin
        n = t / 4 - 1;
        sign = (n >= 32 && n < 64 && word[63-n]) ? -1 : 1;
        arg = symbol_arg(n, sign);
      end
      direct_send(make_tok(2, id, frame + 32'(t), arg));
    end
    direct_close(id, s_direct_frame, 400);
    check(s_direct_first_index == 63 + 8 && s_direct_code == 0 && s_direct_llrs == 32 &&
          s_direct_positive == 32, $sformatf(
          "sync word ending on the last searched symbol found: block 0 on strobe %0d, end code %0d, %0d LLRs, %0d positive",
          s_direct_first_index, s_direct_code, s_direct_llrs, s_direct_positive));
  endtask

  // Report each burst and check it against the transmitted bits
  task automatic report(string name, int max_errors_per_1000);
    for (int slot = 0; slot < n_slots; slot++) begin
      $display("  %s id %0d rate %0d PL %0d PS %0d N %0d interp %0d: end code %0d, %0d LLRs, %0d bit errors, snr %0d/256 dB",
               name, s_id[slot], s_rcode[slot], s_pl[slot], s_ps[slot], s_pay[slot],
               s_interp[slot], s_end_code[slot], s_llrs[slot], s_errors[slot], s_snr[slot]);
      $display("    %0d pilot blocks, worst %0.3f symbol from the grid, %0d off the grid", s_blocks[slot],
               s_grid_worst[slot], s_off_grid[slot]);
      if (max_errors_per_1000 >= 0) begin
        check(s_end_code[slot] == 0 && s_llrs[slot] == s_pay[slot] &&
              s_errors[slot] * 1000 <= max_errors_per_1000 * s_pay[slot],
              $sformatf("%s id %0d complete with its bits", name, s_id[slot]));
      end
    end
  endtask

  initial begin
    int mixed;
    $display("plk_rot to plk_llr against the reference model");
    if (plk_model_config(NUM_CH, NUM_CTX, ACQ_N, MAX_PILOT_SPACING, MAX_PAYLOAD) != 0)
      $fatal(1, "model configuration: %s", plk_model_error());
    plk_chain_reset();
    chz_tok_valid = 1'b0;
    chz_tok = '0;
    for (int i = 0; i < NUM_CTX; i++) slot_of_id[i] = -1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Every rate, both roll-offs, both pilot lengths, residuals across a quarter bin
    n_slots = 0;
    for (int r = 0; r < 4; r++) begin
      for (int a = 0; a < 2; a++) begin
        add_slot(2 * r + a, r, a, a ? 16 : 8, (r == 3) ? 64 : 32 + 32 * a, 96 + 40 * r, a,
                 (a ? 1.0 : -1.0) * (100.0 + 70.0 * r), (uniform() - 0.5) * 2000.0,
                 (uniform() - 0.5) * 4e-4, 25.0, -1);
      end
    end
    run_slots("rates", 0);
    report("rates", 0);

    // Residuals at the edge of a quarter bin at 20 ksym/s with long spacing
    n_slots = 0;
    add_slot(20, 3, 0, 16, 256, 300, 0, 312.5, 1000.0, 1e-4, 25.0, -1);
    add_slot(21, 3, 1, 16, 256, 300, 1, -312.5, -1000.0, -1e-4, 25.0, -1);
    add_slot(22, 2, 0, 8, 128, 260, 1, 300.0, 800.0, 0.0, 25.0, -1);
    run_slots("edge", 0);
    report("edge", 0);
    for (int slot = 0; slot < 2; slot++)
      check(s_crossings[slot] > 0, $sformatf(
            "id %0d, %0s interpolation: carrier phase passes plus or minus pi between pilots in %0d of %0d segments",
            s_id[slot], s_interp[slot] ? "quadratic" : "linear", s_crossings[slot], s_segments[slot]));

    // The demodulation target's operating point, Eb/N0 of 7.39 dB at 32 samples per symbol
    n_slots = 0;
    add_slot(23, 3, 0, 16, 256, 512, 0, 200.0, -700.0, 1e-5, 7.39 - 15.05, -1);
    add_slot(24, 3, 1, 16, 256, 512, 1, -280.0, 900.0, -1e-5, 7.39 - 15.05, -1);
    run_slots("target", 0);
    report("target", 20);

    // Timing drift large enough to wrap the interpolator at most block ends. This lies beyond the drift that
    // plk_tim follows, where a slip is possible at low SNR, and is checked at 25 dB only.
    n_slots = 0;
    add_slot(30, 0, 0, 8, 32, 400, 0, 150.0, 0.0, 3e-3, 25.0, -1);
    add_slot(31, 1, 1, 16, 48, 400, 1, -250.0, 500.0, -2.5e-3, 25.0, -1);
    run_slots("wrap", 0);
    report("wrap", 20);
    check(wraps[30] > 0 && wraps[31] > 0, $sformatf("interpolator wraps inside the bursts (%0d, %0d)",
                                                    wraps[30], wraps[31]));

    // One context alone at the highest token rate, pilot blocks inside the backlog
    n_slots = 0;
    add_slot(40, 0, 0, 8, 32, 256, 1, 312.5, 1000.0, 1e-4, 25.0, -1);
    run_slots("catch-up", 0);
    report("catch-up", 0);

    // Farrow wraps on the first and the last pilot symbol of a block, at the largest drift that plk_tim follows.
    // The timing blocks end every 64 symbols, which meets the first pilot of every third block and the symbol
    // after the last pilot of the next block at PL 16 and PS 32, and two of every five blocks at PL 8. The
    // t_sync fraction steps by an eighth of a sample from burst to burst, so that the interpolation fraction
    // crosses its boundary at a different block end in each burst.
    n_slots = 0;
    for (int group = 0; group < 4; group++) begin
      for (int i = 0; i < 8; i++) begin
        int slot;
        slot = n_slots;
        add_slot(8 * group + i, 0, i % 2, group % 2 ? 8 : 16, 32, 1600, (i / 2) % 2, (uniform() - 0.5) * 600.0,
                 0.0, group < 2 ? DRIFT_LIMIT : -DRIFT_LIMIT, 25.0, -1);
        s_toff[slot] += real'(32 * i - s_tfrac[slot]) / 256.0;
        s_tfrac[slot] = 32 * i;
      end
    end
    run_slots("wrap-pilot", 0);
    report("wrap-pilot", 0);
    for (int group = 0; group < 4; group++) begin
      int direction, first, last, off;
      direction = group < 2 ? 1 : 0;
      first = 0;
      last = 0;
      off = 0;
      for (int slot = 8 * group; slot < 8 * group + 8; slot++) begin
        first += s_wrap_first[slot][direction];
        last += s_wrap_last[slot][direction];
        off += s_off_grid[slot];
      end
      check(first > 0 && last > 0 && off == 0, $sformatf(
            "PL %0d, drift %0.1e: %0d wraps with %0s on the first and %0d on the last pilot symbol, on the grid",
            s_pl[8 * group], s_drift[8 * group], first,
            direction ? "no strobe in a symbol" : "two strobes in a symbol", last));
    end

    // The largest drift that plk_tim follows, at the lowest and the highest symbol rate
    n_slots = 0;
    add_slot(44, 3, 0, 16, 256, 2048, 1, 200.0, 500.0, DRIFT_LIMIT, 25.0, -1);
    add_slot(45, 3, 1, 16, 256, 2048, 0, -200.0, -500.0, -DRIFT_LIMIT, 25.0, -1);
    add_slot(46, 0, 1, 8, 128, 2048, 1, 250.0, 0.0, DRIFT_LIMIT, 25.0, -1);
    add_slot(47, 0, 0, 8, 128, 2048, 0, -250.0, 0.0, -DRIFT_LIMIT, 25.0, -1);
    run_slots("drift-limit", 0);
    report("drift-limit", 0);
    for (int slot = 0; slot < 4; slot++)
      check(s_off_grid[slot] == 0 && s_blocks[slot] > 0, $sformatf(
            "id %0d at rate code %0d follows a drift of %0.1e on the grid, worst %0.3f symbol", s_id[slot],
            s_rcode[slot], s_drift[slot], s_grid_worst[slot]));

    // Doppler rate of plus and minus 1 kHz/s at every symbol rate
    n_slots = 0;
    for (int r = 0; r < 4; r++) begin
      add_slot(36 + 2 * r, r, r % 2, 16, 256, r < 2 ? 2048 : 1024, 1, 150.0, 1000.0, 1e-5, 25.0, -1);
      add_slot(37 + 2 * r, r, 1 - r % 2, 16, 256, r < 2 ? 2048 : 1024, 0, -150.0, -1000.0, -1e-5, 25.0, -1);
    end
    run_slots("doppler", 0);
    report("doppler", 0);
    for (int slot = 0; slot < 8; slot++) begin
      real estimate;
      estimate = real'(s_rate_est[slot]) * 640000.0 * 640000.0 / 4294967296.0 / 65536.0;
      check(estimate - s_rate[slot] < 500.0 && s_rate[slot] - estimate < 500.0, $sformatf(
            "id %0d at rate code %0d: Doppler rate %0.0f Hz/s estimated as %0.0f Hz/s", s_id[slot],
            s_rcode[slot], s_rate[slot], estimate));
    end

    // Wrong sync word, a carrier that turns by half a turn every segment, a close before the first data
    n_slots = 0;
    add_slot(50, 1, 0, 8, 32, 128, 0, 0.0, 0.0, 0.0, 25.0, -1);
    s_sync_cfg[0] = s_sync[0] ^ 32'h00FF_0F33;
    s_max_frames[0] = 120 * 8;
    add_slot(51, 2, 0, 8, 32, 600, 0, 50.0, 0.0, 0.0, 25.0, -1);
    s_turn_from[1] = 32 + 8 + 3 * 40;
    add_slot(52, 0, 1, 16, 64, 100, 0, 0.0, 0.0, 0.0, 25.0, -1);
    s_abort_at[2] = 0;
    run_slots("ends", 0);
    report("ends", -1);
    check(s_end_code[0] == 1 && s_llrs[0] == 0, "wrong sync word ends as sync not found");
    check(s_end_code[1] == 2 && s_llrs[1] > 0 && s_llrs[1] % 32 == 0,
          "burst whose carrier turns by half a turn every segment ends on loss of lock with whole segments");
    check(s_end_code[2] == -1 && s_llrs[2] == 0, "close before the first data token");

    run_first_symbol_sync();
    run_last_symbol_sync();

    // Close during a long readout, id reused at once, others interleaved
    n_slots = 0;
    add_slot(60, 0, 0, 16, 512, 1024, 0, 80.0, 0.0, 0.0, 25.0, -1);
    for (int i = 1; i < 8; i++)
      add_slot(52 + i, int'(rnd32() % 2), i % 2, 8, 64, 256, i % 2, (uniform() - 0.5) * 600.0,
               0.0, 0.0, 25.0, -1);
    s_abort_blocks[0] = 1;
    add_slot(60, 1, 1, 8, 32, 64, 0, -40.0, 0.0, 0.0, 25.0, 0);
    run_slots("reuse", 0);
    report("reuse", -1);
    check(s_llrs[0] == 512, $sformatf("aborted burst keeps its one closed segment (%0d LLRs)", s_llrs[0]));
    check(s_end_code[8] == 0 && s_llrs[8] == 64 && s_errors[8] == 0, "reused id gives its own burst");

    // Many contexts interleaved with random formats
    n_slots = 0;
    for (int id = 0; id < 24; id++) begin
      add_slot(id + 8, int'(rnd32() % 2), int'(rnd32() % 2), (rnd32() & 1) ? 16 : 8,
               32 + int'(rnd32() % 97), 40 + int'(rnd32() % 200), int'(rnd32() % 2),
               (uniform() - 0.5) * 625.0, (uniform() - 0.5) * 2000.0, (uniform() - 0.5) * 4e-4,
               20.0, -1);
    end
    run_slots("interleaved", 0);
    report("interleaved", 0);

    check(grid_off == 0 && grid_blocks > 0, $sformatf(
          "%0d pilot blocks completed on the symbol that the grid puts there", grid_blocks));
    check(updates_seen == plk_upd_count() && updates_seen > 0, $sformatf(
          "%0d updates equal the model", updates_seen));
    check(ends_seen == plk_end_count(), $sformatf("%0d end reports equal the model", ends_seen));
    check(mismatches == 0, $sformatf("all stage outputs equal the model (%0d mismatches)",
                                     mismatches));
    check(left_over() == 0, $sformatf("no expected token left over (%0d)", left_over()));

    finish_test("plk_chain_tb");
  end

endmodule