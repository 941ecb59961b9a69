// Rotator, matched filter and timing stage test

module plk_rot_tb;
  import plk_model_pkg::*;

  parameter int NUM_CTX = 64;

  localparam int MAX_PILOT_SPACING = 512;

  localparam int MAX_SLOTS = NUM_CTX;
  localparam int MAX_SYM = 1100;
  localparam int LEAD_SYM = 16;
  localparam longint WATCHDOG = 64'd4000000;
  localparam longint unsigned RNG_SEED = 64'h9e3779b97f4a7c15;

  // Low-SNR scenario
  localparam real NOISE_EBN0_DB = 4.0;
  localparam real NOISE_LOSS_DB = 0.3;

  `include "plk_chain_wires.svh"
  `include "plk_chain_front.svh"
  `include "plk_chain_results.svh"
  `include "plk_chain_random.svh"
  `include "plk_chain_channel.svh"
  `include "plk_chain_score.svh"

  // Burst settings of this bench
  int s_nframes[NUM_CTX];
  bit s_quality[NUM_CTX];
  int s_upd_every[NUM_CTX];
  int s_upd_delay[NUM_CTX];
  bit s_done[NUM_CTX];

  // No carrier turns in this bench
  function automatic real carrier_turn(int slot, real symbols);
    return 0.0;
  endfunction

  // Strobes seen at the output, by context id
  real y_re[NUM_CTX][0:MAX_SYM+63];
  real y_im[NUM_CTX][0:MAX_SYM+63];
  int strobes[NUM_CTX];
  int samples_seen[NUM_CTX];
  int last_strobe_sample[NUM_CTX];
  int wraps_short[NUM_CTX];
  int wraps_long[NUM_CTX];
  int slot_of_id[NUM_CTX];

  // Frame of an update sent past the end of a burst
  int unsigned stale_frame;

  // Recorded low-SNR burst: start argument, updates, symbols and channel samples
  localparam int CASE_UPD_BASE = 8;
  localparam int CASE_SYM_BASE = 40;
  localparam int CASE_SYMBOLS = 472;
  localparam int CASE_SMP_BASE = 512;
  localparam int CASE_FRAMES = 13312;
  logic [31:0] case_words[0:CASE_SMP_BASE+CASE_FRAMES-1];
  int case_slot = -1;

  // Largest t_sync error handed to plk_tim, in symbols
  real sync_error = 0.05;

  // Updates waiting to be sent
  typedef struct {
    longint due;
    int id;
    int unsigned frame;
    int unsigned freq;
    int unsigned rate;
  } upd_t;
  upd_t upd_queue[$];
  int updates_sent;
  int updates_latest;

  function automatic logic [159:0] start_arg(int slot);
    logic [159:0] arg;
    arg = '0;
    arg[1:0] = 2'(s_rcode[slot]);
    arg[2] = s_rolloff[slot][0];
    arg[79:72] = 8'(s_tfrac[slot]);
    arg[111:80] = s_acq_word[slot];
    arg[159:128] = s_f0[slot] + 32'(32 << s_rcode[slot]);
    return arg;
  endfunction

  // Run one token through the reference model
  task automatic model_push(logic [TOK_W-1:0] tok);
    bit [TOK_W-1:0] out_rot, out_mf, out_tim;
    int n;
    n = plk_stage_push_tok(STAGE_ROT, tok);
    void'(plk_stage_out_tok(STAGE_ROT, 0, out_rot));
    plk_stage_out_clear(STAGE_ROT);
    n += plk_stage_push_tok(STAGE_MF, out_rot);
    void'(plk_stage_out_tok(STAGE_MF, 0, out_mf));
    plk_stage_out_clear(STAGE_MF);
    n += plk_stage_push_tok(STAGE_TIM, out_mf);
    void'(plk_stage_out_tok(STAGE_TIM, 0, out_tim));
    plk_stage_out_clear(STAGE_TIM);
    if (n != 3) $fatal(1, "reference model refused a token: %s", plk_model_error());
    exp_rot.push_back(out_rot);
    exp_mf.push_back(out_mf);
    exp_tim.push_back(out_tim);
  endtask

  // Count samples at full scale, to show that saturation is reached
  int saturated[3];

  function automatic bit full_scale(logic [TOK_W-1:0] tok);
    logic [15:0] re, im;
    re = tok[45+:16];
    im = tok[45+16+:16];
    return tok[1:0] == 2'd2 && tok[45+32]
        && (re == 16'h7fff || re == 16'h8000 || im == 16'h7fff || im == 16'h8000);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (rot_tok_valid && full_scale(rot_tok)) saturated[0]++;
      if (mf_tok_valid && full_scale(mf_tok)) saturated[1]++;
      if (tim_tok_valid && full_scale(tim_tok)) saturated[2]++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      compare_front();
      if (tim_tok_valid) collect(tim_tok);
    end
  end

  // Keep strobes and spacing for the quality checks
  task automatic collect(logic [TOK_W-1:0] tok);
    int id, k, gap;
    id = int'(tok[7:2]);
    if (tok[1:0] != 2'd2 || !tok[45+32]) return;
    k = int'(tok[45+33+:16]);
    if (k < MAX_SYM + 64) begin
      y_re[id][k] = real'($signed(tok[45+:16]));
      y_im[id][k] = real'($signed(tok[45+16+:16]));
    end
    strobes[id]++;
  endtask

  always @(posedge clk) begin
    int id;
    if (rst_n && mf_tok_valid && mf_tok[1:0] == 2'd2 && mf_tok[45+32]) begin
      id = int'(mf_tok[7:2]);
      samples_seen[id]++;
    end
  end

  // Spacing between strobes, taken from the timing stage inputs and outputs
  always @(posedge clk) begin
    int id, gap;
    if (rst_n && tim_tok_valid && tim_tok[1:0] == 2'd2 && tim_tok[45+32]) begin
      id  = int'(tim_tok[7:2]);
      gap = samples_seen[id] - last_strobe_sample[id];
      if (last_strobe_sample[id] >= 0) begin
        if (gap == 3) wraps_short[id]++;
        if (gap == 5) wraps_long[id]++;
      end
      last_strobe_sample[id] <= samples_seen[id];
    end
  end

  // Set up one slot
  task automatic add_slot(int id, int rcode, int rolloff, int nsym, real residual, real rate,
                          real drift, real amp, bit quality, int upd_every, int upd_delay);
    int  slot;
    real terr;
    slot = n_slots++;
    id = id % NUM_CTX;
    s_id[slot] = id;
    s_rcode[slot] = rcode;
    s_rolloff[slot] = rolloff;
    s_nsym[slot] = nsym;
    s_nframes[slot] = (nsym + 16) * (4 << rcode);
    s_next[slot] = -1;
    s_f0[slot] = rnd32();
    s_tfrac[slot] = int'(rnd32() % 256);
    terr = (uniform() - 0.5) * 2.0 * sync_error * 4.0 * real'(1 << rcode);
    s_toff[slot] = real'(32 << rcode) + real'(s_tfrac[slot]) / 256.0 + terr;
    s_freq[slot] = (uniform() - 0.5) * 200000.0;
    s_acq_word[slot] = freq_word(s_freq[slot] - residual);
    s_rate[slot] = rate;
    s_theta[slot] = 2.0 * PI * uniform();
    s_drift[slot] = drift;
    s_amp[slot] = amp;
    s_sigma[slot] = amp / 40.0;
    s_quality[slot] = quality;
    s_upd_every[slot] = upd_every;
    s_upd_delay[slot] = upd_delay;
    s_last_issue[slot] = -1000;
    s_done[slot] = 1'b0;
    for (int k = -LEAD_SYM; k < nsym; k++) s_symbol[slot][k] = (rnd32() & 1) ? -1 : 1;
    slot_of_id[id] = slot;
    strobes[id] = 0;
    samples_seen[id] = 0;
    last_strobe_sample[id] = -1;
    wraps_short[id] = 0;
    wraps_long[id] = 0;
  endtask

  // Slot with tokens left
  function automatic bit slot_ready(int slot);
    return !s_done[slot];
  endfunction

  `include "plk_chain_schedule.svh"

  // Issue the next token of a slot
  task automatic issue(int slot);
    logic [TOK_W-1:0] tok;
    logic [159:0] arg;
    int offset;
    real rel_s;
    upd_t upd;
    offset = s_next[slot];
    arg = '0;
    if (offset < 0) begin
      if (slot == case_slot) begin
        for (int w = 0; w < 5; w++) arg[32*w+:32] = case_words[w];
      end else begin
        arg = start_arg(slot);
      end
      tok = make_tok(1, s_id[slot], s_f0[slot], arg);
    end else if (offset < s_nframes[slot]) begin
      arg[31:0] = (slot == case_slot) ? case_words[CASE_SMP_BASE+offset] :
          channel_sample(slot, offset);
      tok = make_tok(2, s_id[slot], s_f0[slot] + 32'(offset), arg);

      // Replay the recorded updates LAMBDA frames ahead of their frames
      if (slot == case_slot) begin
        for (int u = 0; u < int'(case_words[CASE_UPD_BASE]); u++) begin
          if (case_words[CASE_UPD_BASE+1+3*u] == 32'(offset + 16)) begin
            upd.due = cycle + 40;
            upd.id = s_id[slot];
            upd.frame = s_f0[slot] + case_words[CASE_UPD_BASE+1+3*u];
            upd.freq = case_words[CASE_UPD_BASE+2+3*u];
            upd.rate = case_words[CASE_UPD_BASE+3+3*u];
            upd_queue.push_back(upd);
          end
        end
      end

      // Schedule an update as plk_pil would, LAMBDA frames ahead
      if (s_upd_every[slot] != 0 && offset > 0 && (offset % s_upd_every[slot]) == 0) begin
        rel_s = (real'(offset + 16) - s_toff[slot]) / FS;
        upd.due = cycle + longint'(s_upd_delay[slot] > 0 ? s_upd_delay[slot] : 40 + int'(rnd32() % 470));
        upd.id = s_id[slot];
        upd.frame = s_f0[slot] + 32'(offset + 16);
        upd.freq = freq_word(s_freq[slot] + s_rate[slot] * rel_s);
        upd.rate = int'($rtoi($floor(s_rate[slot] * 281474976710656.0 / (FS * FS) + 0.5)));
        upd_queue.push_back(upd);
      end
    end else begin
      arg = '0;
      tok = make_tok(3, s_id[slot], s_f0[slot] + 32'(offset), arg);
      s_done[slot] = 1'b1;
    end
    s_next[slot]++;
    s_last_issue[slot] = cycle;
    chz_tok_valid <= 1'b1;
    chz_tok <= tok;
    model_push(tok);
  endtask

  // Run the slots to completion, one token every 4 cycles at most
  task automatic run_slots(string name, int extra_gap, longint reset_at);
    longint last_global;
    int rr, slot, active;
    $display("scenario %s: %0d bursts", name, n_slots);
    last_global = -100;
    rr = 0;
    forever begin
      @(negedge clk);
      cycle++;
      chz_tok_valid <= 1'b0;
      pil_upd_valid <= 1'b0;
      if (cycle > WATCHDOG) $fatal(1, "watchdog expired in scenario %s", name);

      // Pull reset in mid-traffic when asked
      if (reset_at > 0 && cycle == reset_at) begin
        $display("  reset at cycle %0d with %0d tokens in flight", cycle, exp_tim.size());
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        exp_rot.delete();
        exp_mf.delete();
        exp_tim.delete();
        upd_queue.delete();
        plk_chain_reset();
        for (int i = 0; i < n_slots; i++) begin
          s_next[i] = -1;
          s_done[i] = 1'b0;
          s_last_issue[i] = -1000;
          strobes[s_id[i]] = 0;
          samples_seen[s_id[i]] = 0;
          last_strobe_sample[s_id[i]] = -1;
        end
        reset_at = 0;

        // Present a token in the first cycle after reset
        rst_n <= 1'b1;
        issue(0);
        last_global = cycle;
        continue;
      end

      // Send updates that are due
      for (int i = 0; i < upd_queue.size(); i++) begin
        if (upd_queue[i].due <= cycle) begin
          pil_upd_valid <= 1'b1;
          pil_upd_id <= 6'(upd_queue[i].id);
          pil_upd_frame <= upd_queue[i].frame;
          pil_upd_freq <= upd_queue[i].freq;
          pil_upd_rate <= upd_queue[i].rate;
          void'(plk_rot_update(
              upd_queue[i].id, upd_queue[i].frame, int'(upd_queue[i].freq), int'(upd_queue[i].rate)
          ));
          updates_sent++;
          upd_queue.delete(i);
          break;
        end
      end

      // Pick the next eligible slot round-robin
      active = 0;
      for (int i = 0; i < n_slots; i++) if (!s_done[i]) active++;
      if (active == 0 && exp_tim.size() == 0 && upd_queue.size() == 0) break;
      if (cycle - last_global < 4 + extra_gap) continue;
      slot = pick_slot(rr);
      if (slot >= 0) begin
        issue(slot);
        last_global = cycle;
      end
    end
    repeat (40) @(negedge clk);
    cycle += 40;
  endtask

  // Bit error probability of coherent BPSK
  function automatic real bpsk_ber(real ebn0_db);
    real x, t, erfc;
    x = $sqrt(10.0 ** (ebn0_db / 10.0));
    t = 1.0 / (1.0 + 0.3275911 * x);
    erfc = t * (0.254829592 + t * (-0.284496736 + t * (1.421413741 + t * (-1.453152027
        + t * 1.061405429)))) * $exp(-x * x);
    return 0.5 * erfc;
  endfunction

  // Coherent decisions with the carrier phase taken from the known symbols
  task automatic coherent_ber(string name, real ebn0_db, real loss_db);
    int id, errors, total;
    real sum_re, sum_im, norm, c, s, ber, bound;
    errors = 0;
    total  = 0;
    for (int slot = 0; slot < n_slots; slot++) begin
      id = s_id[slot];
      sum_re = 0.0;
      sum_im = 0.0;
      for (int k = 80; k < s_nsym[slot]; k++) begin
        sum_re += y_re[id][k] * real'(s_symbol[slot][k-8]);
        sum_im += y_im[id][k] * real'(s_symbol[slot][k-8]);
      end
      norm = $sqrt(sum_re * sum_re + sum_im * sum_im);
      c = sum_re / norm;
      s = sum_im / norm;
      for (int k = 80; k < s_nsym[slot]; k++) begin
        total++;
        if ((y_re[id][k] * c + y_im[id][k] * s >= 0.0) != (s_symbol[slot][k-8] > 0)) errors++;
      end

      // Measure the symbol SNR on the in-phase rail
      begin
        real m, v, e, q;
        int cnt;
        m   = 0.0;
        v   = 0.0;
        cnt = 0;
        q   = 0.0;
        for (int k = 80; k < s_nsym[slot]; k++) begin
          m += (y_re[id][k] * c + y_im[id][k] * s) * real'(s_symbol[slot][k-8]);
          q += (y_im[id][k] * c - y_re[id][k] * s) ** 2;
          cnt++;
        end
        m = m / cnt;
        for (int k = 80; k < s_nsym[slot]; k++) begin
          e = (y_re[id][k] * c + y_im[id][k] * s) * real'(s_symbol[slot][k-8]) - m;
          v += e * e;
        end
        v = v / cnt;
        q = q / cnt;
        $display("  %s id %0d: symbol SNR %0.2f dB, ideal %0.2f dB, quadrature rail std %0.1f",
                 name, id, 10.0 * $log10(m * m / v), ebn0_db + 3.0103, $sqrt(q));
      end
    end
    ber   = real'(errors) / real'(total);
    bound = bpsk_ber(ebn0_db - loss_db);
    $display(
        "  %s: bit error rate %0.5f over %0d symbols at Eb/N0 %0.1f dB, theory %0.5f, bound %0.5f",
        name, ber, total, ebn0_db, bpsk_ber(ebn0_db), bound);
    check(ber <= bound, $sformatf("%s bit error rate within %0.1f dB of theory", name, loss_db));
  endtask

  // Check that every block of 64 strobes lines up with symbol k - 8 and not a neighbour
  task automatic no_slip(string name, int slot);
    int id, blocks, slips;
    real corr[3];
    id = s_id[slot];
    blocks = 0;
    slips = 0;
    for (int k0 = 72; k0 + 64 <= strobes[id]; k0 += 64) begin
      for (int shift = -1; shift <= 1; shift++) begin
        corr[shift+1] = 0.0;
        for (int k = k0; k < k0 + 64; k++) begin
          corr[shift+1] += (y_re[id][k] * y_re[id][k-1] + y_im[id][k] * y_im[id][k-1])
              * real'(s_symbol[slot][k-8+shift] * s_symbol[slot][k-9+shift]);
        end
      end
      blocks++;
      if (corr[0] >= corr[1] || corr[2] >= corr[1]) begin
        slips++;
        $display(
            "  %s id %0d: strobes %0d to %0d off the symbol grid (correlation %0.3g, %0.3g, %0.3g)",
            name, id, k0, k0 + 63, corr[0], corr[1], corr[2]);
      end
    end
    $display("  %s id %0d: %0d strobes, %0d of %0d blocks slipped", name, id, strobes[id], slips,
             blocks);
    check(blocks >= 4 && slips == 0, $sformatf("%s id %0d on the symbol grid", name, id));
  endtask

  // Check symbol decisions against the transmitted stream
  task automatic quality(string name);
    int slot, id, errors, total, k0, k1;
    real d;
    for (slot = 0; slot < n_slots; slot++) begin
      if (!s_quality[slot]) continue;
      id = s_id[slot];
      errors = 0;
      total = 0;
      k0 = 8 + 72;
      k1 = 8 + s_nsym[slot] - 8;
      for (int k = k0; k < k1; k++) begin
        d = y_re[id][k] * y_re[id][k-1] + y_im[id][k] * y_im[id][k-1];
        total++;
        if ((d >= 0.0) != (s_symbol[slot][k-8] == s_symbol[slot][k-9])) errors++;
      end
      $display(
          "  %s id %0d rate %0d roll-off %0d: %0d strobes, %0d of %0d decisions wrong, wraps %0d/%0d",
          name, id, s_rcode[slot], s_rolloff[slot], strobes[id], errors, total, wraps_short[id],
          wraps_long[id]);
      check(total > 0 && errors * 100 <= total, $sformatf(
            "%s id %0d symbols on the stream grid", name, id));
    end
  endtask

  initial begin
    int wraps;
    bit ok;
    $display("plk_rot, plk_mf and plk_tim against the reference model");
    if (plk_model_config(NUM_CH, NUM_CTX, ACQ_N, MAX_PILOT_SPACING, MAX_PAYLOAD) != 0)
      $fatal(1, "model configuration: %s", plk_model_error());
    plk_chain_reset();
    chz_tok_valid = 1'b0;
    chz_tok = '0;
    pil_upd_valid = 1'b0;
    pil_upd_id = '0;
    pil_upd_frame = '0;
    pil_upd_freq = '0;
    pil_upd_rate = '0;
    for (int i = 0; i < NUM_CTX; i++) last_strobe_sample[i] = -1;
    repeat (5) @(negedge clk);
    rst_n   = 1'b1;

    // Every rate and both roll-offs, residual offsets across a quarter bin
    n_slots = 0;
    for (int r = 0; r < 4; r++) begin
      for (int a = 0; a < 2; a++) begin
        add_slot(2 * r + a, r, a, 160, (uniform() - 0.5) * 625.0, (uniform() - 0.5) * 2000.0,
                 (uniform() - 0.5) * 4e-4, 3000.0, 1'b1, 0, 0);
      end
    end
    run_slots("rates", 0, 0);
    quality("rates");

    // Timing drift large enough to wrap the interpolator
    n_slots = 0;
    add_slot(3, 0, 0, 1000, 100.0, 0.0, 6e-4, 3000.0, 1'b1, 0, 0);
    add_slot(9, 0, 1, 1000, -200.0, 500.0, -6e-4, 3000.0, 1'b1, 0, 0);
    add_slot(40, 1, 1, 1000, 312.5, 0.0, 5e-4, 3000.0, 1'b1, 0, 0);
    add_slot(63, 1, 0, 1000, -312.5, -1000.0, -5e-4, 3000.0, 1'b1, 0, 0);
    run_slots("wrap", 0, 0);
    quality("wrap");
    wraps = 0;
    for (int i = 0; i < n_slots; i++) wraps += wraps_short[s_id[i]] + wraps_long[s_id[i]];
    check(wraps > 0, "Farrow wraps seen");

    // Updates at the latest moment while one context catches up
    n_slots = 0;
    updates_sent = 0;
    add_slot(5, 0, 0, 300, 312.5, 1000.0, 1e-4, 3000.0, 1'b1, 40, 511);
    add_slot(6, 0, 1, 300, -312.5, -1000.0, -1e-4, 3000.0, 1'b1, 37, 0);
    add_slot(7, 1, 0, 200, 250.0, 800.0, 0.0, 3000.0, 1'b1, 53, 0);
    run_slots("catch-up", 0, 0);
    quality("catch-up");
    check(updates_sent > 20, $sformatf("%0d updates applied in catch-up", updates_sent));

    // All contexts interleaved, amplitudes up to saturation
    n_slots = 0;
    for (int id = 0; id < NUM_CTX; id++) begin
      add_slot(id, int'(rnd32() % 2), int'(rnd32() % 2), 40 + int'(rnd32() % 40),
               (uniform() - 0.5) * 625.0, (uniform() - 0.5) * 2000.0, (uniform() - 0.5) * 4e-4,
               (id % 16 == 0) ? 60000.0 : (id % 8 == 0) ? 30000.0 : 500.0 + 8000.0 * uniform(),
               1'b0, 29, 0);
    end
    run_slots("interleaved", 2, 0);
    $display("  full-scale outputs: %0d rot, %0d mf, %0d tim", saturated[0], saturated[1],
             saturated[2]);
    check(saturated[0] > 0 && saturated[1] > 0 && saturated[2] > 0,
          "every stage reaches full scale");

    // An update left over from an ended burst must not reach the next burst on its id
    n_slots = 0;
    add_slot(30, 0, 0, 40, 100.0, 0.0, 0.0, 3000.0, 1'b0, 0, 0);
    s_upd_every[0] = s_nframes[0] - 1;
    stale_frame = s_f0[0] + 32'(s_nframes[0] + 15);
    run_slots("stale-update", 0, 0);
    n_slots = 0;
    add_slot(30, 0, 0, 120, 100.0, 0.0, 0.0, 3000.0, 1'b1, 0, 0);
    s_f0[0] = stale_frame - 32'd10;
    run_slots("after-stale", 0, 0);
    quality("after-stale");

    // Acquisition timing off by up to 0.45 symbol, corrected by the first block
    n_slots = 0;
    sync_error = 0.45;
    for (int r = 0; r < 4; r++) begin
      add_slot(24 + r, r, r % 2, 160, 0.0, 0.0, 0.0, 3000.0, 1'b1, 0, 0);
    end
    sync_error = 0.05;
    run_slots("sync-error", 0, 0);
    quality("sync-error");

    // Low SNR at 20 ksym/s, for the implementation loss of the front chain
    n_slots = 0;
    for (int i = 0; i < 8; i++) begin
      add_slot(16 + i, 3, i % 2, 1000, 0.0, 0.0, (uniform() - 0.5) * 2e-4, 1500.0, 1'b0, 0, 0);
      s_sigma[n_slots-1] = 1500.0 * $sqrt(32.0 / (2.0 * 10.0 ** (NOISE_EBN0_DB / 10.0)));
    end
    run_slots("noise", 0, 0);
    coherent_ber("noise", NOISE_EBN0_DB, NOISE_LOSS_DB);

    // Recorded low-SNR burst whose first timing estimate is nearly half a symbol off
    begin
      string case_file;
      if (!$value$plusargs("slip_case=%s", case_file)) case_file = "";
      n_slots = 0;
      if (case_file != "") begin
        $readmemh(case_file, case_words);
        add_slot(52, 3, 0, CASE_SYMBOLS - 8 - 16, 0.0, 0.0, 0.0, 0.0, 1'b0, 0, 0);
        case_slot = 0;
        s_rolloff[0] = int'(case_words[0][2]);
        s_f0[0] = case_words[4] - 32'(32 << 3);
        s_nframes[0] = CASE_FRAMES;
        for (int k = 0; k < CASE_SYMBOLS; k++) begin
          s_symbol[0][k-8] = case_words[CASE_SYM_BASE+k][0] ? -1 : 1;
        end
        run_slots("slip", 0, 0);
        no_slip("slip", 0);
        case_slot = -1;
      end else begin
        check(1'b0, "slip case file given with +slip_case");
      end
    end

    // Reset in mid-traffic, then start again at once
    n_slots = 0;
    add_slot(11, 2, 0, 120, 100.0, 0.0, 0.0, 3000.0, 1'b1, 0, 0);
    add_slot(12, 0, 1, 120, -100.0, 0.0, 0.0, 3000.0, 1'b1, 31, 0);
    add_slot(13, 3, 1, 100, 0.0, 0.0, 0.0, 3000.0, 1'b1, 0, 0);
    run_slots("reset", 0, longint'(cycle) + 20000);
    quality("reset");

    check(mismatches == 0, $sformatf(
          "all stage outputs equal the model (%0d mismatches)", mismatches));
    check(exp_rot.size() == 0 && exp_mf.size() == 0 && exp_tim.size() == 0, "no token lost");

    finish_test("plk_rot_tb");
  end

endmodule