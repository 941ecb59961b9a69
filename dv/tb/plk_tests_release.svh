// Disables and full tables around acquisition release

// Steps shared by the release tests
virtual class plk_release_test extends plk_corner_test;
  plk_burst_item format;

  function new(plk_env env, string name);
    super.new(env, name);
    format = null;
  endfunction

  // Give every channel one format, with three segments that close far from the disable frames
  function void choose_format();
    format = seq.draw(0, 0, 256);
    format.rate_code = 0;
    format.pilot_len = 8;
    format.spacing = 52;
    format.payload = 3 * 52;
    foreach (cfg_words[c]) adopt_as(format, c);
  endfunction

  function void adopt_as(plk_burst_item from, int channel);
    cfg_words[channel]  = from.cfg_word();
    sync_words[channel] = from.sync_word;
  endfunction

  // A burst in the common format on a channel, at an offset from its centre
  function plk_burst_item burst_at(int channel, int offset_hz);
    plk_burst_item item = seq.draw(channel, 0, 256);
    item.rate_code = format.rate_code;
    item.share_format(format);
    item.pilot_len = format.pilot_len;
    item.spacing = format.spacing;
    item.payload = format.payload;
    item.offset_hz = offset_hz;
    item.rate_hz_s = 0;
    item.snr_db = 12;
    return item;
  endfunction

  function int half_window();
    return env.cfg.acq_n / 2;
  endfunction

  // First grid point whose sweep releases a confirmation with this t_sync frame
  function int unsigned release_grid(int unsigned tsync);
    int unsigned first = env.cfg.acq_n - 1;
    int unsigned due = tsync + 512 / 2 + 3 * half_window() / 2 + 64;
    int unsigned steps = (due - first + half_window() - 1) / half_window();
    return first + steps * half_window();
  endfunction

  // Last grid point at or before a frame
  function int unsigned grid_at_or_before(int unsigned frame);
    int unsigned grid = env.cfg.acq_n - 1;
    while (int'(frame - (grid + half_window())) >= 0) grid += half_window();
    return grid;
  endfunction

  // Middle of the gap before a grid point, far from both sweeps
  function int unsigned gap_before(int unsigned grid);
    return grid - half_window() / 2;
  endfunction

  // First gap middle at least a few frames ahead of the ring
  function int unsigned next_gap();
    int unsigned ahead = env.probe.frame_newest + 8;
    int unsigned grid = env.cfg.acq_n - 1;
    while (int'(gap_before(grid) - ahead) < 0) grid += half_window();
    return gap_before(grid);
  endfunction

  // Write the channel enables while a given frame is being filled, and
  // check that the write landed between sweeps
  task enable_at(int unsigned frame, bit [31:0] mask, string what);
    int unsigned offset;
    int unsigned first = env.cfg.acq_n - 1;
    env.check(int'(frame - (env.probe.frame_newest + 1)) > 0, $sformatf(
              "%s planned for frame %0d, ahead of the ring at %0d", what, frame,
              env.probe.frame_newest));
    while (int'(env.probe.frame_newest + 1 - frame) < 0) env.wait_frames(1);
    env.write(REG_CH_ENABLE, mask);
    offset = (env.apb.last_frame - first) % half_window();
    $display("[release] %s at frame %0d, %0d frames after a grid point, enables %08h", what,
             env.apb.last_frame, offset, mask);
    env.check(offset >= half_window() / 4 && offset <= 3 * half_window() / 4, $sformatf(
              "%s lands between sweeps (frame %0d, %0d after a grid point)", what,
              env.apb.last_frame, offset));
  endtask

  // Records of a channel whose t_sync lies within reach frames of a burst's
  function int records_near(plk_burst_item item, int channel, int reach, output plk_record found);
    int unsigned want = tsync_of(item);
    int count = 0;
    found = null;
    foreach (env.out_mon.records[i]) begin
      int distance = int'(env.out_mon.records[i].tsync_frame - want);
      if (distance < 0) distance = -distance;
      if (env.out_mon.records[i].channel != channel || distance >= reach) continue;
      if (found != null || distance >= 256)
        $display("[release] record %s lies %0d frames from the burst at frame %0d",
                 env.out_mon.records[i].describe(), distance, want);
      if (found == null || distance < 256) found = env.out_mon.records[i];
      count++;
    end
    return count;
  endfunction

  // Exactly one complete record on the burst's own channel, at its offset
  task check_complete(plk_burst_item item, string what);
    plk_record found;
    int count = records_near(item, item.channel, 256, found);
    env.check(count == 1, $sformatf(
              "%s on channel %0d near frame %0d gives %0d records (expected 1)", what,
              item.channel, tsync_of(item), count));
    if (found == null) return;
    env.check(found.reason() == REASON_COMPLETE && found.count == item.payload, $sformatf(
              "%s gives record %s (expected complete with %0d LLRs)", what, found.describe(),
              item.payload));
    env.check(hertz_of(found.frequency) - item.offset_hz < 2000 &&
                  hertz_of(found.frequency) - item.offset_hz > -2000, $sformatf(
              "%s record offset %0d Hz (burst at %0d Hz)", what, hertz_of(found.frequency),
              item.offset_hz));
  endtask

  // Exactly one record of a burst on its own channel, whatever its end
  task check_confirmed(plk_burst_item item, string what);
    plk_record found;
    int count = records_near(item, item.channel, 256, found);
    env.check(count == 1, $sformatf(
              "%s on channel %0d near frame %0d gives %0d records (expected 1)", what,
              item.channel, tsync_of(item), count));
  endtask

  // A boundary burst gives its owner's complete record and no other record on
  // either channel. Images and wrong chirp counts lie up to 640 frames away.
  task check_boundary(plk_burst_item item, int neighbour, string what);
    plk_record found;
    int owner_count = records_near(item, item.channel, 640, found);
    int neighbour_count = records_near(item, neighbour, 640, found);
    check_complete(item, what);
    env.check(owner_count == 1 && neighbour_count == 0, $sformatf(
              "%s gives %0d records on channel %0d and %0d on channel %0d within 640 frames (expected 1 and 0)",
              what, owner_count, item.channel, neighbour_count, neighbour));
  endtask

  // Run the model again without some enable writes, and count its records of
  // a channel within reach frames of a t_sync frame
  function int model_records_without(int unsigned skipped[$], int channel, int unsigned tsync,
                                     int reach);
    plk_model_event kept[$] = esb.events;
    int count = 0;
    esb.events.delete();
    foreach (kept[i])
    if (kept[i].kind != PLK_EV_CH_ENABLE || !(kept[i].frame inside {skipped}))
      esb.events.push_back(kept[i]);
    if (esb.run_exact(plk_tb_log_pkg::in_data, plk_tb_log_pkg::in_time, plk_tb_log_pkg::in_lost))
      foreach (esb.expected[k]) begin
        int distance = int'(esb.expected[k].tsync_frame - tsync);
        if (distance < 0) distance = -distance;
        if (esb.expected[k].channel == channel && distance < reach) count++;
      end
    esb.events = kept;
    return count;
  endfunction

  // Every context started once, freed once, and none left busy
  task check_contexts();
    bit [31:0] value;
    env.read(REG_ACTIVE, value);
    env.check(value == 0, $sformatf("ACTIVE %0d once every record has left", value));
    env.check(env.probe.free_faults == 0, $sformatf(
              "%0d contexts started while busy or freed while idle", env.probe.free_faults));
    env.check(env.probe.start_count == env.probe.free_count &&
                  env.probe.free_count == env.out_mon.records.size(), $sformatf(
              "%0d contexts started, %0d freed, %0d records", env.probe.start_count,
              env.probe.free_count, env.out_mon.records.size()));
  endtask
endclass

// A channel disabled between the confirmation of its burst and the release
class plk_held_disable_test extends plk_release_test;
  function new(plk_env env);
    super.new(env, "held_disable");
  endfunction

  // Segments whose closing pilot block completes by the end frame, or -1
  // when a close lies too near the end frame to decide
  function int closed_segments(plk_burst_item item, int unsigned end_frame);
    int closed = 0;
    int segments = (item.payload + item.spacing - 1) / item.spacing;
    for (int k = 1; k <= segments; k++) begin
      int symbols = 32 + item.pilot_len + k * (item.spacing + item.pilot_len);
      int margin = int'(end_frame - tsync_of(item)) - symbols * (4 << item.rate_code);
      if (margin < 32 && margin > -32) return -1;
      if (margin >= 0) closed++;
    end
    return closed;
  endfunction

  task body();
    plk_burst_item held;
    plk_burst_item round[$];
    plk_burst_item again;
    plk_record found;
    bit [31:0] value;
    bit [31:0] mask;
    int channel = 3;
    int per_round = env.cfg.num_ctx < env.cfg.num_ch ? env.cfg.num_ctx : env.cfg.num_ch;
    int unsigned tsync;
    int unsigned grid;
    int unsigned end_frame;
    int unsigned confirmed;
    int closed;
    int count;
    int unsigned skipped[$];

    choose_format();
    held = burst_at(channel, 12000);
    mask = per_round >= 32 ? 32'hFFFF_FFFF : (32'd1 << per_round) - 1;
    env.out_mon.set_load(900, 2, 50);
    open_marked(mask);
    enable_at(next_gap(), 32'd1 << channel, "channel enabled alone");
    void'(seq.add(held, 32));

    // Disable in the gap before the sweep that would release the burst
    tsync = tsync_of(held);
    grid = release_grid(tsync);
    $display("[held] t_sync frame %0d, release sweep at grid point %0d", tsync, grid);
    enable_at(gap_before(grid), 32'd0, $sformatf("channel %0d disabled", channel));
    end_frame = env.apb.last_frame - 1;
    env.check(env.probe.conf_count == 0, $sformatf(
              "%0d confirmations released before the disable (expected 0)", env.probe.conf_count));

    // Enable every channel of the round once the disabled burst is over
    env.wait_frames(2 * env.cfg.acq_n);
    env.read(REG_ACTIVE, value);
    env.check(value == 0, $sformatf("ACTIVE %0d after the disabled burst", value));
    confirmed = env.probe.conf_count;
    enable_at(next_gap(), mask, "channels enabled again");

    // Fill every context at once with the output stalled, the disabled channel's next burst among them
    for (int c = 0; c < per_round; c++) round.push_back(burst_at(c, 20000 - 2000 * c));
    again = round[channel];
    env.out_mon.set_load(0);
    foreach (round[i]) void'(seq.add(round[i], 32 + i));
    env.wait_confirmations(confirmed + per_round, 2 * held.length_frames());
    env.read(REG_ACTIVE, value);
    env.check(value == env.cfg.num_ctx && env.probe.conf_count == confirmed + per_round,
              $sformatf("ACTIVE %0d after %0d confirmations of the round (expected %0d of %0d)",
                        value, env.probe.conf_count - confirmed, env.cfg.num_ctx, per_round));
    void'(list_acquisition(seq.bursts));
    env.out_mon.set_load(900, 2, 50);

    wait_air();
    finish(-1);

    // One aborted record of the held burst, cut at the disable frame
    count = records_near(held, channel, 640, found);
    env.check(count == 1, $sformatf(
              "burst disabled while held gives %0d records within 640 frames (expected 1 aborted)",
              count));
    if (found != null) begin
      closed = closed_segments(held, end_frame);
      env.check(found.reason() == REASON_ABORTED, $sformatf(
                "record %s of the held burst is aborted", found.describe()));
      if (closed < 0)
        $display("[held] a segment closes within 32 frames of end frame %0d, LLR count not checked",
                 end_frame);
      else
        env.check(found.count == closed * held.spacing, $sformatf(
                  "aborted record holds %0d LLRs (expected %0d segments closed by frame %0d)",
                  found.count, closed, end_frame));
    end
    skipped.push_back(end_frame + 1);
    env.check(model_records_without(skipped, channel, tsync, 256) == 1,
              "model without the disable releases the held burst once");
    foreach (round[i]) check_complete(round[i], i == channel ? "burst after re-enable" : "round burst");
    check_contexts();
  endtask
endclass

// A neighbour disabled while a boundary burst is in its confirmation
class plk_neighbour_disable_test extends plk_release_test;
  function new(plk_env env);
    super.new(env, "neighbour_disable");
  endfunction

  task body();
    plk_burst_item held_case;
    plk_burst_item confirming_case;
    plk_burst_item owner_after;
    plk_burst_item neighbour_after;
    int owner = 5;
    int neighbour = 6;
    bit [31:0] both = (32'd1 << owner) | (32'd1 << neighbour);
    int unsigned tsync;
    int unsigned held_writes[$];
    int unsigned confirming_writes[$];

    choose_format();
    held_case = burst_at(owner, 150000);
    confirming_case = burst_at(owner, 150000);
    owner_after = burst_at(owner, -10000);
    neighbour_after = burst_at(neighbour, 10000);
    env.out_mon.set_load(900, 2, 50);
    open_marked(both);

    // Disable the neighbour while both channels hold the boundary burst
    void'(seq.add(held_case, 32));
    tsync = tsync_of(held_case);
    enable_at(gap_before(release_grid(tsync)), 32'd1 << owner, "neighbour disabled while held");
    held_writes.push_back(env.apb.last_frame);
    enable_at(gap_before(release_grid(tsync) + 2 * half_window()), both,
              "neighbour enabled again");
    held_writes.push_back(env.apb.last_frame);

    // Disable the neighbour during the confirmation windows
    wait_air();
    void'(seq.add(confirming_case, 32));
    tsync = tsync_of(confirming_case);
    enable_at(gap_before(grid_at_or_before(tsync)), 32'd1 << owner,
              "neighbour disabled while confirming");
    confirming_writes.push_back(env.apb.last_frame);
    enable_at(gap_before(release_grid(tsync) + 2 * half_window()), both,
              "neighbour enabled again");
    confirming_writes.push_back(env.apb.last_frame);

    // Later bursts on both channels, one at a time so that neither sees the other's images
    wait_air();
    void'(seq.add(owner_after, 32));
    wait_air();
    void'(seq.add(neighbour_after, 32));
    wait_air();
    finish(-1);
    void'(list_acquisition(seq.bursts));
    check_boundary(held_case, neighbour, "boundary burst, neighbour disabled while held");
    check_boundary(confirming_case, neighbour, "boundary burst, neighbour disabled while confirming");

    // Show what the model gives without each round's disable, to tell its effects from acquisition's
    $display("[release] model without the disable while held: %0d and %0d records on channels %0d and %0d",
             model_records_without(held_writes, owner, tsync_of(held_case), 640),
             model_records_without(held_writes, neighbour, tsync_of(held_case), 640), owner,
             neighbour);
    $display("[release] model without the disable while confirming: %0d and %0d records on channels %0d and %0d",
             model_records_without(confirming_writes, owner, tsync_of(confirming_case), 640),
             model_records_without(confirming_writes, neighbour, tsync_of(confirming_case), 640),
             owner, neighbour);
    check_complete(owner_after, "later burst on the owner");
    check_complete(neighbour_after, "later burst on the neighbour");
    check_contexts();
  endtask
endclass

// A neighbour whose candidate table is full while a boundary burst is pending
class plk_neighbour_full_test extends plk_release_test;
  function new(plk_env env);
    super.new(env, "neighbour_full");
  endfunction

  task body();
    plk_burst_item first_neighbour;
    plk_burst_item second_neighbour;
    plk_burst_item boundary;
    plk_burst_item owner_after;
    plk_burst_item neighbour_after;
    int owner = 5;
    int neighbour = 6;

    // Two preambles 900 frames apart take both entries of the neighbour, and
    // both have detected when the boundary burst starts 1,100 frames after
    // the second. The neighbour frees its first entry only in the last
    // chirp of the boundary burst's up-chirps.
    choose_format();
    first_neighbour = burst_at(neighbour, 20000);
    second_neighbour = burst_at(neighbour, 90000);
    first_neighbour.snr_db = 9;
    second_neighbour.snr_db = 9;
    boundary = burst_at(owner, 150000);
    owner_after = burst_at(owner, -10000);
    neighbour_after = burst_at(neighbour, 10000);
    env.out_mon.set_load(900, 2, 50);
    open_marked((32'd1 << owner) | (32'd1 << neighbour));
    void'(seq.add(first_neighbour, 32));
    void'(seq.add(second_neighbour, 32 + 900));
    void'(seq.add(boundary, 32 + 2000));

    // Later bursts on both channels, one at a time so that neither sees the other's images
    wait_air();
    void'(seq.add(owner_after, 32));
    wait_air();
    void'(seq.add(neighbour_after, 32));
    wait_air();
    finish(-1);
    void'(list_acquisition(seq.bursts));
    check_complete(first_neighbour, "first neighbour burst");
    check_complete(second_neighbour, "second neighbour burst");
    check_boundary(boundary, neighbour, "boundary burst while the neighbour is full");
    check_complete(owner_after, "later burst on the owner");
    check_complete(neighbour_after, "later burst on the neighbour");
    check_contexts();
  endtask
endclass
