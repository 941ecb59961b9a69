// Reconfiguration tests

// Random commits and coefficient swaps under traffic. The quiet variant runs
// the same input and swaps without the commits, for the bystander compare.
// A channel takes one commit per HOLD_FRAMES, so the make target runs four
// scenes of 125 commits and 5 swaps side by side.
class plk_reconfig_test extends plk_traffic_test;
  bit quiet;
  int target_commits;
  int target_swaps;
  int margin_frames;
  int swap_lead;
  bit [31:0] bystanders;
  bit [31:0] addressed;

  // Planned commits, one write each, in frame order
  int unsigned commit_at[$];
  bit [31:0] commit_mask[$];
  bit [31:0] commit_cfg[$];
  bit [31:0] commit_sync[$];

  // Planned swaps and the frames at which they took effect
  int unsigned swap_at[$];
  int unsigned swap_frames[$];

  // Commits as they landed, per channel
  int unsigned landed_frame[$];
  int landed_channel[$];
  bit [31:0] landed_cfg[$];

  int unsigned end_frame;
  int refused;

  string mode;

  function new(plk_env env, string name);
    super.new(env, name);
    quiet = name == "reconfig_quiet";
    mode  = "commit";
    if (quiet) mode = "quiet";
    target_commits = 125;
    target_swaps   = 5;
    margin_frames  = 10;
    swap_lead      = 6;
    refused        = 0;
    void'($value$plusargs("commits=%d", target_commits));
    void'($value$plusargs("swaps=%d", target_swaps));
  endfunction

  function string records_file(string mode);
    return $sformatf("reconfig_records.%s.%0d.txt", mode, env.cfg.seed);
  endfunction

  // Draw a legal format that keeps a burst short
  function bit [31:0] draw_cfg();
    int spacing = $urandom_range(32, env.cfg.max_pilot_spacing);
    int payload = $urandom_range(1, 256);
    int rate_code = $urandom_range(0, 9) < 7 ? 0 : 1;
    int rolloff = $urandom_range(0, 1);
    int pilot_len = $urandom_range(0, 1) ? 16 : 8;
    int interp = $urandom_range(0, 1);
    return env.regs.cfg_value(rate_code, rolloff, pilot_len, interp, spacing, payload);
  endfunction

  // Symbols after the preamble and the burst length in frames for a format
  function int length_of(bit [31:0] cfg_word);
    int spacing = int'(cfg_word[17:8]);
    int payload = int'(cfg_word[31:20]);
    int pilot_len = cfg_word[3] ? 16 : 8;
    int symbols = 32 + pilot_len * (1 + (payload + spacing - 1) / spacing) + payload;
    return 10 * 512 + symbols * (4 << cfg_word[1:0]) + 64;
  endfunction

  // Plan one write per commit, each channel a hold and a margin after its last
  task plan_commits();
    int unsigned next_at[];
    int hold = env.cfg.hold_frames();
    next_at = new[env.cfg.num_ch];
    for (int c = 0; c < env.cfg.num_ch; c++)
      next_at[c] = 64 + $urandom_range(0, hold / 4) + (addressed[c] ? 0 : 32'hFFFF_0000);
    while (commit_at.size() < target_commits) begin
      int first = 0;
      for (int c = 1; c < env.cfg.num_ch; c++) if (next_at[c] < next_at[first]) first = c;
      commit_at.push_back(next_at[first]);
      commit_mask.push_back(32'd1 << first);
      commit_cfg.push_back(draw_cfg());
      commit_sync.push_back($urandom);
      next_at[first] += hold + margin_frames + $urandom_range(0, 8);
    end
    end_frame = commit_at[$] + 2000;
    if (end_frame < 20000) end_frame = 20000;
  endtask

  // Settings that a preamble starting at a frame would get on a channel
  function bit [31:0] settings_at(int channel, int unsigned frame, output bit [31:0] sync_word,
                                  output int distance);
    bit [31:0] value = 32'h1000_800C;
    sync_word = 32'h1ACF_FC1D;
    distance  = 1 << 30;
    foreach (commit_at[i]) begin
      int gap;
      if (!commit_mask[i][channel]) continue;
      gap = int'(frame) - int'(commit_at[i]);
      if ((gap < 0 ? -gap : gap) < distance) distance = gap < 0 ? -gap : gap;
      if (gap >= 0) begin
        value = commit_cfg[i];
        sync_word = commit_sync[i];
      end
    end
    return value;
  endfunction

  // Fill every channel with bursts in the format their snapshot will have
  task plan_bursts();
    int limit = 480;
    int unsigned cursor[];
    cursor = new[env.cfg.num_ch];
    foreach (cursor[c]) cursor[c] = 200 + $urandom_range(0, 3000);
    while (seq.bursts.size() < limit) begin
      plk_burst_item item;
      bit [31:0] cfg_word;
      bit [31:0] sync_word;
      int distance;
      int c = 0;
      for (int k = 1; k < env.cfg.num_ch; k++) if (cursor[k] < cursor[c]) c = k;
      if (cursor[c] + 6000 > end_frame) break;

      // Keep preambles clear of the commit frames of their channel
      cfg_word = settings_at(c, cursor[c], sync_word, distance);
      if (distance < 80) begin
        cursor[c] += 160;
        continue;
      end
      item = seq.draw(c, 1, 256);
      item.rate_code = int'(cfg_word[1:0]);
      item.rolloff = int'(cfg_word[2]);
      item.pilot_len = cfg_word[3] ? 16 : 8;
      item.interp = int'(cfg_word[4]);
      item.spacing = int'(cfg_word[17:8]);
      item.payload = int'(cfg_word[31:20]);
      item.sync_word = sync_word;
      item.offset_hz = int'($urandom_range(0, 80_000)) - 40_000;
      item.snr_db = $urandom_range(9, 14);
      item.start = real'(cursor[c]);
      seq.bursts.push_back(item);
      cursor[c] += length_of(cfg_word) + $urandom_range(600, 3000);
    end
  endtask

  // Swaps spread over the run, alternating between the two prototypes
  task plan_swaps();
    for (int k = 0; k < target_swaps; k++)
      swap_at.push_back(300 + (end_frame - 2500) / target_swaps * k + $urandom_range(0, 200));
  endtask

  task wait_frame(int unsigned frame);
    while (!env.probe.frame_any || $signed(env.probe.frame_newest - frame) < 0) #(3.0 * 128 + 1.0);
    @(posedge env.rst_vif.clk);
  endtask

  // Request a swap at a planned frame tick, so that both runs swap at one frame
  task swap(int variant, int unsigned request_frame);
    int taps = plk_coef_design(variant);
    for (int i = 0; i < taps; i++) env.write(env.regs.coef_addr(i), 32'(plk_coef(i)));
    env.check($signed(env.probe.frame_newest - request_frame) < 0, $sformatf(
              "coefficients loaded before frame %0d", request_frame));
    while (!env.probe.frame_any || $signed(
        env.probe.frame_newest - request_frame
    ) < 0)
      @(posedge env.rst_vif.clk);
    env.write(REG_SWAP, 32'd1);
    swap_frames.push_back(env.apb.last_frame);
    env.wait_swap_done();
  endtask

  // Give the model the frame at which each swap took effect in the block. A
  // request that lands after the last sample of the frame in flight moves to
  // the next frame, which the register write alone does not show.
  function void use_block_swap_frames();
    int k = 0;
    int late = 0;
    foreach (env.sb.events[i])
    if (env.sb.events[i].kind == PLK_EV_SWAP && k < plk_tb_log_pkg::swap_frames.size()) begin
      env.sb.events[i].frame = plk_tb_log_pkg::swap_frames[k];
      k++;
    end
    env.check(k == plk_tb_log_pkg::swap_frames.size() && k == target_swaps + 1, $sformatf(
              "%0d swaps requested, %0d seen in the block", k, plk_tb_log_pkg::swap_frames.size()));

    // Check each swap against the frame of its request
    foreach (swap_frames[j]) begin
      int unsigned seen;
      if (j + 1 >= plk_tb_log_pkg::swap_frames.size()) break;
      seen = plk_tb_log_pkg::swap_frames[j+1];
      if (seen != swap_frames[j]) late++;
      env.check(seen == swap_frames[j] || seen == swap_frames[j] + 1, $sformatf(
                "swap %0d requested in frame %0d takes effect at frame %0d", j, swap_frames[j], seen
                ));
    end
    $display("[reconfig] %0d swaps took effect in the frame of their request, %0d in the next",
             swap_frames.size() - late, late);
    swap_frames.delete();
    for (int j = 1; j < plk_tb_log_pkg::swap_frames.size(); j++)
    swap_frames.push_back(plk_tb_log_pkg::swap_frames[j]);
  endfunction

  // Name a ready channel and one deep in its hold, which refuses the whole write
  task try_refused(int channel);
    int partners[$];
    int unsigned newest = env.probe.frame_newest;
    for (int p = 0; p < env.cfg.num_ch; p++) begin
      int age = $signed(newest - env.regs.commit_frame[p]);
      if (p != channel && env.regs.held[p] && age >= 8 && age <= env.cfg.hold_frames() - 8)
        partners.push_back(p);
    end
    if (partners.size() == 0) return;
    env.commit((32'd1 << channel) | (32'd1 << partners[$urandom_range(0, partners.size()-1)]));
    refused++;
  endtask

  task do_commit(int index);
    int c = 0;
    while (!commit_mask[index][c]) c++;

    // Wait out a hold that a late commit before it stretched
    if (env.regs.held[c]) wait_frame(env.regs.commit_frame[c] + env.cfg.hold_frames() + 2);
    env.regs.age(env.probe.frame_newest);
    env.configure(c, commit_cfg[index], commit_sync[index]);
    if ($urandom_range(0, 2) == 0) try_refused(c);
    env.commit(commit_mask[index]);
    landed_frame.push_back(env.apb.last_frame);
    landed_channel.push_back(c);
    landed_cfg.push_back(commit_cfg[index]);
  endtask

  // Write the records of a channel set, context byte cleared, one per line
  function void save(string path, bit [31:0] mask);
    int fd = $fopen(path, "w");
    foreach (env.out_mon.records[i]) begin
      plk_record item = env.out_mon.records[i];
      if (!mask[item.channel]) continue;
      $fwrite(fd, "%0d %0d", item.channel, item.tsync_frame);
      foreach (item.words[w])
      $fwrite(fd, " %016h", w == 0 ? item.words[w] & ~64'hFF00 : item.words[w]);
      $fwrite(fd, "\n");
    end
    $fclose(fd);
  endfunction

  // Whether a commit to a channel landed after one frame and at or before another
  function bit landed_between(int channel, int unsigned after, int unsigned upto);
    foreach (landed_frame[j])
    if (landed_channel[j] == channel && $signed(
            landed_frame[j] - after
        ) > 0 && $signed(
            upto - landed_frame[j]
        ) >= 0)
      return 1;
    return 0;
  endfunction

  // Epoch, snapshot and crossed flag of every record, from the landed commits
  // and swaps and against the model record of the same burst
  task check_snapshots();
    int wrong_epoch = 0;
    int wrong_count = 0;
    int wrong_crossed = 0;
    int crossed = 0;
    int checked = 0;
    int on_addressed = 0;
    int epoch_as_model = 0;
    int committed = 0;
    int previous_bank = 0;
    int mid_burst = 0;
    int crossed_as_model = 0;
    int model_crossed = 0;
    int compared = 0;
    bit used[];
    used = new[env.sb.expected.size()];
    foreach (env.out_mon.records[i]) begin
      plk_record item = env.out_mon.records[i];
      plk_record want;
      int unsigned first = item.tsync_frame - 10 * 512;
      int epoch = 0;
      bit [31:0] cfg_word = 32'h1000_800C;
      int k;
      int m;
      int unsigned last;
      bit spans = 0;
      bit near = 0;
      foreach (landed_frame[j])
      if (landed_channel[j] == item.channel && $signed(first - landed_frame[j]) >= 0) begin
        epoch++;
        cfg_word = landed_cfg[j];
      end
      if (item.epoch != epoch % 256) wrong_epoch++;
      if (item.reason() == 0 && item.count != int'(cfg_word[31:20])) wrong_count++;

      // Compare with the model record of the same burst
      m = env.sb.find(env.sb.expected, item.channel, item.tsync_frame, used);
      k = plk_rec_find(item.channel, item.tsync_frame);
      if (m < 0 || k < 0) begin
        $display("[reconfig] block record %s frequency %08h metric %04h has no model record",
                 item.describe(), item.frequency, item.metric);
        continue;
      end
      used[m] = 1;
      want = env.sb.expected[m];
      last = plk_rec_end_frame(k);
      compared++;
      if (item.crossed() == want.crossed()) crossed_as_model++;
      if (want.crossed()) model_crossed++;
      if (addressed[item.channel]) begin
        on_addressed++;
        if (item.epoch == want.epoch) epoch_as_model++;
        if (want.epoch != 0) committed++;
        if (landed_between(item.channel, first, item.tsync_frame)) previous_bank++;
        else if (landed_between(item.channel, item.tsync_frame, last)) mid_burst++;
      end

      // Crossed when a swap frame lies after the first preamble frame and at or before the end
      foreach (swap_frames[j]) begin
        int after_first = $signed(swap_frames[j] - first);
        int before_last = $signed(last - swap_frames[j]);
        if (after_first > 0 && before_last >= 0) spans = 1;
        if ((after_first >= -2 && after_first <= 2) || (before_last >= -2 && before_last <= 2))
          near = 1;
      end
      if (near) continue;
      checked++;
      if (spans) crossed++;
      if (item.crossed() != spans) wrong_crossed++;
    end

    foreach (used[m])
      if (!used[m])
        $display(
            "[reconfig] model record %s frequency %08h metric %04h not seen",
            env.sb.expected[m].describe(),
            env.sb.expected[m].frequency,
            env.sb.expected[m].metric
        );

    $display(
        "[reconfig] %0d records on addressed channels: epoch as the model on %0d, %0d on a committed snapshot, %0d with a commit during the preamble, %0d with one during the data",
        on_addressed, epoch_as_model, committed, previous_bank, mid_burst);
    $display(
        "[reconfig] crossed flag as the model on %0d of %0d records, %0d of them config-crossed",
        crossed_as_model, compared, model_crossed);
    env.check(compared == env.out_mon.records.size(), $sformatf(
              "%0d of %0d records have a model record", compared, env.out_mon.records.size()));
    env.check(epoch_as_model == on_addressed && committed > 0 && previous_bank > 0, $sformatf(
              "epoch as the model on %0d of %0d addressed records", epoch_as_model, on_addressed));
    env.check(crossed_as_model == compared && model_crossed > 0 && model_crossed < compared,
              $sformatf(
              "crossed flag as the model on %0d of %0d records", crossed_as_model, compared));
    env.check(wrong_epoch == 0, $sformatf(
              "%0d records with an epoch other than their snapshot's", wrong_epoch));
    env.check(wrong_count == 0, $sformatf(
              "%0d complete records with a count other than their snapshot's payload", wrong_count
              ));
    env.check(wrong_crossed == 0 && crossed > 0, $sformatf(
              "crossed flag right on %0d records, %0d of them spanning a swap (%0d wrong)",
              checked,
              crossed,
              wrong_crossed
              ));
  endtask

  task body();
    int next_commit = 0;
    int next_swap = 0;
    bit [31:0] value;
    bit [31:0] all = (env.cfg.num_ch >= 32) ? 32'hFFFF_FFFF : (32'd1 << env.cfg.num_ch) - 1;
    int base = $urandom_range(0, env.cfg.num_ch / 4 - 1);
    plk_burst_item planned[$];

    // Four channels are never committed, the rest take every commit
    bystanders = 0;
    for (int k = 0; k < 4; k++) bystanders[base+k*env.cfg.num_ch/4] = 1;
    addressed = all & ~bystanders;

    // Empty the record file first, so that a run that stops early leaves nothing to compare
    $fclose($fopen(records_file(mode), "w"));

    plan_commits();
    plan_swaps();
    plan_bursts();
    $display(
        "[reconfig] %s run: %0d commits and %0d swaps planned over %0d frames, %0d bursts, bystander channels %08h",
        mode, commit_at.size(), swap_at.size(), end_frame, seq.bursts.size(), bystanders);

    // Bring up on the reset settings and place every burst
    planned = seq.bursts;
    env.out_mon.set_load(700, 2, 100);
    open(all, 0);
    seq.bursts = planned;
    foreach (seq.bursts[i]) begin
      plk_burst_item item = seq.bursts[i];
      bit ok = item.place(item.start * env.cfg.frame_inputs(), seq.sigma);
      env.check(ok, $sformatf("model accepts burst %s", item.describe()));
    end

    // Run commits and swaps in frame order
    while (next_commit < commit_at.size() || next_swap < swap_at.size()) begin
      bit take_swap = next_swap < swap_at.size() &&
          (next_commit >= commit_at.size() || swap_at[next_swap] <= commit_at[next_commit]);
      wait_frame(take_swap ? swap_at[next_swap] : commit_at[next_commit]);
      if (take_swap) begin
        $display("[reconfig] swap %0d at frame %0d", next_swap, env.probe.frame_newest);
        swap((next_swap + 1) % 2, swap_at[next_swap] + swap_lead);
        next_swap++;
      end else begin
        if (!quiet) do_commit(next_commit);
        next_commit++;
        if (next_commit % 50 == 0)
          $display("[reconfig] %0d commits by frame %0d", next_commit, env.probe.frame_newest);
      end
    end

    wait_air();
    use_block_swap_frames();
    env.drain_and_score(-1);
    check_counters(0);
    env.read(REG_CNT_COMMIT, value);
    env.check(value == (quiet ? 0 : commit_at.size()), $sformatf(
              "CNT_COMMIT %0d after %0d planned commits", value, quiet ? 0 : commit_at.size()));
    env.check(swap_frames.size() == target_swaps, $sformatf(
              "%0d coefficient swaps", swap_frames.size()));
    if (!quiet) check_snapshots();
    save(records_file(mode), bystanders);
    $display(
        "[reconfig] %s run: %0d commits, %0d refused commits, %0d swaps, %0d of %0d records equal to the model, %0d config-crossed, %0d on bystander channels",
        mode, value, refused, swap_frames.size(), env.sb.matched, env.out_mon.records.size(),
        count_crossed(), count_on(bystanders));
  endtask

  function int count_on(bit [31:0] mask);
    int count = 0;
    foreach (env.out_mon.records[i]) if (mask[env.out_mon.records[i].channel]) count++;
    return count;
  endfunction

  function int count_crossed();
    int count = 0;
    foreach (env.out_mon.records[i]) if (env.out_mon.records[i].crossed()) count++;
    return count;
  endfunction
endclass

// Bystander records of the two reconfiguration runs must be identical
class plk_reconfig_compare_test extends plk_test;
  function new(plk_env env);
    super.new(env, "reconfig_compare");
  endfunction

  function bit load(string path, ref string lines[string]);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      int channel;
      int tsync;
      if ($sscanf(line, "%d %d", channel, tsync) != 2) continue;
      lines[$sformatf("%0d:%0d", channel, tsync)] = line;
    end
    $fclose(fd);
    return 1;
  endfunction

  task body();
    string with_commits[string];
    string without_commits[string];
    string commit_path = $sformatf("reconfig_records.commit.%0d.txt", env.cfg.seed);
    string quiet_path = $sformatf("reconfig_records.quiet.%0d.txt", env.cfg.seed);
    int same = 0;
    env.check(load(commit_path, with_commits), {"read ", commit_path});
    env.check(load(quiet_path, without_commits), {"read ", quiet_path});
    foreach (without_commits[key]) begin
      if (!with_commits.exists(key)) begin
        env.check(0, $sformatf("bystander record %s missing from the run with commits", key));
        continue;
      end
      if (with_commits[key] == without_commits[key]) same++;
      else env.check(0, $sformatf("bystander record %s differs between the runs", key));
    end
    foreach (with_commits[key])
      if (!without_commits.exists(key))
        env.check(0, $sformatf("bystander record %s missing from the run without commits", key));
    $display("[reconfig] %0d of %0d bystander records identical in both runs", same,
             without_commits.size());
    env.check(same > 0 && same == without_commits.size(), $sformatf(
              "%0d of %0d bystander records identical", same, without_commits.size()));
  endtask
endclass
