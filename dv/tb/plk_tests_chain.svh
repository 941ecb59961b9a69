// Demodulation chain cases at the top level

// Several bursts on different channels at once, with Doppler rate, clock drift and both interpolations
class plk_chain_corners_test extends plk_traffic_test;
  function new(plk_env env);
    super.new(env, "chain_corners");
  endfunction

  function void shape(plk_burst_item item, int rate_code, int pilot_len, int spacing, int payload,
                      int interp, int offset_hz, int rate_hz_s);
    item.rate_code = rate_code;
    item.pilot_len = pilot_len;
    item.spacing = spacing;
    item.payload = payload;
    item.interp = interp;
    item.offset_hz = offset_hz;
    item.rate_hz_s = rate_hz_s;
    item.snr_db = 12;
  endfunction

  task body();
    plk_burst_item items[4];
    int channels[4] = '{1, 4, 7, 10};
    real clock_ppm[4] = '{200.0, -200.0, 0.0, 0.0};
    bit [31:0] mask = 0;
    int unsigned first_sync = 32'hFFFF_FFFF;
    int unsigned last_sync = 0;

    foreach (items[i]) begin
      items[i] = seq.draw(channels[i]);
      mask |= 32'd1 << channels[i];
    end
    shape(items[0], 0, 16, 32, 256, 0, 12000, 1000);
    shape(items[1], 1, 8, 32, 256, 1, -21000, -1000);
    shape(items[2], 0, 16, 128, 384, 1, 30000, 1000);
    shape(items[3], 1, 8, 64, 256, 0, -40000, -1000);
    foreach (items[i]) adopt(items[i]);
    env.out_mon.set_load(700, 3, 150);
    open(mask);

    // Put all four on air together, two of them at the largest symbol-clock drift that plk_tim follows
    foreach (items[i]) begin
      void'(seq.add(items[i], 16 + 24 * i));
      env.check(plk_burst_clock(items[i].burst_id, clock_ppm[i]) == 0, $sformatf(
                "burst on channel %0d takes a symbol clock offset of %0.0f ppm", channels[i],
                clock_ppm[i]));
    end
    wait_air();
    env.drain_and_score(4);

    // Check each record against its transmitted bits. The rate estimate is printed only, because these
    // bursts last a few milliseconds and carry too little of the rate to estimate it.
    foreach (items[i]) begin
      bit found = 0;
      foreach (env.out_mon.records[r]) begin
        plk_record record = env.out_mon.records[r];
        int errors = 0;
        real rate;
        if (record.channel != channels[i]) continue;
        found = 1;
        if (record.tsync_frame < first_sync) first_sync = record.tsync_frame;
        if (record.tsync_frame > last_sync) last_sync = record.tsync_frame;
        foreach (record.llr[k])
          if (k < items[i].payload && ((record.llr[k] < 0) != (plk_burst_get_bit(items[i].burst_id, k) != 0)))
            errors++;
        rate = real'($signed(record.rate)) * 640000.0 * 640000.0 / 4294967296.0 / 65536.0;
        $display("[chain] channel %0d: status %02h, %0d LLRs, %0d bit errors, rate %0.0f Hz/s against %0d Hz/s",
                 channels[i], record.status, record.count, errors, rate, items[i].rate_hz_s);
        env.check(record.status[1:0] == 2'd0 && record.count == items[i].payload &&
                  errors * 100 <= 3 * items[i].payload, $sformatf(
                  "channel %0d record complete with at most 3 %% bit errors", channels[i]));
      end
      env.check(found, $sformatf("record of channel %0d seen", channels[i]));
    end
    env.check(last_sync - first_sync < 2000, $sformatf(
              "the four bursts are on air together (t_sync frames %0d to %0d)", first_sync, last_sync));
    check_counters(0);
  endtask
endclass
