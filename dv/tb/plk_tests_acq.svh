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

// Strong bursts alone on their channels, each of which must give one complete
// record at its own t_sync and offset with every bit right
virtual class plk_acq_scene_test extends plk_corner_test;
  plk_burst_item items[$];
  real tsync_want[$];
  bit lone[$];
  real carrier_phase[$];
  int bits[$][$];
  longint unsigned draw_state;

  function new(plk_env env, string name);
    super.new(env, name);
  endfunction

  // Queue one burst by channel, offset, t_sync frame and format
  function void plan(int channel, int offset_hz, real tsync, int snr_db, int rate_code = 0,
                     int pilot_len = 16, int spacing = 64, int payload = 64, bit with_chirp = 0,
                     real phase = 0.0);
    plk_burst_item item = seq.draw(channel, 0, payload);
    item.rate_code = rate_code;
    item.rolloff = 1;
    item.pilot_len = pilot_len;
    item.spacing = spacing;
    item.payload = payload;
    item.sync_word = 32'h1ACF_FC1D;
    item.offset_hz = offset_hz;
    item.rate_hz_s = 0;
    item.snr_db = snr_db;
    adopt(item);
    items.push_back(item);
    tsync_want.push_back(tsync);
    lone.push_back(with_chirp);
    carrier_phase.push_back(phase);
  endfunction

  // Draw a uniform value from a fixed splitmix64 stream, which scene searches
  // outside the simulator can repeat exactly
  function real uniform(real low, real high);
    longint unsigned z;
    draw_state += 64'h9E37_79B9_7F4A_7C15;
    z = draw_state;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return low + (high - low) * real'(z >> 11) / 9007199254740992.0;
  endfunction

  function int uniform_int(real low, real high);
    return int'($floor(uniform(low, high)));
  endfunction

  function real random_phase();
    return uniform(0.0, 6.283185307179586);
  endfunction

  // Input sample at which a preamble starts for its t_sync to fall at a given frame
  function real start_of(real tsync);
    return (tsync - 11.0 - 1.0 / real'(env.cfg.num_ch) - 10.0 * 512.0) * real'(env.cfg.frame_inputs());
  endfunction

  function real tsync_frame(plk_record rec);
    return real'(rec.tsync_frame) + real'(rec.tsync_frac) / 256.0;
  endfunction

  // Offset of a burst from the centre of a channel at most one away
  function real offset_in(plk_burst_item item, int channel);
    int n = env.cfg.num_ch;
    if (channel == (item.channel + 1) % n) return real'(item.offset_hz) - 320e3;
    if (channel == (item.channel + n - 1) % n) return real'(item.offset_hz) + 320e3;
    return real'(item.offset_hz);
  endfunction

  // Place every burst, and a lone up-chirp three chirps ahead of those that ask for one
  task place_all();
    foreach (items[i]) begin
      real start = start_of(tsync_want[i]);
      real first = lone[i] ? start - 1536.0 * env.cfg.frame_inputs() : start;
      bit ok;
      env.check(first > real'(env.in_drv.offered()), $sformatf(
                "burst on channel %0d placed ahead of the input", items[i].channel));
      ok = items[i].place(start, seq.sigma);
      if (ok && carrier_phase[i] != 0.0)
        ok = plk_burst_phase(items[i].burst_id, carrier_phase[i]) >= 0;
      env.check(ok, $sformatf("model accepts burst %s", items[i].describe()));
      seq.bursts.push_back(items[i]);
      bits.push_back('{});
      for (int k = 0; k < items[i].payload; k++)
        bits[i].push_back(plk_burst_get_bit(items[i].burst_id, k));
      $display("[acq] burst %0d: %s, t_sync %0.2f", items[i].burst_id, items[i].describe(),
               plk_burst_tsync(items[i].burst_id) / real'(env.cfg.frame_inputs()) + 11.0 +
                   1.0 / real'(env.cfg.num_ch));
      if (!lone[i]) continue;
      $display("[acq] lone up-chirp on channel %0d 1536 frames ahead of the preamble",
               items[i].channel);
      env.check(plk_scene_chirp(items[i].channel, real'(items[i].offset_hz),
                                start - 1536.0 * env.cfg.frame_inputs(),
                                plk_snr_amplitude(real'(items[i].snr_db), seq.sigma), 1) >= 0,
                "model accepts the lone up-chirp");
    end
  endtask

  // Drain the output, stop the input and compare every record with the model
  task settle();
    bit [31:0] confirms = 0;
    bit [31:0] confirms_before;
    int seen;
    drain();
    env.in_drv.set_enabled(0);
    do begin
      seen = env.out_mon.records.size();
      confirms_before = confirms;
      env.wait_cycles(4 * env.cfg.acq_n * env.cfg.num_ch + 20000);
      env.out_mon.collect();
      env.read(REG_CNT_CONFIRM, confirms);
    end while (confirms != confirms_before || seen != env.out_mon.records.size());
    score_seen(-1, -1);
  endtask

  // Index of the accepted confirmation of a burst's own channel within 4 frames of
  // its t_sync, whose fraction the log leaves out
  function int confirmation_at(int index);
    foreach (plk_tb_log_pkg::conf_channel[c]) begin
      real error = real'(plk_tb_log_pkg::conf_tsync[c]) - tsync_want[index];
      if (plk_tb_log_pkg::conf_channel[c] == items[index].channel && error > -5.0 && error < 4.0)
        return c;
    end
    return -1;
  endfunction

  // The confirmation and the record a burst gives, with t_sync, offset, status and signs
  function string judge(int index, plk_record found[$]);
    plk_burst_item item = items[index];
    plk_record rec;
    real error;
    real hertz;
    int wrong = 0;
    int confirmation = confirmation_at(index);
    string text;
    if (confirmation < 0) text = "no confirmation at its t_sync, ";
    else
      text = $sformatf("confirmed at %0d Hz (%0d Hz off), ",
                       hertz_of(plk_tb_log_pkg::conf_freq[confirmation]),
                       hertz_of(plk_tb_log_pkg::conf_freq[confirmation]) - item.offset_hz);
    if (found.size() == 0) return {text, "no record"};
    if (found.size() > 1) return {text, $sformatf("%0d records", found.size())};
    rec = found[0];
    error = tsync_frame(rec) - tsync_want[index];
    hertz = real'($signed(rec.frequency)) * 640e3 / 4294967296.0;
    for (int k = 0; k < rec.count && k < bits[index].size(); k++)
      if (bits[index][k] == 0 ? rec.llr[k] <= 0 : rec.llr[k] >= 0) wrong++;
    return {
      text,
      $sformatf(
          "record on channel %0d at t_sync %0.2f (%0.2f frames off), %0.1f Hz (%0.1f Hz off), status %02h, %0d of %0d LLRs, %0d signs wrong",
          rec.channel, tsync_frame(rec), error, hertz, hertz - offset_in(item, rec.channel),
          rec.status, rec.count, item.payload, wrong)
    };
  endfunction

  function bit confirmed_right(int index);
    int confirmation = confirmation_at(index);
    int error;
    if (confirmation < 0) return 0;
    error = hertz_of(plk_tb_log_pkg::conf_freq[confirmation]) - items[index].offset_hz;
    return error <= 312 && error >= -312;
  endfunction

  // Each burst gives a confirmation and exactly one record, from its own
  // channel, at its t_sync within 4 frames and its offset within 312.5 Hz,
  // complete and with every LLR of the right sign. Records of no burst are listed.
  task check_bursts();
    int right = 0;
    bit used[] = new[env.out_mon.records.size()];
    foreach (items[i]) begin
      plk_record found[$];
      bit ok = 0;
      string note = "";
      foreach (env.out_mon.records[r]) begin
        plk_record rec = env.out_mon.records[r];
        real error = tsync_frame(rec) - tsync_want[i];
        real hertz = real'($signed(rec.frequency)) * 640e3 / 4294967296.0;
        int step = (rec.channel - items[i].channel + env.cfg.num_ch) % env.cfg.num_ch;
        if (error <= -1100.0 || error >= 1100.0) continue;
        if (step != 0 && ((step != 1 && step != env.cfg.num_ch - 1) ||
                          hertz - offset_in(items[i], rec.channel) > 20e3 ||
                          hertz - offset_in(items[i], rec.channel) < -20e3))
          continue;
        found.push_back(rec);
        used[r] = 1;
      end
      if (found.size() == 1) begin
        plk_record rec = found[0];
        real error = tsync_frame(rec) - tsync_want[i];
        real hertz = real'($signed(rec.frequency)) * 640e3 / 4294967296.0;
        ok = rec.channel == items[i].channel && error > -4.0 && error < 4.0 &&
            hertz - items[i].offset_hz <= 312.5 && hertz - items[i].offset_hz >= -312.5 &&
            rec.reason() == REASON_COMPLETE && rec.count == items[i].payload &&
            signs_right(i, rec) && confirmed_right(i);
      end
      if (lone[i]) note = " after a lone up-chirp";
      env.check(ok, $sformatf("burst on channel %0d at %0d Hz with t_sync %0.2f%s: %s",
                              items[i].channel, items[i].offset_hz, tsync_want[i], note,
                              judge(i, found)));
      if (ok) right++;
    end
    foreach (used[r])
      if (!used[r])
        $display("[acq] record of no burst: %s at %0d Hz", env.out_mon.records[r].describe(),
                 hertz_of(env.out_mon.records[r].frequency));
    $display("[acq] %0d of %0d bursts give one complete record at their t_sync and offset", right,
             items.size());
  endtask

  function bit signs_right(int index, plk_record rec);
    for (int k = 0; k < rec.count; k++)
      if (k >= bits[index].size() || (bits[index][k] == 0 ? rec.llr[k] <= 0 : rec.llr[k] >= 0))
        return 0;
    return 1;
  endfunction

  pure virtual function void plan_scene();

  task body();
    plan_scene();
    env.out_mon.set_load(700, 2, 100);
    open_marked(env.cfg.num_ch == 32 ? 32'hFFFF_FFFF : (32'd1 << env.cfg.num_ch) - 1);
    place_all();
    wait_air();
    settle();
    check_bursts();
    check_counters(0);
  endtask
endclass

// A lone up-chirp on a burst's carrier and chirp phase, three chirps ahead of its preamble
class plk_acq_lone_chirp_test extends plk_acq_scene_test;
  function new(plk_env env);
    super.new(env, "acq_lone_chirp");
  endfunction

  // Four bursts after a lone chirp at several phases of the window grid, and
  // two controls at -44 kHz, whose neighbour above sees them only in its stop band
  function void plan_scene();
    plan(1, 20000, 7690.3, 15, 0, 16, 64, 64, 1);
    plan(4, 20000, 7706.6, 15, 0, 16, 64, 64, 1);
    plan(7, 20000, 7745.1, 15, 0, 16, 64, 64, 1);
    plan(10, 20000, 7799.8, 15, 0, 16, 64, 64, 1);
    plan(13, -44000, 7716.4, 15);
    plan(15, -44000, 7781.2, 15);
  endfunction
endclass

// Strong bursts after more than 9,000 frames of noise, channels three apart
class plk_acq_after_noise_test extends plk_acq_scene_test;
  function new(plk_env env);
    super.new(env, "acq_after_noise");
  endfunction

  function void plan_scene();
    plan(0, -37210, 9046.4, 12, 0, 16, 64, 64);
    plan(3, 12480, 9131.7, 18, 1, 8, 32, 64);
    plan(6, -29444, 9217.2, 20, 0, 16, 64, 80);
    plan(9, 41320, 9302.9, 10, 1, 16, 64, 48);
    plan(12, -8150, 9388.5, 15, 0, 8, 32, 96);
  endfunction
endclass

// Preambles 0.35 to 0.45 and 0.55 to 0.65 chirp into the reference period,
// where the split peaks of the up and down windows are unequal
class plk_acq_split_phase_test extends plk_acq_scene_test;
  function new(plk_env env);
    super.new(env, "acq_split_phase");
  endfunction

  function void plan_scene();
    plan(1, 22595, 5835.81, 16);
    plan(4, -33184, 5838.18, 17);
    plan(7, 44041, 5837.64, 17);
    plan(10, -31686, 5839.96, 17);
    plan(13, 32938, 5840.64, 13);
    plan(16, -34757, 5839.61, 16);
    plan(19, 28226, 5933.39, 16);
    plan(22, -26101, 5961.95, 14);
    plan(25, 35267, 5852.02, 17);
    plan(28, -24580, 5811.06, 13);
  endfunction
endclass

// Pairs of strong bursts two channels apart with the channel between them quiet,
// at nearly one offset and t_sync, the second several dB stronger. The channel
// between them sees the second burst beyond the offsets it owns and keeps its
// alias 320 kHz low, beside the first burst.
class plk_acq_pairs_test extends plk_acq_scene_test;
  int pair_first[$];

  function new(plk_env env, string name = "acq_pairs");
    super.new(env, name);
  endfunction

  // Queue a pair, the second burst two channels up
  function void plan_pair(int channel, int offset_hz, real tsync, int snr_db, int upper_hz,
                          real upper_tsync, int upper_snr_db, real phase = 0.0,
                          real upper_phase = 0.0);
    pair_first.push_back(items.size());
    plan(channel, offset_hz, tsync, snr_db, 0, 16, 64, 64, 0, phase);
    plan(channel + 2, upper_hz, upper_tsync, upper_snr_db, 0, 16, 64, 64, 0, upper_phase);
  endfunction

  function void plan_scene();
    draw_state = env.cfg.seed;
    for (int k = 0; k < env.cfg.num_ch / 4; k++) begin
      int  channel = 1 + 4 * k;
      real tsync = 7000.0 + 120.0 * k + uniform(0.0, 40.0);
      int  offset_hz = uniform_int(-22000.0, -18000.0);
      int  snr_db = uniform_int(10.0, 14.0);
      real phase = random_phase();
      int  lower_hz = offset_hz - uniform_int(300.0, 1000.0);
      real later = tsync + uniform(15.0, 40.0);
      int  upper_snr_db = snr_db + uniform_int(6.0, 10.0);
      plan_pair(channel, offset_hz, tsync, snr_db, lower_hz, later, upper_snr_db, phase,
                random_phase());
    end
  endfunction

  function string name_of(int index);
    return $sformatf(
        "burst on channel %0d at %0d Hz with t_sync %0.2f",
        items[index].channel,
        items[index].offset_hz,
        tsync_want[index]
    );
  endfunction

  // Records on a burst's own channel within 4 frames of its t_sync
  function void own_records(int index, ref plk_record found[$]);
    found.delete();
    foreach (env.out_mon.records[r]) begin
      real error = tsync_frame(env.out_mon.records[r]) - tsync_want[index];
      if (env.out_mon.records[r].channel == items[index].channel && error > -4.0 && error < 4.0)
        found.push_back(env.out_mon.records[r]);
    end
  endfunction

  // What keeps a burst's record from being complete and equal to the model's, or ""
  function string record_fault(int index);
    plk_record found[$];
    plk_record rec;
    plk_record want = null;
    int wrong = 0;
    int first = -1;
    own_records(index, found);
    if (found.size() == 0) return "no record on its channel within 4 frames of its t_sync";
    if (found.size() > 1) return $sformatf("%0d records on its channel", found.size());
    rec = found[0];
    if (rec.reason() != REASON_COMPLETE || rec.crossed() || rec.overrun())
      return $sformatf("record %s is not complete and free of flags", rec.describe());
    if (rec.count != items[index].payload)
      return $sformatf(
          "record %s has %0d of %0d LLRs", rec.describe(), rec.count, items[index].payload
      );
    if (!signs_right(index, rec))
      return $sformatf("record %s has LLRs of the wrong sign", rec.describe());
    foreach (esb.expected[k])
    if (esb.expected[k].channel == rec.channel && esb.expected[k].tsync_frame == rec.tsync_frame)
      want = esb.expected[k];
    if (want == null) return $sformatf("record %s has no model record", rec.describe());
    if (want.status != rec.status || want.count != rec.count)
      return $sformatf("record %s, model record %s", rec.describe(), want.describe());
    for (int k = 0; k < rec.count; k++)
    if (rec.llr[k] != want.llr[k]) begin
      if (first < 0) first = k;
      wrong++;
    end
    if (wrong > 0)
      return $sformatf(
          "record %s has %0d LLRs unlike the model, first LLR %0d is %0d, expected %0d",
          rec.describe(),
          wrong,
          first,
          rec.llr[first],
          want.llr[first]
      );
    return "";
  endfunction

  // Every burst gives one complete record equal to the model's, and the channel
  // between the two bursts of a pair gives none near their t_sync
  task check_pairs();
    foreach (items[i]) begin
      string fault = record_fault(i);
      string burst = name_of(i);
      if (fault != "") fault = {": ", fault};
      env.check(fault == "", $sformatf(
                "%s gives a complete record with every LLR equal to the model%s", burst, fault));
    end
    foreach (pair_first[p]) begin
      int lower = pair_first[p];
      int upper = lower + 1;
      int between = items[lower].channel + 1;
      string lower_name = name_of(lower);
      string upper_name = name_of(upper);
      string seen = "";
      int count = 0;
      foreach (env.out_mon.records[r]) begin
        plk_record rec = env.out_mon.records[r];
        real frame = tsync_frame(rec);
        if (rec.channel != between || frame < tsync_want[lower] - 1100.0 ||
            frame > tsync_want[upper] + 1100.0)
          continue;
        seen = {seen, $sformatf(", %s at %0d Hz", rec.describe(), hertz_of(rec.frequency))};
        count++;
      end
      if (count > 0) seen = $sformatf(": %0d record%s%s", count, count == 1 ? "" : "s", seen);
      env.check(count == 0, $sformatf(
                "no record on channel %0d between the %s and the %s%s",
                between,
                lower_name,
                upper_name,
                seen
                ));
    end
  endtask

  task body();
    super.body();
    check_pairs();
  endtask
endclass

// The pair scene with a second round of two fixed pairs, in which the middle
// channel sees the stronger burst's alias 2.4 kHz from the weaker one. The
// second round starts its preambles after the first round has left the air,
// because its channels overlap those of the first.
class plk_acq_pairs_alias_test extends plk_acq_pairs_test;
  function new(plk_env env);
    super.new(env, "acq_pairs_alias");
  endfunction

  function void plan_scene();
    real tsync;
    super.plan_scene();

    // Add the second round
    tsync = 13600.0 + uniform(0.0, 40.0);
    plan_pair(2, -15921, tsync, uniform_int(10.0, 14.0), -13553, tsync + 35.0,
              uniform_int(18.0, 22.0), random_phase(), random_phase());
    tsync = tsync + 120.0 + uniform(0.0, 40.0);
    plan_pair(9, -6604, tsync, uniform_int(10.0, 14.0), -4236, tsync + 35.0,
              uniform_int(18.0, 22.0), random_phase(), random_phase());
  endfunction
endclass

// One pair whose middle channel confirms the stronger burst half a chirp early
// with balanced peaks and keeps -157,813 Hz, an ambiguity image of the weaker burst
class plk_acq_pair_image_test extends plk_acq_pairs_test;
  function new(plk_env env);
    super.new(env, "acq_pair_image");
  endfunction

  function void plan_scene();
    plan_pair(13, 3401, 6516.0, 11, 2187, 6531.8, 19);
  endfunction
endclass

// Strong bursts alone on every other channel after more than 9,000 frames of
// noise, at random offsets within 45 kHz, t_sync and carrier phases
class plk_acq_lone_random_test extends plk_acq_scene_test;
  function new(plk_env env);
    super.new(env, "acq_lone_random");
  endfunction

  function void plan_scene();
    draw_state = env.cfg.seed;
    for (int channel = env.cfg.seed % 2; channel < env.cfg.num_ch; channel += 2) begin
      int  offset_hz = uniform_int(-45000.0, 45000.0);
      real tsync = uniform(9000.0, 10500.0);
      int  snr_db = uniform_int(10.0, 21.0);
      plan(channel, offset_hz, tsync, snr_db, 0, 16, 64, 64, 0, random_phase());
    end
  endfunction
endclass

// Strong 20 ksym/s bursts whose preambles start 0.70 to 0.80 or 0.93 to 1.0
// chirp into the reference period, at positive and negative offsets
class plk_acq_late_phase_test extends plk_acq_scene_test;
  function new(plk_env env);
    super.new(env, "acq_late_phase");
  endfunction

  function void plan_scene();
    int k = 0;
    draw_state = env.cfg.seed;
    for (int channel = 1; channel < env.cfg.num_ch - 1; channel += 3) begin
      real start = k % 2 == 0 ? 512.0 * uniform(0.70, 0.80) : 512.0 * uniform(0.93, 1.0);
      real tsync = 10.0 * 512.0 + 512.0 * (1 + k % 3) + start;
      int  offset_hz = uniform_int(5000.0, 45000.0) * ((k / 2) % 2 == 0 ? 1 : -1);
      int  snr_db = uniform_int(12.0, 21.0);
      plan(channel, offset_hz, tsync, snr_db, 3, 16, 64, 64, 0, random_phase());
      k++;
    end
  endfunction
endclass

// Strong 20 ksym/s bursts whose start phases are spread evenly over 0.70 to
// 0.80 and 0.93 to 1.0 chirp into the reference period, with offsets spread
// evenly over -45 to +45 kHz, on channels three apart
class plk_acq_late_phase_wide_test extends plk_acq_scene_test;
  function new(plk_env env);
    super.new(env, "acq_late_phase_wide");
  endfunction

  function void plan_scene();
    int count = 0;
    draw_state = env.cfg.seed;
    for (int channel = 1; channel < env.cfg.num_ch - 1; channel += 3) count++;
    for (int k = 0; k < count; k++) begin
      int  half = (count + 1) / 2;
      int  slot = k / 2;
      int  band = (3 * k + env.cfg.seed) % count;
      real start;
      real tsync;
      int  offset_hz;
      int  snr_db;

      // Take one slice of a start range and one slice of the offset span
      if (k % 2 == 0) start = 512.0 * (0.70 + 0.10 * (slot + uniform(0.0, 1.0)) / half);
      else start = 512.0 * (0.93 + 0.07 * (slot + uniform(0.0, 1.0)) / (count - half));
      offset_hz = uniform_int(-45000.0 + 90000.0 * band / count,
                              -45000.0 + 90000.0 * (band + 1) / count);
      snr_db = uniform_int(12.0, 21.0);

      // Keep two start phases about 15 frames before the end of the period
      // with offsets at which the fine offset rests on the pair sums
      if (k == 5) begin
        start = 494.74;
        offset_hz = -19009;
        snr_db = 19;
      end
      if (k == 7) begin
        start = 500.96;
        offset_hz = 13460;
        snr_db = 14;
      end
      tsync = 10.0 * 512.0 + 512.0 * (1 + k % 3) + start;
      plan(1 + 3 * k, offset_hz, tsync, snr_db, 3, 16, 64, 64, 0, random_phase());
    end
  endfunction
endclass
