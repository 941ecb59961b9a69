// Capacity tests

// Two 160 ksym/s bursts on every channel with the output stalled half the time
class plk_capacity_test extends plk_traffic_test;
  int lead_frames;
  int start_spread;
  int offset_step;
  int offset_spread;
  int start_frame[];
  plk_burst_item planned[$];

  // The aligned scene starts every preamble at one frame with neighbouring bursts exactly
  // 320 kHz apart, which acquisition may take for images of one burst.
  function new(plk_env env, string name = "capacity");
    super.new(env, name);
    lead_frames = 150;
    if (name == "capacity_aligned") begin
      start_spread  = 0;
      offset_step   = 0;
      offset_spread = 0;
    end else begin
      start_spread  = 4;
      offset_step   = 5500;
      offset_spread = 2500;
    end
  endfunction

  function int jitter(int spread);
    return int'($urandom_range(0, 2 * spread)) - spread;
  endfunction

  // Start every preamble within a few frames of the others, because a chirp sweeps across
  // the neighbouring bursts' band and would corrupt any sync word or data it overlaps. Even
  // channels sit above and odd channels below their nominal offsets, so that bursts on
  // neighbouring channels are never within 2.5 kHz of 320 kHz apart, the image relation of
  // the duplicate test.
  task plan();
    int spacing_max = env.cfg.max_pilot_spacing < 256 ? env.cfg.max_pilot_spacing : 256;
    start_frame = new[2 * env.cfg.num_ch];
    for (int c = 0; c < env.cfg.num_ch; c++) begin
      plk_burst_item low;
      plk_burst_item high;
      int shift = (c % 2 == 0 ? offset_step : -offset_step) + jitter(offset_spread);

      // Draw the channel format, shared by both bursts
      low = seq.draw(c, 0, env.cfg.max_payload);
      low.rate_code = 0;
      low.payload = $urandom_range(env.cfg.max_payload * 3 / 4, env.cfg.max_payload);
      low.spacing = $urandom_range(64, spacing_max);
      low.offset_hz = -80_000 + shift;
      low.snr_db = $urandom_range(12, 14);
      adopt(low);

      high = seq.draw(c, 0, env.cfg.max_payload);
      high.rate_code = 0;
      high.share_format(low);
      high.spacing = low.spacing;
      high.payload = low.payload;
      high.offset_hz = 80_000 + shift;
      high.snr_db = $urandom_range(12, 14);

      // Start both bursts with every other channel
      start_frame[2*c]   = lead_frames + $urandom_range(0, start_spread);
      start_frame[2*c+1] = lead_frames + $urandom_range(0, start_spread);
      planned.push_back(low);
      planned.push_back(high);
    end
  endtask

  // Frame of t_sync as the block numbers it
  function real tsync_frame(plk_burst_item item);
    return plk_burst_tsync(item.burst_id) / real'(env.cfg.frame_inputs()) + 11.0 +
        1.0 / real'(env.cfg.num_ch);
  endfunction

  // Every burst on the air must give one complete record at its own t_sync and offset
  task check_bursts();
    int delivered = 0;
    foreach (planned[i]) begin
      plk_burst_item item = planned[i];
      real want = tsync_frame(item);
      int complete = 0;
      string nearby = "";
      foreach (env.out_mon.records[r]) begin
        plk_record rec = env.out_mon.records[r];
        real error = real'(rec.tsync_frame) + real'(rec.tsync_frac) / 256.0 - want;
        real seen_hz = real'($signed(rec.frequency)) * 640e3 / 4294967296.0;
        if (rec.channel != item.channel || error > 1024.0 || error < -1024.0) continue;
        if (error < 8.0 && error > -8.0 && seen_hz - item.offset_hz < 2e3 &&
            seen_hz - item.offset_hz > -2e3 && rec.reason() == 0 && rec.count == item.payload)
          complete++;
        nearby = {
          nearby,
          $sformatf(
              "\n        t_sync %0d.%0d, %0d Hz, status %02h, %0d LLRs",
              rec.tsync_frame,
              rec.tsync_frac,
              int'(seen_hz),
              rec.status,
              rec.count
          )
        };
      end
      if (complete == 1) begin
        delivered++;
        continue;
      end
      $display("[load] burst ch %0d at %0d Hz, t_sync %0.1f, %0d dB gives %0d complete records",
               item.channel, item.offset_hz, want, item.snr_db, complete);
      if (nearby == "") $display("       no record on its channel within 1024 frames");
      else $display("       records on its channel:%s", nearby);
    end
    $display("[load] %0d of %0d bursts give one complete record", delivered, planned.size());
    env.check(delivered == planned.size(), $sformatf(
              "every burst gives one complete record (%0d of %0d)", delivered, planned.size()));
  endtask

  task body();
    bit [31:0] value;
    bit [31:0] duplicates;
    bit [31:0] all = (env.cfg.num_ch >= 32) ? 32'hFFFF_FFFF : (32'd1 << env.cfg.num_ch) - 1;
    int ring = env.cfg.ring_depth() - 2;

    $display(
        "[load] target: %0d channels at 160 ksym/s, all %0d contexts busy, tready low half the time",
        env.cfg.num_ch, env.cfg.num_ctx);
    plan();
    env.out_mon.set_load(500);
    open(all);

    // Place both bursts of every channel
    foreach (planned[i]) void'(seq.add(planned[i], start_frame[i]));
    $display("[load] %0d bursts near -80 and +80 kHz, shifted by %0d +/- %0d Hz, preambles within %0d frames",
             planned.size(), offset_step, offset_spread, start_spread);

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
    check_bursts();

    // Load figures against the target
    env.read(REG_CNT_DUPLICATE, duplicates);
    $display("[load] run: %0d bursts on %0d channels at 160 ksym/s, tready high on 50 %% of cycles",
             planned.size(), env.cfg.num_ch);
    $display("[load] peak context occupancy %0d of %0d at cycle %0d", env.probe.peak_active,
             env.cfg.num_ctx, env.probe.peak_active_cycle);
    $display("[load] largest ring backlog %0d frames of %0d", env.probe.peak_backlog, ring);
    $display("[load] deepest record queue %0d records", env.probe.peak_record_queue);
    $display("[load] %0d confirmations, %0d records, %0d drops, %0d duplicates",
             env.probe.conf_count, env.out_mon.records.size(), env.probe.drop_count, duplicates);
    env.check(env.probe.peak_active == env.cfg.num_ctx, $sformatf(
              "all %0d contexts busy at once (peak %0d)", env.cfg.num_ctx, env.probe.peak_active));
  endtask
endclass
