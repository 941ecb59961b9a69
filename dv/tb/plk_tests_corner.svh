// Top-level corner tests

// Scoreboard that gives the model the samples the block lost
class plk_exact_scoreboard extends plk_scoreboard;
  function new(plk_tb_cfg cfg);
    super.new(cfg);
  endfunction

  // Run the model, entering each logged sample that became a zero as an overrun
  function bit run_exact(ref bit [31:0] data[$], ref bit [63:0] times[$], ref int unsigned lost[$]);
    int status;
    int next_lost = 0;
    int swap_index = 0;
    if (plk_model_config(
            cfg.num_ch, cfg.num_ctx, cfg.acq_n, cfg.max_pilot_spacing, cfg.max_payload
        ) < 0) begin
      faults.push_back($sformatf("model config: %s", plk_model_error()));
      return 0;
    end
    plk_block_reset();

    // A swap takes effect with the first frame whose last sample arrives after
    // the request, one frame after its register stamp when the frame in
    // flight is already complete, so give the model the frame the block used
    foreach (events[i])
    if (events[i].kind == PLK_EV_SWAP) begin
      if (swap_index < plk_tb_log_pkg::swap_frames.size()) begin
        int unsigned used = plk_tb_log_pkg::swap_frames[swap_index];
        if (used != events[i].frame && used != events[i].frame + 1)
          faults.push_back($sformatf(
                           "swap stamped for frame %0d took effect at frame %0d",
                           events[i].frame,
                           used
                           ));
        events[i].frame = used;
      end
      swap_index++;
    end

    foreach (events[i]) begin
      status = plk_block_event(events[i].frame, events[i].kind, events[i].arg0, events[i].arg1,
                               events[i].arg2);
      if (status < 0) begin
        faults.push_back($sformatf("model event: %s", plk_model_error()));
        return 0;
      end
    end

    $display("[sb] running the model over %0d input samples, %0d lost, and %0d events",
             data.size(), lost.size(), events.size());
    foreach (data[i]) begin
      if (next_lost < lost.size() && lost[next_lost] == i) begin
        status = plk_block_overrun(times[i]);
        next_lost++;
      end else begin
        status = plk_block_push(data[i], times[i]);
      end
      if (status < 0) begin
        faults.push_back($sformatf("model push: %s", plk_model_error()));
        return 0;
      end
    end
    if (next_lost != lost.size())
      faults.push_back($sformatf(
                       "%0d lost entries lie beyond the %0d logged samples",
                       lost.size() - next_lost,
                       data.size()
                       ));
    void'(plk_block_finish());

    // Rebuild the model records as if seen on m_axis
    expected.delete();
    for (int r = 0; r < plk_rec_count(); r++) begin
      plk_record item = new();
      string fault;
      int words = plk_rec_words(r);
      for (int w = 0; w < words; w++) item.words.push_back(plk_rec_word(r, w));
      item.last_keep = 8'hFF;
      if (words > 4) begin
        int used = int'(item.words[0][47:32]) - 8 * (words - 5);
        item.last_keep = 8'((1 << used) - 1);
      end
      fault = item.decode();
      if (fault != "") faults.push_back($sformatf("model record %0d: %s", r, fault));
      expected.push_back(item);
    end
    $display("[sb] model gives %0d records", expected.size());
    return 1;
  endfunction
endclass

