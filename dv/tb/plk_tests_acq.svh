// Acquisition tests at the top level

// Bursts near channel edges and across the wrap between the last channel and channel 0
class plk_acq_edge_test extends plk_traffic_test;
  int  edge_channel[$];
  real edge_offset [$];
  int  edge_round  [$];

  function new(plk_env env);
    super.new(env, "acq_edge");
  endfunction

  // Queue one burst: channel, offset from its centre in Hz, and round
  function void plan(int channel, real offset, int round);
    edge_channel.push_back(channel % env.cfg.num_ch);
    edge_offset.push_back(offset);
    edge_round.push_back(round);
  endfunction

  // Offset of a burst from the centre of a channel at most one away
  function real offset_in(int burst_channel, real offset, int channel);
    int n = env.cfg.num_ch;
    if (channel == (burst_channel + 1) % n) return offset - 320e3;
    if (channel == (burst_channel + n - 1) % n) return offset + 320e3;
    return offset;
  endfunction

  task body();
    plk_burst_item items[$];
    int last = env.cfg.num_ch - 1;
    int round_frames = 10 * 512 + 2000 + 3 * env.cfg.acq_n;
    int found[];
    int owned[];

    // Offsets around one centre, spread over channels three apart so that no two preambles
    // meet in one channel
    plan(1, 150e3, 0);
    plan(4, -150e3, 0);
    plan(7, 160e3, 0);
    plan(10, -160e3, 0);
    plan(13, 170e3, 0);
    plan(last, 160e3, 0);
    plan(2, -170e3, 1);
    plan(last, 170e3, 1);
    plan(6, 155e3, 1);
    plan(0, -170e3, 2);
    plan(9, -165e3, 2);

    // Every channel runs the reset format, so that any owner demodulates every burst
    foreach (edge_channel[i]) begin
      plk_burst_item item = seq.draw(edge_channel[i], 0, 64);
      keep_reset_format(item);
      item.payload = 64;
      item.spacing = 32;
      item.snr_db = 12;
      item.rate_hz_s = 0;
      item.offset_hz = int'(edge_offset[i]);
      items.push_back(item);
    end
    foreach (cfg_words[c]) cfg_words[c] = items[0].cfg_word();
    env.out_mon.set_load(700, 2, 100);
    open(env.cfg.num_ch == 32 ? 32'hFFFF_FFFF : (32'd1 << env.cfg.num_ch) - 1);
    foreach (items[i]) begin
      $display("[acq_edge] round %0d: channel %0d at %0d Hz", edge_round[i], edge_channel[i],
               items[i].offset_hz);
      void'(seq.add(items[i], 32 + edge_round[i] * round_frames + 40 * (i % 6)));
    end

    wait_air(2 * env.cfg.acq_n);
    if (env.cfg.verbose > 0) plk_model_verbose(2);
    env.drain_and_score(items.size());

    // Each burst gives exactly one record, from a channel that may own it
    found = new[items.size()];
    owned = new[items.size()];
    foreach (env.out_mon.records[r]) begin
      plk_record rec = env.out_mon.records[r];
      int hits = 0;
      foreach (items[i]) begin
        real tsync = plk_burst_tsync(
            items[i].burst_id
        ) / real'(env.cfg.frame_inputs()) + 11.0 + 1.0 / real'(env.cfg.num_ch);
        real error = real'(rec.tsync_frame) + real'(rec.tsync_frac) / 256.0 - tsync;
        int distance = (rec.channel - edge_channel[i] + env.cfg.num_ch) % env.cfg.num_ch;
        if ((distance <= 1 || distance == env.cfg.num_ch - 1) && error < 8.0 && error > -8.0) begin
          real seen_hz = real'($signed(rec.frequency)) * 640e3 / 4294967296.0;
          real want_hz = offset_in(edge_channel[i], edge_offset[i], rec.channel);
          found[i]++;

          // The channel must own the offset and the record must carry it
          if (want_hz <= 180e3 && want_hz >= -180e3 && seen_hz - want_hz < 2e3 &&
              seen_hz - want_hz > -2e3 && rec.reason() == 0)
            owned[i]++;
          hits++;
        end
      end
      env.check(hits == 1, $sformatf(
                "record %s belongs to exactly one burst (%0d)", rec.describe(), hits));
    end
    foreach (items[i])
      env.check(found[i] == 1 && owned[i] == 1, $sformatf(
                "burst on channel %0d at %0d Hz gives %0d records, %0d complete at its offset from an owner",
                edge_channel[i],
                items[i].offset_hz,
                found[i],
                owned[i]
                ));
    check_counters(0);
  endtask
endclass
