// Pilot, interpolator and soft-bit stages against the reference model

module plk_pil_tb;
  import plk_model_pkg::*;

  parameter int NUM_CTX = 64;
  parameter int MAX_PILOT_SPACING = 512;

  localparam int MAX_SLOTS = 64;
  localparam int MAX_SYM = 1600;
  localparam longint WATCHDOG = 64'd20000000;
  localparam longint unsigned RNG_SEED = 64'h9e3779b97f4a7c15;

  `include "plk_chain_wires.svh"

  assign pil_in_valid = tim_tok_valid;
  assign pil_in_tok = tim_tok;

  `include "plk_chain_back.svh"
  `include "plk_chain_results.svh"
  `include "plk_chain_random.svh"
  `include "plk_chain_score.svh"

  // Bursts at symbol level, as plk_tim would deliver them
  int n_slots;
  int s_id[MAX_SLOTS];
  int s_rcode[MAX_SLOTS];
  int s_pl[MAX_SLOTS];
  int s_ps[MAX_SLOTS];
  int s_pay[MAX_SLOTS];
  int s_interp[MAX_SLOTS];
  int unsigned s_sync[MAX_SLOTS];
  int unsigned s_f0[MAX_SLOTS];
  int s_nsym[MAX_SLOTS];
  int s_next[MAX_SLOTS];
  int s_strobe[MAX_SLOTS];
  int s_close_at[MAX_SLOTS];
  real s_phase[MAX_SLOTS];
  real s_step[MAX_SLOTS];
  real s_amp[MAX_SLOTS];
  real s_sigma[MAX_SLOTS];
  longint s_last_issue[MAX_SLOTS];
  bit s_closed[MAX_SLOTS];
  bit s_ended[MAX_SLOTS];
  int unsigned s_end_frame[MAX_SLOTS];
  int s_symbol[MAX_SLOTS][0:MAX_SYM-1];
  int slot_of_id[64];

  int pending;
  int end_codes[4];
  int closes_held;
  int switches;
  int last_out_id = -1;

  // A CLOSE that plk_cpi does not hold leaves 27 cycles after it entered
  localparam int CPI_LATENCY = 27;
  longint clock_count;
  longint close_entered[64];

  // Observe the cases the scenarios are meant to reach
  always @(posedge clk) begin
    clock_count++;
    if (rst_n && pil_tok_valid && pil_tok[1:0] == 2'd3) close_entered[pil_tok[7:2]] = clock_count;
    if (rst_n && cpi_tok_valid && cpi_tok[1:0] == 2'd3 &&
        clock_count - close_entered[cpi_tok[7:2]] > CPI_LATENCY)
      closes_held++;
    if (rst_n && cpi_tok_valid && cpi_tok[1:0] == 2'd2) begin
      if (last_out_id >= 0 && last_out_id != int'(cpi_tok[7:2])) switches++;
      last_out_id = int'(cpi_tok[7:2]);
    end
    if (rst_n && pil_end_valid) end_codes[pil_end_code]++;
  end

  always @(posedge clk) begin
    int slot;
    if (rst_n) begin
      compare_back();
      if (llr_tok_valid && llr_tok[1:0] == 2'd3) pending--;
      if (pil_upd_valid) check_update();
      if (pil_end_valid) begin
        check_end();
        slot = slot_of_id[pil_end_id];
        if (slot >= 0) begin
          s_ended[slot] = 1'b1;
          s_end_frame[slot] = pil_end_frame;
        end
      end
    end
  end

  // Noise estimates and soft bits of the watched bursts
  bit clamp_watch[64] = '{default: 1'b0};
  int clamp_segments[64];
  int clamp_negative[64];
  int clamp_noise[64];
  int clamp_amplitude[64];
  int clamp_llrs[64];
  int clamp_saturated[64];
  int clamp_snr[64];

  always @(posedge clk) begin
    int id, p;
    longint amplitude, noise;
    if (rst_n && pil_tok_valid && pil_tok[1:0] == 2'd2 && pil_tok[45+33+:2] == 2'd2 &&
        clamp_watch[pil_tok[7:2]]) begin
      id = int'(pil_tok[7:2]);
      p = s_pl[slot_of_id[id]] == 16 ? 5 : 4;
      amplitude = longint'(pil_tok[45+95+:24]) >> p;
      noise = ((longint'(pil_tok[45+119+:29]) * 11108) >> (p + 4)) - amplitude * amplitude;
      clamp_segments[id]++;
      if (noise < 0) clamp_negative[id]++;
      clamp_noise[id] = int'(noise);
      clamp_amplitude[id] = int'(amplitude);
    end
    if (rst_n && llr_tok_valid && clamp_watch[llr_tok[7:2]]) begin
      id = int'(llr_tok[7:2]);
      if (llr_tok[1:0] == 2'd2) begin
        clamp_llrs[id]++;
        if ($signed(llr_tok[52:45]) == 127 || $signed(llr_tok[52:45]) == -127) clamp_saturated[id]++;
      end
      if (llr_tok[1:0] == 2'd3) clamp_snr[id] = int'($signed(llr_tok[45+136+:16]));
    end
  end

  // Ten times log10 of v in 1/256 dB, from the soft-bit stage's table rule
  function automatic int log_db(longint v);
    int b, f;
    b = $clog2(v + 1);
    f = b >= 7 ? int'((v >> (b - 7)) % 64) : int'((v << (7 - b)) % 64);
    return 771 * (b - 1) + int'($floor(2560.0 * $log10(1.0 + real'(f) / 64.0) + 0.5));
  endfunction

  // One burst at symbol level
  task automatic add_slot(int id, int rcode, int pl, int ps, int pay, int interp, real residual_hz,
                          real snr_db);
    int slot, sym, segs;
    real rs;
    slot = n_slots++;
    s_id[slot] = id;
    s_rcode[slot] = rcode;
    s_pl[slot] = pl;
    s_ps[slot] = ps;
    s_pay[slot] = pay;
    s_interp[slot] = interp;
    s_sync[slot] = rnd32();
    s_f0[slot] = rnd32();
    segs = (pay + ps - 1) / ps;
    s_next[slot] = -1;
    s_strobe[slot] = 0;
    s_close_at[slot] = -1;
    rs = 160000.0 / real'(1 << rcode);
    s_phase[slot] = uniform();
    s_step[slot] = residual_hz / rs;
    s_amp[slot] = 2000.0 + 6000.0 * uniform();
    s_sigma[slot] = s_amp[slot] / $sqrt(2.0) * $pow(10.0, -snr_db / 20.0);
    s_last_issue[slot] = -1000;
    s_closed[slot] = 1'b0;
    s_ended[slot] = 1'b0;

    // Eight symbols before the sync word, then the burst and a tail
    sym = 0;
    for (int k = 0; k < 8; k++) s_symbol[slot][sym++] = (rnd32() & 1) ? -1 : 1;
    for (int k = 0; k < 32; k++) s_symbol[slot][sym++] = s_sync[slot][31-k] ? -1 : 1;
    for (int k = 0; k < pl; k++) s_symbol[slot][sym++] = 1;
    for (int d = 0; d < pay; d++) begin
      s_symbol[slot][sym++] = (rnd32() & 1) ? -1 : 1;
      if ((d + 1) % ps == 0 || d == pay - 1) for (int k = 0; k < pl; k++) s_symbol[slot][sym++] = 1;
    end
    for (int k = 0; k < 24; k++) s_symbol[slot][sym++] = (rnd32() & 1) ? -1 : 1;
    s_nsym[slot] = sym;
  endtask

  // Slot with tokens left
  function automatic bit slot_ready(int slot);
    return !s_closed[slot];
  endfunction

  `include "plk_chain_schedule.svh"

  task automatic issue(int slot);
    logic [TOK_W-1:0] tok;
    logic [159:0] arg;
    int offset, fps, k;
    int unsigned frame;
    real re, im, ph;
    offset = s_next[slot];
    fps = 4 << s_rcode[slot];
    frame = s_f0[slot] + 32'(offset);
    arg = '0;
    if (offset < 0) begin
      arg[1:0] = 2'(s_rcode[slot]);
      arg[3] = (s_pl[slot] == 16);
      arg[4] = s_interp[slot][0];
      arg[17:8] = 10'(s_ps[slot]);
      arg[31:20] = 12'(s_pay[slot]);
      arg[63:32] = s_sync[slot];
      arg[111:80] = rnd32();
      tok = make_tok(1, s_id[slot], s_f0[slot], arg);
      slot_of_id[s_id[slot]] = slot;
      pending++;
    end else if ((s_ended[slot] && frame != s_end_frame[slot] && frame - s_end_frame[slot] < 32'h8000_0000)
                 || s_strobe[slot] >= s_nsym[slot] || offset == s_close_at[slot]) begin
      tok = make_tok(3, s_id[slot], s_ended[slot] ? s_end_frame[slot] : frame - 1, arg);
      s_closed[slot] = 1'b1;
    end else begin
      // A strobe on every FPS-th token, the symbol rotated by the residual
      if (offset % fps == fps - 1) begin
        k = s_strobe[slot]++;
        ph = 2.0 * PI * (s_phase[slot] + s_step[slot] * real'(k));
        re = s_amp[slot] * real'(s_symbol[slot][k]) * $cos(ph) + s_sigma[slot] * gauss();
        im = s_amp[slot] * real'(s_symbol[slot][k]) * $sin(ph) + s_sigma[slot] * gauss();
        arg[31:0] = {sat_round(im), sat_round(re)};
        arg[32] = 1'b1;
        arg[48:33] = 16'(k);
      end
      tok = make_tok(2, s_id[slot], frame, arg);
    end
    s_next[slot]++;
    s_last_issue[slot] = cycle;
    tim_tok_valid <= 1'b1;
    tim_tok <= tok;
    model_push_pil(tok);
  endtask

  task automatic run_slots(string name, longint reset_at);
    longint last_global;
    int rr, slot, active;
    $display("scenario %s: %0d bursts", name, n_slots);
    last_global = -100;
    rr = 0;
    forever begin
      @(negedge clk);
      cycle++;
      tim_tok_valid <= 1'b0;
      if (cycle > WATCHDOG) $fatal(1, "watchdog expired in scenario %s", name);

      // Reset in mid-traffic, then present a start in the first cycle after it
      if (reset_at > 0 && cycle == reset_at) begin
        $display("  reset at cycle %0d", cycle);
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        exp_pil.delete();
        for (int i = 0; i < 64; i++) begin
          exp_cpi[i].delete();
          exp_llr[i].delete();
        end
        plk_chain_reset();
        model_upd_seen = 0;
        model_end_seen = 0;
        pending = 0;
        for (int i = 0; i < n_slots; i++) begin
          s_next[i] = -1;
          s_strobe[i] = 0;
          s_closed[i] = 1'b0;
          s_ended[i] = 1'b0;
          s_last_issue[i] = -1000;
        end
        reset_at = 0;
        rst_n <= 1'b1;
        issue(0);
        last_global = cycle;
        continue;
      end

      active = 0;
      for (int i = 0; i < n_slots; i++) if (!s_closed[i]) active++;
      if (active == 0 && pending == 0) break;
      if (cycle - last_global < 4) continue;
      slot = pick_slot(rr);
      if (slot >= 0) begin
        issue(slot);
        last_global = cycle;
      end
    end
    repeat (60) @(negedge clk);
    cycle += 60;
  endtask

  initial begin
    int ps_long, id, mismatches_before;
    $display("plk_pil, plk_cpi and plk_llr at %0d contexts and spacing %0d", NUM_CTX,
             MAX_PILOT_SPACING);
    if (plk_model_config(NUM_CH, NUM_CTX, ACQ_N, MAX_PILOT_SPACING, MAX_PAYLOAD) != 0)
      $fatal(1, "model configuration: %s", plk_model_error());
    plk_chain_reset();
    tim_tok_valid = 1'b0;
    tim_tok = '0;
    for (int i = 0; i < 64; i++) slot_of_id[i] = -1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    ps_long = MAX_PILOT_SPACING;

    // Every context busy at the highest rate, long segments read out together
    n_slots = 0;
    for (int id = 0; id < NUM_CTX; id++)
      add_slot(id, id % 2, (id % 3 == 0) ? 16 : 8, (id % 4 == 0) ? ps_long : 32 + id % 50,
               ps_long + 40, id % 2, (uniform() - 0.5) * 40.0, 30.0);
    run_slots("all contexts", 0);

    // Close during a long readout, then reuse of the id
    n_slots = 0;
    add_slot(1, 0, 16, ps_long, ps_long * 2, 0, 10.0, 30.0);
    add_slot(2, 0, 8, 32, 64, 1, -10.0, 30.0);
    s_close_at[0] = (8 + 32 + 16 + ps_long + 16 + 2) * 4;
    run_slots("close during readout", 0);
    n_slots = 0;
    add_slot(1, 0, 8, 40, 80, 1, 5.0, 30.0);
    run_slots("reuse", 0);

    // Symbols at and beyond full scale
    n_slots = 0;
    add_slot(3, 0, 16, 32, 64, 1, 15.0, 40.0);
    add_slot(4, 1, 16, 64, 128, 0, -15.0, 40.0);
    s_amp[0] = 40000.0;
    s_amp[1] = 32000.0;
    run_slots("full scale", 0);

    // Low SNR, so that lock can be lost, and a start in the first cycle after reset
    n_slots = 0;
    for (int id = 0; id < NUM_CTX && id < 6; id++)
      add_slot(id, 1, 8, 32, 200, id % 2, 0.0, (id < 3) ? -3.0 : 10.0);
    run_slots("low snr", 0);
    n_slots = 0;
    for (int id = 0; id < NUM_CTX && id < 4; id++) add_slot(id, 0, 16, 64, 128, 1, 20.0, 25.0);
    run_slots("reset", cycle + 3000);

    // Noiseless bursts whose pilot energy gives a noise estimate just below zero, so that it is
    // clamped to 1 and every LLR saturates
    n_slots = 0;
    add_slot(5, 0, 8, 32, 96, 0, 0.0, 30.0);
    add_slot(6, 1, 16, 64, 128, 1, 0.0, 30.0);
    s_amp[0] = 181.0;
    s_amp[1] = 136.0;
    for (int slot = 0; slot < 2; slot++) begin
      id = s_id[slot];
      s_phase[slot] = 0.0;
      s_sigma[slot] = 0.0;
      clamp_watch[id] = 1'b1;
      clamp_segments[id] = 0;
      clamp_negative[id] = 0;
      clamp_llrs[id] = 0;
      clamp_saturated[id] = 0;
      clamp_snr[id] = 0;
    end
    mismatches_before = mismatches;
    run_slots("noise clamp", 0);
    for (int slot = 0; slot < 2; slot++) begin
      id = s_id[slot];
      clamp_watch[id] = 1'b0;
      check(clamp_segments[id] > 0 && clamp_negative[id] == clamp_segments[id] &&
            clamp_llrs[id] == s_pay[slot] && clamp_saturated[id] == clamp_llrs[id] &&
            clamp_snr[id] == log_db(longint'(clamp_amplitude[id]) * clamp_amplitude[id]) &&
            mismatches == mismatches_before, $sformatf(
            "PL %0d, pilot amplitude %0d: noise estimate %0d in %0d of %0d segments, %0d of %0d LLRs saturated, SNR %0d/256 dB",
            s_pl[slot], clamp_amplitude[id], clamp_noise[id], clamp_negative[id], clamp_segments[id],
            clamp_saturated[id], clamp_llrs[id], clamp_snr[id]));
    end

    $display("  end codes seen: %0d complete, %0d sync not found, %0d loss of lock", end_codes[0],
             end_codes[1], end_codes[2]);
    check(closes_held > 0, $sformatf("%0d close tokens held during readout", closes_held));
    check(switches > 100, $sformatf("readout switched context %0d times", switches));
    check(end_codes[0] > 0 && end_codes[1] + end_codes[2] > 0, "complete and truncated bursts");
    check(mismatches == 0, $sformatf("all outputs equal the model (%0d mismatches)", mismatches));
    check(left_over() == 0, $sformatf("no expected token left over (%0d)", left_over()));
    check(plk_end_count() == model_end_seen && plk_upd_count() == model_upd_seen,
          "every update and end report seen");
    finish_test("plk_pil_tb");
  end

endmodule