// Common steps of the corner tests
virtual class plk_corner_test extends plk_traffic_test;
  plk_exact_scoreboard esb;
  longint unsigned release_cycle;
  int swaps_done;
  int model_counts[8];

  function new(plk_env env, string name);
    super.new(env, name);
    esb = new(env.cfg);
    env.sb = esb;
  endfunction

  // Reset and bring the block up, noting the cycle at which reset ended
  task open_marked(bit [31:0] mask, bit do_commit = 1);
    env.reset();
    release_cycle = env.probe.cycle;
    swaps_done = 0;
    seq.bursts.delete();
    seq.scene_seed = env.cfg.seed;
    seq.sigma = 200.0;
    seq.open_scene();
    env.bring_up(mask, cfg_words, sync_words, do_commit);
    swaps_done++;
  endtask

  // Frame of a burst's t_sync, from the model's waveform
  function int unsigned tsync_of(plk_burst_item item);
    return int'(plk_burst_tsync(item.burst_id)) / env.cfg.frame_inputs() + 11;
  endfunction

  // The record of a burst, or of the confirmation that stood in for it.
  // Strong preambles can be confirmed up to half a chirp off their t_sync.
  function plk_record record_of(plk_burst_item item);
    int unsigned want = tsync_of(item);
    plk_record best = null;
    int best_distance = 400;
    foreach (env.out_mon.records[i]) begin
      int distance = int'(env.out_mon.records[i].tsync_frame - want);
      if (distance < 0) distance = -distance;
      if (env.out_mon.records[i].channel != item.channel || distance >= best_distance) continue;
      best = env.out_mon.records[i];
      best_distance = distance;
    end
    return best;
  endfunction

  // Index of the accepted confirmation nearest a burst's t_sync, within half a chirp
  function int confirmation_of(plk_burst_item item);
    int want = int'(tsync_of(item));
    int best = -1;
    int best_distance = 256;
    foreach (plk_tb_log_pkg::conf_channel[i]) begin
      int distance = int'(plk_tb_log_pkg::conf_tsync[i]) - want;
      if (distance < 0) distance = -distance;
      if (plk_tb_log_pkg::conf_channel[i] != item.channel || distance >= best_distance) continue;
      best = i;
      best_distance = distance;
    end
    return best;
  endfunction

  function int hertz_of(bit [31:0] word);
    return int'((longint'(signed'(word)) * 640000) >>> 32);
  endfunction

  // List the bursts without a confirmation with their neighbours, and the
  // confirmations of no burst. A burst is due once acquisition can have
  // released it, half a chirp, two window steps and a sweep after t_sync.
  function int list_acquisition(plk_burst_item bursts[$]);
    int missed = 0;
    int pending = 0;
    bit used[] = new[plk_tb_log_pkg::conf_channel.size()];
    foreach (bursts[b]) begin
      int found = confirmation_of(bursts[b]);
      if (found >= 0) begin
        used[found] = 1;
        continue;
      end
      if (tsync_of(bursts[b]) + 512 + env.cfg.acq_n + 256 > env.in_drv.frames_sent()) begin
        pending++;
        continue;
      end
      missed++;
      $display("[acq] burst %0d not confirmed: ch %0d offset %0d Hz rate %0d Hz/s t_sync %0d",
               bursts[b].burst_id, bursts[b].channel, bursts[b].offset_hz, bursts[b].rate_hz_s,
               tsync_of(bursts[b]));

      // Neighbours whose preambles overlap this one
      foreach (bursts[n]) begin
        int step = (bursts[n].channel - bursts[b].channel + env.cfg.num_ch) % env.cfg.num_ch;
        int lag = int'(tsync_of(bursts[n])) - int'(tsync_of(bursts[b]));
        int near;
        if ((step != 1 && step != env.cfg.num_ch - 1) || lag <= -5120 || lag >= 5120) continue;
        near = confirmation_of(bursts[n]);
        $display("[acq]   neighbour burst %0d: ch %0d offset %0d Hz t_sync %0d, %0d Hz apart, %s",
                 bursts[n].burst_id, bursts[n].channel, bursts[n].offset_hz, tsync_of(bursts[n]),
                 (step == 1 ? 320000 : -320000) + bursts[n].offset_hz - bursts[b].offset_hz,
                 near < 0 ? "not confirmed" : $sformatf(
                 "confirmed at t_sync %0d", plk_tb_log_pkg::conf_tsync[near]));
      end
    end
    foreach (used[i])
      if (!used[i])
        $display("[acq] confirmation of no burst: ch %0d t_sync %0d offset %0d Hz",
                 plk_tb_log_pkg::conf_channel[i], plk_tb_log_pkg::conf_tsync[i],
                 hertz_of(plk_tb_log_pkg::conf_freq[i]));
    $display("[acq] %0d of %0d due bursts confirmed, %0d not yet due, %0d confirmations",
             bursts.size() - pending - missed, bursts.size() - pending, pending, used.size());
    return missed;
  endfunction

  function longint unsigned since_release();
    return env.probe.cycle - release_cycle;
  endfunction

  // Wait on the clock until a cycle count after the reset release
  task wait_until(longint unsigned target);
    while (since_release() + 64 < target) #(3.0 * 32);
    while (since_release() < target) @(posedge env.rst_vif.clk);
  endtask

  // Poll STATUS until the swap in flight has taken effect
  task wait_swap_fast(int limit_cycles = 20000);
    bit [31:0] value;
    int polls = 0;
    do begin
      env.read(REG_STATUS, value);
      polls++;
    end while (env.regs.swap_pending(
        value
    ) && 4 * polls < limit_cycles);
    env.check(!env.regs.swap_pending(value), "coefficient swap completes");
    env.regs.swap_requested = env.regs.swap_pending(value);
    swaps_done++;
  endtask

  // Request a swap and return the frame it is stamped with
  task swap(output int unsigned frame);
    env.write(REG_SWAP, 32'd1);
    frame = env.apb.last_frame;
    $display("[corner] swap requested for frame %0d", frame);
  endtask

  // Load a prototype into the inactive bank without swapping
  task load_inactive(int variant);
    int taps = plk_coef_design(variant);
    for (int i = 0; i < taps; i++) env.write(env.regs.coef_addr(i), 32'(plk_coef(i)));
  endtask

  // Wait for records to stop, checking the output on every pass
  task drain(int quiet_frames = 300);
    int seen = -1;
    while (seen != env.out_mon.records.size()) begin
      seen = env.out_mon.records.size();
      env.wait_frames(quiet_frames);
      env.out_mon.collect();
    end
  endtask

  // Compare records seen so far with the model run over the logged input
  task score_seen(int expect_records, int expect_unmatched);
    int spacing[];
    int unmatched;
    env.check(env.out_mon.framing_faults == 0, $sformatf(
              "%0d framing faults on m_axis", env.out_mon.framing_faults));
    if (expect_records >= 0)
      env.check(env.out_mon.records.size() == expect_records, $sformatf(
                "%0d records seen (expected %0d)", env.out_mon.records.size(), expect_records));
    esb.faults.delete();
    esb.matched = 0;
    esb.mismatched = 0;
    if (!esb.run_exact(plk_tb_log_pkg::in_data, plk_tb_log_pkg::in_time, plk_tb_log_pkg::in_lost)
        ) begin
      foreach (esb.faults[i]) env.check(0, esb.faults[i]);
      return;
    end
    foreach (model_counts[k]) model_counts[k] = int'(plk_block_counter(k));
    spacing = new[env.cfg.num_ch];
    foreach (spacing[c]) spacing[c] = env.regs.spacing_of(c);
    void'(esb.compare(env.out_mon.records, 32'hFFFF, spacing));
    foreach (esb.faults[i]) env.check(0, esb.faults[i]);
    env.check(esb.faults.size() == 0, $sformatf(
              "%0d records match the model bit for bit", esb.matched));
    unmatched = esb.expected.size() - esb.matched - esb.mismatched;
    foreach (esb.expected[k]) begin
      bit found = 0;
      foreach (env.out_mon.records[i])
      if (env.out_mon.records[i].channel == esb.expected[k].channel &&
          env.out_mon.records[i].tsync_frame == esb.expected[k].tsync_frame)
        found = 1;
      if (!found) $display("[corner] model record %s not seen", esb.expected[k].describe());
    end
    if (expect_unmatched >= 0)
      env.check(unmatched == expect_unmatched, $sformatf(
                "%0d model records without a record on m_axis (expected %0d)",
                unmatched,
                expect_unmatched
                ));
  endtask

  // Drain, stop the input and score, then check counters and interrupts
  task finish(int expect_records, int expect_drops = 0);
    bit [31:0] confirms = 0;
    bit [31:0] confirms_before;
    int seen;
    drain();
    env.in_drv.set_enabled(0);

    // Let a running sweep release its confirmations and their records leave,
    // because the model sees every logged frame at once
    do begin
      seen = env.out_mon.records.size();
      confirms_before = confirms;
      env.wait_cycles(4 * env.cfg.acq_n * env.cfg.num_ch + 20000);
      env.out_mon.collect();
      env.read(REG_CNT_CONFIRM, confirms);
    end while (confirms != confirms_before || seen != env.out_mon.records.size());
    score_seen(expect_records, expect_drops);
    check_counters_all(expect_drops);
    check_interrupts();
  endtask

  // Every counter against the scoreboard's own tally
  task check_counters_all(int expect_drops);
    bit [31:0] value[8];
    int want[8];
    string names[8] = '{
        "CNT_CONFIRM",
        "CNT_DROP",
        "CNT_DUPLICATE",
        "CNT_RING_TRUNC",
        "CNT_RECORD",
        "CNT_OVERRUN",
        "CNT_COMMIT",
        "CNT_ABORT"
    };
    bit [31:0] swap_value;
    int aborts = 0;
    int truncs = 0;
    foreach (env.out_mon.records[i]) begin
      if (env.out_mon.records[i].reason() == REASON_ABORTED) aborts++;
      if (env.out_mon.records[i].reason() == 1 && env.out_mon.records[i].cause() == 2) truncs++;
    end
    want[0] = model_counts[PLK_CNT_CONFIRM];
    want[1] = expect_drops;
    want[2] = model_counts[PLK_CNT_DUPLICATE];
    want[3] = truncs;
    want[4] = env.out_mon.records.size();
    want[5] = plk_tb_log_pkg::in_lost.size();
    want[6] = int'(env.regs.commits);
    want[7] = aborts;
    for (int k = 0; k < 8; k++) begin
      env.read(REG_CNT_CONFIRM + 16'(4 * k), value[k]);
      env.check(value[k] == want[k], $sformatf("%s %0d (expected %0d)", names[k], value[k], want[k]
                ));
    end
    env.check(model_counts[PLK_CNT_OVERRUN] == want[5], $sformatf(
              "model took %0d lost samples", model_counts[PLK_CNT_OVERRUN]));

    // Every accepted swap request has taken effect once
    env.read(REG_SWAP, swap_value);
    env.check(!swap_value[0] && swap_value[15:8] == 8'(env.regs.swaps), $sformatf(
              "SWAP %08h after %0d accepted requests", swap_value, env.regs.swaps));
    env.check(want[0] == want[4] + want[1], $sformatf(
              "confirmations %0d = records %0d + drops %0d", want[0], want[4], want[1]));
    $display("[corner] counters: %0d confirmed, %0d dropped, %0d duplicates, %0d records",
             value[0], value[1], value[2], value[4]);
    $display("[corner] counters: %0d lost, %0d commits, %0d aborted, %0d ring truncations",
             value[5], value[6], value[7], value[3]);
  endtask

  // IRQ_STATUS against the events, then enable, level and clear per source
  task check_interrupts();
    bit [31:0] status;
    bit [31:0] value;
    bit [7:0] want;
    bit [7:0] left;
    bit [31:0] counts[8];
    for (int k = 0; k < 8; k++) env.read(REG_CNT_CONFIRM + 16'(4 * k), counts[k]);
    want[IRQ_RECORD_BIT] = counts[4] != 0;
    want[IRQ_DROP_BIT] = counts[1] != 0;
    want[IRQ_OVERRUN_BIT] = counts[5] != 0;
    want[IRQ_RING_TRUNC_BIT] = counts[3] != 0;
    want[IRQ_SWAP_DONE_BIT] = swaps_done != 0;
    want[IRQ_DUPLICATE_BIT] = counts[2] != 0;
    want[IRQ_CONFIRM_BIT] = counts[0] != 0;
    want[IRQ_ABORT_BIT] = counts[7] != 0;
    env.read(REG_IRQ_STATUS, status);
    env.check(status == 32'(want), $sformatf("IRQ_STATUS %02h (expected %02h)", status, want));

    // One enable at a time
    for (int b = 0; b < 8; b++) begin
      env.write(REG_IRQ_ENABLE, 32'd1 << b);
      env.wait_cycles(2);
      env.check(env.apb_vif.irq == status[b], $sformatf(
                "irq %0b with only bit %0d enabled (status %0b)", env.apb_vif.irq, b, status[b]));
      env.read(REG_STATUS, value);
      env.check(value[STATUS_IRQ_BIT] == status[b], "STATUS.IRQ follows irq");
    end

    // Clear one source at a time with all enabled
    env.write(REG_IRQ_ENABLE, 32'hFF);
    env.write(REG_IRQ_STATUS, 32'd0);
    env.read(REG_IRQ_STATUS, value);
    env.check(value == status, "writing zero to IRQ_STATUS changes nothing");
    left = status[7:0];
    for (int b = 0; b < 8; b++) begin
      if (!left[b]) continue;
      left[b] = 0;
      env.write(REG_IRQ_STATUS, 32'd1 << b);
      env.wait_cycles(2);
      env.check(env.apb_vif.irq == (left != 0), $sformatf(
                "irq %0b after clearing bit %0d, %02h left", env.apb_vif.irq, b, left));
      env.read(REG_IRQ_STATUS, value);
      env.check(value == 32'(left), $sformatf("IRQ_STATUS %02h (expected %02h)", value, left));
    end
    env.write(REG_IRQ_ENABLE, 32'd0);
  endtask

  // Release reset with an APB read and an input sample waiting in the first cycle
  task release_with_access();
    bit [31:0] value;
    bit err;
    int read_edges = -1;
    int sample_edges = -1;
    env.in_drv.set_enabled(0);
    repeat (2) @(posedge env.rst_vif.clk);
    env.regs.reset();
    env.sb.clear();
    env.in_drv.clear_log();
    env.in_drv.set_every_cycle();
    @(negedge env.rst_vif.clk);
    env.rst_vif.rst_n = 1'b1;
    #0.1;
    env.in_drv.set_enabled(1);
    fork
      env.apb.read(REG_ID, value, err);
      for (int edges = 1; edges <= 12 && (read_edges < 0 || sample_edges < 0); edges++) begin
        @(posedge env.rst_vif.clk);
        if (edges == 1) release_cycle = env.probe.cycle;
        if (sample_edges < 0 && env.in_drv.vif.tvalid && env.in_drv.vif.tready)
          sample_edges = edges;
        if (read_edges < 0 && env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready)
          read_edges = edges;
      end
    join
    env.in_drv.set_speed(1);
    env.check(!err && value == ID_VALUE, $sformatf(
              "ID read across the reset release gives %08h, PSLVERR %0d", value, err));
    env.check(read_edges == 4, $sformatf(
              "first APB transfer completes at edge %0d after rst_n rises (expected 4)", read_edges
              ));
    env.check(sample_edges == 4, $sformatf(
              "first input sample accepted at edge %0d after rst_n rises (expected 4)", sample_edges
              ));
  endtask
endclass

// Several bursts on several channels, for every build
class plk_matrix_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "matrix");
  endfunction

  task body();
    plk_burst_item items[$];
    bit [31:0] mask = 0;
    int channels[4];
    int step = env.cfg.num_ch / 4;
    int payload_limit = 3 * env.cfg.max_pilot_spacing / 2;

    // Keep the large builds' bursts short, because their frames cost the most
    if (payload_limit > 256) payload_limit = 256;

    // Spread four bursts over the band, two of them overlapping in time
    for (int k = 0; k < 4; k++) channels[k] = k * step + 1 + (env.cfg.seed + k) % (step - 1);
    foreach (channels[k]) begin
      plk_burst_item item = seq.draw(channels[k], 1, payload_limit);
      adopt(item);
      items.push_back(item);
      mask[item.channel] = 1;
    end
    env.out_mon.set_load(700, 3, 150);
    open_marked(mask);
    void'(seq.add(items[0], 32));
    void'(seq.add(items[1], 32 + 700));
    void'(seq.add(items[2], 32 + 900));
    void'(seq.add(items[3], 32 + items[0].length_frames() + 100));
    wait_air();
    finish(-1);
    foreach (items[k]) begin
      plk_record item = record_of(items[k]);
      env.check(item != null, $sformatf(
                "record for the burst on channel %0d near frame %0d", items[k].channel,
                tsync_of(items[k])));
    end
  endtask
endclass

// Counters and interrupt sources under traffic, with an input overrun
class plk_counters_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "counters");
  endfunction

  // Check that irq rises two cycles after the first record's last word, one
  // for the context free that counts the record and one for the status bit
  task watch_record_irq();
    int latency = -1;
    bit irq_before;
    forever begin
      @(posedge env.rst_vif.clk);
      if (env.out_mon.vif.tvalid && env.out_mon.vif.tready && env.out_mon.vif.tlast) break;
    end
    irq_before = env.apb_vif.irq;
    for (int k = 1; k <= 4 && latency < 0; k++) begin
      @(posedge env.rst_vif.clk);
      if (env.apb_vif.irq) latency = k;
    end
    env.check(!irq_before && latency == 2, $sformatf(
              "irq low at the first record's last word and high %0d cycle(s) later (expected 2)",
              latency));
  endtask

  task body();
    plk_burst_item flooded;
    plk_burst_item aborted;
    plk_burst_item boundary;
    plk_burst_item quiet;
    bit [31:0] mask;
    bit [31:0] value;
    int unsigned frame;
    int idle_ch = env.cfg.num_ch - 2;

    // A long burst that takes the overrun, one that is aborted, one on a channel edge
    flooded = seq.draw(2, 1, 128);
    flooded.rate_code = 1;
    flooded.payload = 2 * flooded.spacing;
    adopt(flooded);
    aborted = seq.draw(6, 1, 128);
    aborted.rate_code = 1;
    aborted.payload = 128;
    adopt(aborted);
    boundary = seq.draw(9, 0, 64);
    boundary.offset_hz = 150000;
    adopt(boundary);
    cfg_words[10] = cfg_words[9];
    sync_words[10] = sync_words[9];
    quiet = seq.draw(12, 0, 96);
    adopt(quiet);
    mask = (32'd1 << 2) | (32'd1 << 6) | (32'd1 << 9) | (32'd1 << 10) | (32'd1 << 12);
    env.out_mon.set_load(800, 2, 100);
    open_marked(mask);
    env.write(REG_IRQ_ENABLE, 32'd1 << IRQ_RECORD_BIT);
    fork
      watch_record_irq();
    join_none
    void'(seq.add(flooded, 32));
    void'(seq.add(aborted, 48));
    void'(seq.add(boundary, 400));
    void'(seq.add(quiet, 64 + flooded.length_frames()));

    // A commit, one refused while held, a swap and refusals while it is pending
    env.configure(idle_ch, env.regs.cfg_value(1, 0, 8, 1, 64, 100), 32'hC0DE_0001);
    env.commit(32'd1 << idle_ch);
    env.commit(32'd1 << idle_ch);
    env.commit((32'd1 << idle_ch) | (32'd1 << 0));
    env.commit(32'd0);
    load_inactive(1);
    swap(frame);
    env.write(REG_SWAP, 32'd1);
    env.write(env.regs.coef_addr(3), 32'd100);
    wait_swap_fast();
    env.read_check(REG_CNT_COMMIT, value);

    // Abort the second burst once it is running
    env.wait_confirmations(2, 8000);
    env.wait_frames(200);
    env.write(REG_CH_ENABLE, mask & ~(32'd1 << aborted.channel));
    $display("[counters] channel %0d disabled", aborted.channel);

    // Flood the input inside the first burst's data
    env.wait_frames(300);
    $display("[counters] flooding the input");
    env.in_drv.flood(300);

    wait_air();
    finish(-1);
    env.check(plk_tb_log_pkg::in_lost.size() > 0, $sformatf(
              "%0d samples lost in the flood", plk_tb_log_pkg::in_lost.size()));
    foreach (env.out_mon.records[i]) begin
      plk_record item = env.out_mon.records[i];
      if (item.channel == flooded.channel)
        env.check(item.overrun(), "record of the flooded burst has the overrun flag");
      if (item.channel == aborted.channel)
        env.check(item.reason() == REASON_ABORTED, "disabled burst gives an aborted record");
      if (item.channel == quiet.channel)
        env.check(!item.overrun(), "record of a burst after the flood has no overrun flag");
    end
    env.check(model_counts[PLK_CNT_DUPLICATE] > 0, $sformatf(
              "channel-edge burst gives %0d duplicates in the model", model_counts[PLK_CNT_DUPLICATE]
              ));
  endtask
endclass

// Every context busy: one drop, no eviction, freed contexts taken again
class plk_full_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "full");
  endfunction

  // A short burst at 160 ksym/s with one segment
  function plk_burst_item short_burst(int channel);
    plk_burst_item item = seq.draw(channel, 0, 32);
    item.rate_code = 0;
    item.spacing = 32;
    item.payload = 1 + item.payload % 32;
    item.snr_db = 12;
    return item;
  endfunction

  task body();
    plk_burst_item rounds[$];
    plk_burst_item extra;
    plk_burst_item again;
    plk_burst_item late[$];
    int late_offsets[] = '{-32000, 24000, -16000, 36000, -8000, 16000, -28000};
    bit [31:0] mask = 0;
    bit [31:0] value;
    int per_round = env.cfg.num_ctx < env.cfg.num_ch ? env.cfg.num_ctx : env.cfg.num_ch;
    int rounds_needed = env.cfg.num_ctx / per_round;
    int length;
    int lead = 32;
    int extra_ch;
    int again_ch;
    bit [7:0] ids_seen[$];
    int unsigned again_tsync;
    int drops;
    int real_confirms;
    int unsigned late_due = 0;
    bit again_seen = 0;

    // Fill every context in rounds of one burst per channel
    for (int r = 0; r < rounds_needed; r++)
      for (int c = 0; c < per_round; c++) begin
        plk_burst_item item = short_burst(c);
        if (r == 0) adopt(item);
        rounds.push_back(item);
        mask[c] = 1;
      end

    // All bursts of a channel share its setting
    foreach (rounds[i]) begin
      rounds[i].share_format(rounds[i%per_round]);
      rounds[i].payload = rounds[i%per_round].payload;
    end
    extra_ch = per_round < env.cfg.num_ch ? per_round : 0;
    again_ch = per_round + 1 < env.cfg.num_ch ? per_round + 1 : 1;
    extra = short_burst(extra_ch);
    again = short_burst(again_ch);
    if (extra_ch < per_round) extra = rounds[extra_ch];
    if (again_ch < per_round) again = rounds[again_ch];
    extra = clone(extra);
    again = clone(again);
    adopt(extra);
    adopt(again);
    mask[extra_ch] = 1;
    mask[again_ch] = 1;

    // Add lone bursts after the rounds, four channels apart, so that real
    // bursts alone confirm more than every context. The rounds lose some
    // bursts whose neighbours share their t_sync, and a drop must not rest on
    // a confirmation of no burst.
    foreach (late_offsets[k]) begin
      int channel = (extra_ch + 4 * (k + 1)) % env.cfg.num_ch;
      plk_burst_item item = clone(rounds[channel%per_round]);
      item.channel   = channel;
      item.offset_hz = late_offsets[k];
      if (channel >= per_round) begin
        adopt(item);
        mask[channel] = 1;
      end
      late.push_back(item);
    end

    env.out_mon.set_load(0);
    open_marked(mask);
    length = rounds[0].length_frames() + 40;
    foreach (rounds[i]) void'(seq.add(rounds[i], lead + (i / per_round) * length + (i % per_round)));

    // The extra burst comes after every context is taken, on a spare
    // channel when there is one and after the last round otherwise
    if (extra_ch < per_round) void'(seq.add(extra, lead + rounds_needed * length + 200));
    else void'(seq.add(extra, lead + (rounds_needed - 1) * length + 400));
    foreach (late[k]) void'(seq.add(late[k], lead + rounds_needed * length + 200 + 64 * (k + 1)));
    $display("[full] %0d bursts in %0d rounds, then one more on channel %0d and %0d lone ones",
             rounds.size(), rounds_needed, extra_ch, late.size());

    // Strong preambles also give early and late confirmations of their own, so
    // count the drops as every confirmation beyond the contexts
    env.wait_confirmations(env.cfg.num_ctx, 4 * length + 4000);
    env.check(env.probe.conf_count == env.cfg.num_ctx, $sformatf(
              "%0d confirmations with the output stalled", env.probe.conf_count));
    void'(list_acquisition(seq.bursts));
    env.read(REG_ACTIVE, value);
    env.check(value == env.cfg.num_ctx, $sformatf("ACTIVE %0d with every context busy", value));
    env.wait_confirmations(env.cfg.num_ctx + 1, 2 * length);

    // Keep the output stalled until every lone burst is due
    foreach (late[k])
      if (tsync_of(late[k]) + 512 + env.cfg.acq_n + 256 > late_due)
        late_due = tsync_of(late[k]) + 512 + env.cfg.acq_n + 256;
    if (late_due > env.in_drv.frames_sent())
      env.wait_frames(int'(late_due - env.in_drv.frames_sent()));
    env.wait_frames(env.cfg.acq_n);
    drops = env.probe.conf_count - env.cfg.num_ctx;
    void'(list_acquisition(seq.bursts));
    real_confirms = confirmed_count(seq.bursts);
    env.check(real_confirms > env.cfg.num_ctx, $sformatf(
              "%0d of %0d confirmations in the stall from placed bursts",
              real_confirms,
              env.probe.conf_count
              ));
    env.read(REG_CNT_DROP, value);
    env.check(drops > 0 && value == drops, $sformatf(
              "CNT_DROP %0d after %0d confirmations", value, env.probe.conf_count));
    env.read(REG_ACTIVE, value);
    env.check(value == env.cfg.num_ctx, $sformatf("ACTIVE %0d after the drops", value));
    env.read(REG_IRQ_STATUS, value);
    env.check(value[IRQ_DROP_BIT], "IRQ_STATUS.DROP set");
    env.out_mon.collect();
    env.check(env.out_mon.records.size() == 0, "no record leaves while the output is stalled");

    // Open the output, then a later burst takes a freed context
    env.out_mon.set_load(900);
    void'(seq.add(again, 200));
    again_tsync = int'(plk_burst_tsync(again.burst_id)) / env.cfg.frame_inputs() + 11;
    $display("[full] %0d dropped, output open, next burst on channel %0d near frame %0d", drops,
             again_ch, again_tsync);
    wait_air();
    finish(-1, drops);
    env.read(REG_ACTIVE, value);
    env.check(value == 0, $sformatf("ACTIVE %0d once every record has left", value));

    // Records of the stalled contexts come first, each on its own context
    foreach (env.out_mon.records[i]) begin
      plk_record item = env.out_mon.records[i];
      if (i < env.cfg.num_ctx) begin
        env.check(!(item.context_id inside {ids_seen}), $sformatf(
                  "context %0d used once while full", item.context_id));
        ids_seen.push_back(8'(item.context_id));
      end
      if (item.channel == again_ch && item.tsync_frame + 8 > again_tsync &&
          item.tsync_frame < again_tsync + 8)
        again_seen = 1;
    end
    env.check(env.out_mon.records.size() > env.cfg.num_ctx && again_seen,
              "the burst after the drops takes a freed context");
  endtask

  // Count the confirmations that stand for a placed burst
  function int confirmed_count(plk_burst_item bursts[$]);
    bit used[] = new[plk_tb_log_pkg::conf_channel.size()];
    int count = 0;
    foreach (bursts[b]) begin
      int found = confirmation_of(bursts[b]);
      if (found >= 0 && !used[found]) count++;
      if (found >= 0) used[found] = 1;
    end
    return count;
  endfunction

  function plk_burst_item clone(plk_burst_item from);
    plk_burst_item item = new(env.cfg.num_ch, env.cfg.max_pilot_spacing, env.cfg.max_payload);
    item.channel = from.channel;
    item.rate_code = from.rate_code;
    item.rolloff = from.rolloff;
    item.pilot_len = from.pilot_len;
    item.interp = from.interp;
    item.spacing = from.spacing;
    item.payload = from.payload;
    item.sync_word = from.sync_word;
    item.offset_hz = from.offset_hz;
    item.rate_hz_s = from.rate_hz_s;
    item.snr_db = from.snr_db;
    item.payload_seed = from.payload_seed + 1;
    return item;
  endfunction
endclass

// A commit timed against the confirmation of a burst on the same channel
class plk_meet_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "meet");
  endfunction

  task body();
    plk_burst_item item;
    plk_record first[$];
    bit [31:0] value;
    longint unsigned conf_at = 0;
    longint unsigned snap_at = 0;
    int channel = 5;
    int offsets[] = '{-1, 0, 1};

    // The channel keeps its reset setting, so the commit is the first one
    item = seq.draw(channel, 0, 64);
    keep_reset_format(item);
    item.snr_db = 9;

    for (int pass = 0; pass <= offsets.size(); pass++) begin
      longint unsigned target;
      longint unsigned commit_at;
      int unsigned commit_frame;
      env.out_mon.records.delete();
      env.out_mon.set_load(1000);
      open_marked(32'd1 << channel, 0);
      item.burst_id = -1;
      void'(seq.add(item, 32));
      env.configure(channel, env.regs.cfg_value(2, 0, 8, 1, 96, 200), 32'h0BAD_F00D);

      // The first pass finds the confirmation cycle, the others aim the commit at it
      if (pass == 0) begin
        env.wait_confirmations(1, 8000);
        conf_at = env.probe.last_conf_cycle - release_cycle;
        env.wait_cycles(2);
        snap_at = env.probe.last_snap_cycle - release_cycle;
        $display("[meet] confirmation accepted %0d cycles after reset, lookup %0d cycles later",
                 conf_at, snap_at - conf_at);
        env.check(snap_at == conf_at + 1, $sformatf(
                  "snapshot lookup %0d cycles after the confirmation (expected 1)", snap_at - conf_at
                  ));
      end else begin
        target = conf_at + longint'(offsets[pass-1]);
        $display("[meet] pass %0d: commit lands %0d cycle(s) from the confirmation", pass,
                 offsets[pass-1]);
        wait_until(target - 2);
        env.commit(32'd1 << channel);
        commit_at = since_release();
        commit_frame = env.apb.last_frame;
        $display("[meet] commit written at cycle %0d for frame %0d", commit_at, commit_frame);
        env.wait_confirmations(1, 2000);
        env.check(env.probe.last_conf_cycle - release_cycle == conf_at, $sformatf(
                  "confirmation at cycle %0d as in the first pass (%0d)",
                  env.probe.last_conf_cycle - release_cycle,
                  conf_at
                  ));
        env.check(commit_at == target, $sformatf(
                  "commit written at cycle %0d, confirmation at %0d, lookup at %0d",
                  commit_at,
                  conf_at,
                  snap_at
                  ));
        env.read_check(env.regs.ch_addr(channel, REG_CH_CUR_STATE), value);
        env.check(value[7:0] == 1 && value[23:16] == 0, $sformatf(
                  "CUR_STATE %08h after the commit", value));
        env.read_check(env.regs.ch_addr(channel, REG_CH_CUR_FRAME), value);
      end
      wait_air();
      finish(-1);

      // Every record keeps the previous bank however the two meet
      if (pass == 0) first = env.out_mon.records;
      env.check(record_of(item) != null, "record of the burst seen");
      env.check(env.out_mon.records.size() == first.size(), $sformatf(
                "%0d records, %0d without the commit", env.out_mon.records.size(), first.size()));
      foreach (env.out_mon.records[i]) begin
        plk_record seen = env.out_mon.records[i];
        bit same = 0;
        env.check(seen.epoch == 0, $sformatf("record epoch %0d (expected 0)", seen.epoch));
        foreach (first[k])
        if (seen.words.size() == first[k].words.size() && seen.words[4:$] == first[k].words[4:$] &&
            seen.words[2] == first[k].words[2] && seen.words[3] == first[k].words[3] &&
            seen.words[0][63:16] == first[k].words[0][63:16] &&
            seen.words[0][7:0] == first[k].words[0][7:0])
          same = 1;
        env.check(same, $sformatf("record %s equals one without the commit", seen.describe()));
      end
    end
  endtask
endclass

// Coefficient swaps mid-burst, mid-preamble and in consecutive frames
class plk_swaps_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "swaps");
  endfunction

  task body();
    plk_burst_item running;
    plk_burst_item late;
    plk_burst_item after;
    int unsigned frames[4];
    bit [31:0] value;
    plk_burst_item bursts[3];

    running = seq.draw(3, 1, 2 * env.cfg.max_pilot_spacing);
    running.rate_code = 1;
    running.payload = 2 * running.spacing;
    adopt(running);
    late = seq.draw(9, 0, 64);
    adopt(late);
    after = seq.draw(13, 0, 64);
    adopt(after);
    bursts = '{running, late, after};
    env.out_mon.set_load(900, 2, 50);
    open_marked((32'd1 << 3) | (32'd1 << 9) | (32'd1 << 13));
    load_inactive(1);
    void'(seq.add(running, 32));
    void'(seq.add(late, 32 + running.length_frames() - 3000));

    // Swap once the first burst is in its data
    env.wait_confirmations(1, 8000);
    env.wait_frames(300);
    swap(frames[0]);
    wait_swap_fast();

    // Swap twice in consecutive frames while the second preamble is on air
    env.wait_frames(1500);
    swap(frames[1]);
    wait_swap_fast();
    swap(frames[2]);
    env.write(REG_SWAP, 32'd1);
    wait_swap_fast();
    if (plk_tb_log_pkg::swap_frames.size() >= 4)
      env.check(
          plk_tb_log_pkg::swap_frames[3] == plk_tb_log_pkg::swap_frames[2] + 1, $sformatf(
          "swaps take effect in frames %0d and %0d, stamped %0d and %0d",
          plk_tb_log_pkg::swap_frames[2],
          plk_tb_log_pkg::swap_frames[3],
          frames[1],
          frames[2]
          ));
    else env.check(0, "four swaps logged");

    // A burst after the last swap carries no flag
    env.wait_frames(200);
    swap(frames[3]);
    wait_swap_fast();
    void'(seq.add(after, 64));
    env.read(REG_SWAP, value);
    env.check(value[15:8] == 8'(swaps_done), $sformatf(
              "SWAP.COUNT %0d after %0d swaps", value[15:8], swaps_done));
    wait_air();
    finish(-1);
    foreach (bursts[k]) begin
      plk_record item = record_of(bursts[k]);
      bit want = bursts[k] != after;
      if (item == null) env.check(0, $sformatf("record on channel %0d seen", bursts[k].channel));
      else
        env.check(item.crossed() == want, $sformatf(
                  "record on channel %0d has crossed flag %0d (expected %0d)",
                  item.channel,
                  item.crossed(),
                  want
                  ));
    end
  endtask
endclass

// Disables mid-preamble, mid-segment and during readout
class plk_disable_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "disable");
  endfunction

  task body();
    plk_burst_item preamble;
    plk_burst_item preamble_again;
    plk_burst_item segment;
    plk_burst_item readout;
    bit [31:0] mask;
    int preamble_ch = 1;
    int segment_ch = 5;
    int readout_ch = 11;
    int segment_frames;

    preamble = seq.draw(preamble_ch, 0, 64);
    adopt(preamble);
    preamble_again = seq.draw(preamble_ch, 0, 64);
    preamble_again.rate_code = preamble.rate_code;
    preamble_again.share_format(preamble);
    preamble_again.spacing = preamble.spacing;
    preamble_again.payload = preamble.payload;
    segment = seq.draw(segment_ch, 1, 3 * 64);
    segment.rate_code = 1;
    segment.spacing = 64;
    segment.payload = 3 * 64;
    adopt(segment);
    readout = seq.draw(readout_ch, 0, 3 * env.cfg.max_pilot_spacing);
    readout.spacing = env.cfg.max_pilot_spacing;
    readout.payload = 2 * env.cfg.max_pilot_spacing;
    adopt(readout);
    mask = (32'd1 << preamble_ch) | (32'd1 << segment_ch) | (32'd1 << readout_ch);
    env.out_mon.set_load(900, 2, 50);
    env.probe.channel_watch = segment_ch;
    open_marked(mask);
    void'(seq.add(preamble, 32));
    void'(seq.add(segment, 40));
    void'(seq.add(readout, 40 + 1800));

    // Disable the first channel halfway through its preamble, then enable it again
    env.wait_frames(32 + 2560);
    mask[preamble_ch] = 0;
    env.write(REG_CH_ENABLE, mask);
    $display("[disable] channel %0d disabled mid-preamble at frame %0d", preamble_ch,
             env.apb.last_frame);
    env.wait_frames(2560 + 2 * env.cfg.acq_n);
    mask[preamble_ch] = 1;
    env.write(REG_CH_ENABLE, mask);
    void'(seq.add(preamble_again, 100));

    // Disable the second channel halfway through its second segment
    segment_frames = segment.spacing * (4 << segment.rate_code);
    env.wait_channel_updates(2, 8000);
    env.probe.channel_watch = readout_ch;
    env.wait_frames(segment_frames / 2);
    mask[segment_ch] = 0;
    env.write(REG_CH_ENABLE, mask);
    $display("[disable] channel %0d disabled mid-segment at frame %0d", segment_ch,
             env.apb.last_frame);

    // Disable the third channel as its first segment is read out, once its
    // START has moved the probe off the second channel's context
    while (env.probe.channel_updates >= 2 && env.in_drv.frames_sent() < 20000) env.wait_frames(1);
    env.wait_channel_updates(2, 8000);
    mask[readout_ch] = 0;
    env.write(REG_CH_ENABLE, mask);
    $display("[disable] channel %0d disabled during readout at frame %0d", readout_ch,
             env.apb.last_frame);

    wait_air();
    finish(-1);
    env.check(record_of(preamble) == null, "no record of the burst disabled in its preamble");
    check_reason(preamble_again, 0);
    check_reason(segment, REASON_ABORTED);
    check_reason(readout, REASON_ABORTED);
  endtask

  task check_reason(plk_burst_item burst, int reason);
    plk_record item = record_of(burst);
    if (item == null) env.check(0, $sformatf("record on channel %0d seen", burst.channel));
    else
      env.check(item.reason() == reason, $sformatf(
                "record on channel %0d has status %02h (expected reason %0d)",
                item.channel,
                item.status,
                reason
                ));
  endtask
endclass

// Resets at random points under traffic with random commits, swaps and disables
class plk_reset_random_test extends plk_corner_test;
  int rounds;
  bit actions_stop;
  bit actions_busy;
  int action_round;

  function new(plk_env env);
    super.new(env, "reset_random");
    rounds = 3;
  endfunction

  // Wait a number of frames, or less if the actions are stopped
  task pause_frames(int count);
    int unsigned target = env.in_drv.frames_sent() + count;
    while (!actions_stop && env.in_drv.frames_sent() < target) #(3.0 * 64);
  endtask

  // Draw commits, swaps and disables until stopped
  task random_actions(bit [31:0] mask, int round);
    bit [31:0] enabled = mask;
    bit [31:0] value;
    int unsigned frame;
    while (1) begin
      pause_frames($urandom_range(150, 900));
      if (actions_stop || action_round != round) break;

      // Start every transfer on a clock edge, as the other threads do
      @(posedge env.rst_vif.clk);
      if (actions_stop || action_round != round) break;
      actions_busy = 1;
      case ($urandom_range(0, 3))
        0: begin
          int channel = $urandom_range(0, env.cfg.num_ch - 1);
          plk_burst_item item = seq.draw(channel);
          env.read(REG_COMMIT_READY, value);
          if (value[channel]) begin
            env.configure(channel, item.cfg_word(), item.sync_word);
            env.commit(32'd1 << channel);
            $display("[reset] commit on channel %0d", channel);
          end
        end
        1: begin
          env.read(REG_STATUS, value);
          if (!env.regs.swap_pending(value)) begin
            env.regs.swap_requested = 0;
            swap(frame);
          end
        end
        2: begin
          int channel;
          do channel = $urandom_range(0, env.cfg.num_ch - 1); while (!mask[channel]);
          enabled[channel] = !enabled[channel];
          env.write(REG_CH_ENABLE, enabled);
          $display("[reset] channel enables %08h", enabled);
        end
        default: env.read(REG_FRAME, value);
      endcase
      actions_busy = 0;
    end
  endtask

  // Bring the block up on a new scene with bursts on a few channels
  task start_round(int round, output plk_burst_item items[$], output bit [31:0] mask);
    items.delete();
    mask = 0;
    for (int k = 0; k < 3; k++) begin
      plk_burst_item item = seq.draw(-1, 1, 160);
      if (mask[item.channel]) continue;
      adopt(item);
      items.push_back(item);
      mask[item.channel] = 1;
    end
    seq.bursts.delete();
    seq.scene_seed = env.cfg.seed * 16 + round;
    seq.sigma = 200.0;
    seq.open_scene();
    env.bring_up(mask, cfg_words, sync_words, 1);
    swaps_done = 1;
    load_inactive(1);
    foreach (items[i]) void'(seq.add(items[i], 32 + 600 * i));
  endtask

  task body();
    env.reset();
    for (int round = 0; round <= rounds; round++) begin
      plk_burst_item items[$];
      bit [31:0] mask;
      int span;
      int hold;
      env.out_mon.set_load(700, 3, 100);
      env.out_mon.records.delete();
      start_round(round, items, mask);
      actions_stop = 0;
      actions_busy = 0;
      action_round = round;
      fork
        random_actions(mask, round);
      join_none

      // The last round runs to the end and is scored in full
      if (round == rounds) begin
        wait_air();
        actions_stop = 1;
        while (actions_busy) env.wait_cycles(1);
        finish(-1, 0);
        break;
      end

      // Reset at a random point of the round's traffic, records so far against the model
      span = items[0].length_frames() + 600 * (items.size() - 1) + env.cfg.acq_n;
      env.wait_frames($urandom_range(100, span));
      actions_stop = 1;
      while (actions_busy) env.wait_cycles(1);
      env.out_mon.collect();
      $display("[reset] round %0d: reset at frame %0d with %0d records seen", round,
               env.in_drv.frames_sent(), env.out_mon.records.size());
      score_seen(-1, -1);
      hold = $urandom_range(1, 20);
      #1;
      env.rst_vif.rst_n = 1'b0;
      repeat (hold) @(posedge env.rst_vif.clk);
      env.out_mon.collect();
      release_with_access();
    end
  endtask
endclass

// More running contexts than chain tokens per frame, so that the latest
// contexts lose their next frame from the sample ring
class plk_ring_trunc_test extends plk_corner_test;
  function new(plk_env env);
    super.new(env, "ring_trunc");
  endfunction

  task body();
    plk_burst_item items[$];
    bit [31:0] mask = 0;
    bit [31:0] value;
    int slots = env.cfg.num_ctx / env.cfg.num_ch + 1;
    int slot_frames = 5600;
    int stagger = 150;
    int period = 25;
    int limit_frames;
    int truncs = 0;

    // One more burst per channel than the contexts can hold, each in its own
    // 64 kHz part of the band and sharing the channel's format. Neighbours
    // start 150 frames apart, away from the 64-frame and half-chirp relations
    // that pair two bursts as images.
    for (int k = 0; k < slots; k++)
      for (int c = 0; c < env.cfg.num_ch; c++) begin
        plk_burst_item item = seq.draw(c, 3, env.cfg.max_payload);
        if (k > 0) item.share_format(items[c]);
        item.rate_code = 3;
        item.spacing = env.cfg.max_pilot_spacing;
        item.payload = env.cfg.max_payload;
        item.snr_db = 12;
        item.offset_hz = 64000 * (2 * k - slots + 1) / 2;
        if (k == 0) adopt(item);
        items.push_back(item);
        mask[c] = 1;
      end
    env.out_mon.set_load(1000);
    open_marked(mask);

    // Frames at one per 8 x 25 = 200 cycles, just above the filter bank's own
    // pace, give 50 chain tokens per frame for up to 64 running contexts
    $display("[ring] %0d bursts, input at one sample every %0d cycles", items.size(), period);
    env.in_drv.set_period(period);
    foreach (items[i])
      void'(seq.add(items[i], 32 + (i / env.cfg.num_ch) * slot_frames + (i % env.cfg.num_ch) * stagger));

    // Wait for the first ring truncations, then abort everything still running
    limit_frames = slots * slot_frames + 16000;
    while (truncs == 0 && env.in_drv.frames_sent() < limit_frames) begin
      env.wait_frames(500);
      env.read(REG_CNT_RING_TRUNC, value);
      truncs = int'(value);
      if (env.in_drv.frames_sent() % 4000 < 500) begin
        env.read(REG_ACTIVE, value);
        $display("[ring] frame %0d: %0d contexts active, backlog peak %0d frames",
                 env.in_drv.frames_sent(), value, env.probe.peak_backlog);
      end
    end
    env.read(REG_ACTIVE, value);
    $display("[ring] %0d ring truncations at frame %0d, %0d contexts active, backlog peak %0d frames",
             truncs, env.in_drv.frames_sent(), value, env.probe.peak_backlog);
    env.wait_frames(600);
    env.in_drv.set_speed(1);
    env.write(REG_CH_ENABLE, 32'd0);
    $display("[ring] channels disabled at frame %0d", env.apb.last_frame);

    finish(-1, int'(env.probe.conf_count - env.probe.start_count));
    truncs = 0;
    foreach (env.out_mon.records[i]) if (esb.ring_cut(env.out_mon.records[i])) truncs++;
    env.check(truncs > 0, $sformatf("%0d records truncated by a ring overrun", truncs));
    env.check(env.probe.peak_backlog > env.cfg.ring_depth() - 64, $sformatf(
              "ring backlog peak %0d frames against a ring of %0d", env.probe.peak_backlog,
              env.cfg.ring_depth()));
  endtask
endclass
