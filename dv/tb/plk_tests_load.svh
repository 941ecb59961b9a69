// Load and reconfiguration tests

// Every channel carries two 160 ksym/s bursts at once, the output half stalled
class plk_capacity_test extends plk_traffic_test;
  int payload;
  int lag_frames;
  int spread_frames;
  int lead_frames;
  int first_frame[];
  int first_offset[];
  int second_offset[];

  function new(plk_env env);
    super.new(env, "capacity");
    payload = 1800;
    lag_frames = 5330;
    spread_frames = 300;
    lead_frames = 150;
    void'($value$plusargs("payload=%d", payload));
    void'($value$plusargs("lag=%d", lag_frames));
    void'($value$plusargs("spread=%d", spread_frames));
    first_frame   = new[env.cfg.num_ch];
    first_offset  = new[env.cfg.num_ch];
    second_offset = new[env.cfg.num_ch];
  endfunction

  // Two bursts that acquisition would take for one burst or its image
  function bit related(int channel_a, int offset_a, int frame_a, int channel_b, int offset_b,
                       int frame_b);
    longint span = longint'(env.cfg.num_ch) * 320_000;
    longint df;
    int dt = frame_a > frame_b ? frame_a - frame_b : frame_b - frame_a;
    int dc = (channel_a - channel_b + env.cfg.num_ch) % env.cfg.num_ch;
    if (dc > 1 && dc < env.cfg.num_ch - 1) return 0;
    df = (longint'(channel_a - channel_b) * 320_000 + offset_a - offset_b) % span;
    if (df < 0) df += span;
    if (df > span / 2) df = span - df;
    return (dt <= 80 && df <= 4000) || (dt >= 176 && dt <= 336 && df >= 156_000 && df <= 164_000) ||
        (dt <= 80 && df >= 316_000 && df <= 324_000);
  endfunction

  function bit clashes(int channel, int offset, int frame);
    for (int c = 0; c < channel; c++) begin
      if (related(channel, offset, frame, c, first_offset[c], first_frame[c])) return 1;
      if (related(channel, offset, frame, c, second_offset[c], first_frame[c] + lag_frames))
        return 1;
    end
    return 0;
  endfunction

  // A context is held from its confirmation to the last word of its record, so
  // every channel must carry two bursts on the air at once. The second starts
  // after the first preamble, so that the preambles never overlap, at the other
  // side of the channel centre and 2 dB stronger, so that its up-chirps win the
  // acquisition peak over the data of the first.
  task plan();
    for (int c = 0; c < env.cfg.num_ch; c++) begin
      plk_burst_item first;
      plk_burst_item second;
      int tries = 0;
      do begin
        first_frame[c]   = lead_frames + $urandom_range(0, spread_frames);
        first_offset[c]  = -int'($urandom_range(30_000, 50_000));
        second_offset[c] = int'($urandom_range(30_000, 50_000));
        tries++;
      end while ((clashes(
          c, first_offset[c], first_frame[c]
      ) || clashes(
          c, second_offset[c], first_frame[c] + lag_frames
      )) && tries < 100);

      first = seq.draw(c, 0, payload);
      first.rate_code = 0;
      first.payload = payload;
      first.spacing = $urandom_range(64, 256);
      first.offset_hz = first_offset[c];
      first.snr_db = $urandom_range(12, 13);
      adopt(first);

      second = seq.draw(c, 0, payload);
      second.rate_code = 0;
      second.rolloff = first.rolloff;
      second.pilot_len = first.pilot_len;
      second.interp = first.interp;
      second.spacing = first.spacing;
      second.payload = payload;
      second.sync_word = first.sync_word;
      second.offset_hz = second_offset[c];
      second.snr_db = $urandom_range(14, 15);
      seq.bursts.push_back(first);
      seq.bursts.push_back(second);
    end
  endtask

  task body();
    bit [31:0] value;
    bit [31:0] all = (env.cfg.num_ch >= 32) ? 32'hFFFF_FFFF : (32'd1 << env.cfg.num_ch) - 1;
    plk_burst_item planned[$];
    int ring = env.cfg.ring_depth() - 2;

    $display(
        "[load] target: %0d channels at 160 ksym/s, all %0d contexts busy, tready low half the time",
        env.cfg.num_ch, env.cfg.num_ctx);
    plan();
    planned = seq.bursts;
    env.out_mon.set_load(500);
    open(all);

    // Place both bursts of every channel
    for (int i = 0; i < planned.size(); i += 2) begin
      int c = planned[i].channel;
      void'(seq.add(planned[i], first_frame[c]));
      void'(seq.add(planned[i+1], first_frame[c] + lag_frames));
    end
    $display("[load] %0d bursts of %0d data symbols, second burst of each channel %0d frames later",
             seq.bursts.size(), payload, lag_frames);

    wait_air();
    env.drain_and_score(-1);

    // Counters and contract nets agree with the records
    check_counters(0);
    env.read(REG_CNT_OVERRUN, value);
    env.check(value == 0 && env.probe.overrun_count == 0, $sformatf(
              "no input overrun (CNT_OVERRUN %0d, probe %0d)", value, env.probe.overrun_count));
    env.read(REG_CNT_RING_TRUNC, value);
    env.check(value == 0, $sformatf("no ring truncation (CNT_RING_TRUNC %0d)", value));
    env.read(REG_ACTIVE, value);
    env.check(value == 0, $sformatf("every context free at the end (ACTIVE %0d)", value));
    env.check(env.probe.conf_count == env.probe.start_count + env.probe.drop_count, $sformatf(
              "%0d confirmations give %0d contexts and %0d drops",
              env.probe.conf_count,
              env.probe.start_count,
              env.probe.drop_count
              ));
    env.check(
        env.probe.free_count == env.probe.start_count &&
                  env.probe.free_count == env.out_mon.records.size(),
        $sformatf(
        "%0d contexts freed for %0d started and %0d records",
        env.probe.free_count,
        env.probe.start_count,
        env.out_mon.records.size()
        ));
    env.check(env.probe.free_faults == 0, $sformatf(
              "%0d contexts started while busy or freed while idle", env.probe.free_faults));
    env.check(env.probe.record_queue == 0, $sformatf(
              "record queue empty at the end (%0d)", env.probe.record_queue));

    // Load figures against the target
    $display("[load] run: %0d bursts on %0d channels at 160 ksym/s, tready high on 50 %% of cycles",
             seq.bursts.size(), env.cfg.num_ch);
    $display("[load] peak context occupancy %0d of %0d at cycle %0d", env.probe.peak_active,
             env.cfg.num_ctx, env.probe.peak_active_cycle);
    $display("[load] largest ring backlog %0d frames of %0d", env.probe.peak_backlog, ring);
    $display("[load] deepest record queue %0d records", env.probe.peak_record_queue);
    $display("[load] %0d confirmations, %0d records, %0d drops", env.probe.conf_count,
             env.out_mon.records.size(), env.probe.drop_count);
    env.check(env.probe.peak_active == env.cfg.num_ctx, $sformatf(
              "all %0d contexts busy at once (peak %0d)", env.cfg.num_ctx, env.probe.peak_active));
  endtask
endclass
