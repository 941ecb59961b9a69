// Ingest cases at the top level

// An input flood with more than 16 frame ends pending as zeros, with a t_sync
// frame late in the flood and another while its zeros drain
class plk_flood_test extends plk_corner_test;
  localparam int FloodCycles = 400;
  localparam int FloodLead = 300;
  localparam int DrainLag = 25;

  function new(plk_env env);
    super.new(env, "flood");
  endfunction

  // Last input sample of a frame, counted from reset
  function longint unsigned frame_end_sample(int unsigned frame);
    return longint'(frame + 1) * env.cfg.frame_inputs() - 1;
  endfunction

  // Lost samples that arrived up to a frame's last sample
  function int lost_up_to(int unsigned frame);
    int count = 0;
    foreach (plk_tb_log_pkg::in_lost[i])
      if (longint'(plk_tb_log_pkg::in_lost[i]) <= frame_end_sample(frame)) count++;
    return count;
  endfunction

  function plk_burst_item flood_burst(int channel);
    plk_burst_item item = seq.draw(channel, 1, 128);
    item.rate_code = 1;
    item.payload = 128;
    item.snr_db = 12;
    return item;
  endfunction

  task body();
    plk_burst_item flooded;
    plk_burst_item drained;
    plk_burst_item bursts[2];
    longint unsigned flood_start;
    int pending_limit = 16 * env.cfg.frame_inputs();

    // Two bursts on separate channels, t_sync frames DrainLag frames apart
    flooded  = flood_burst(3);
    drained = flood_burst(9);
    adopt(flooded);
    adopt(drained);
    open_marked((32'd1 << flooded.channel) | (32'd1 << drained.channel));
    void'(seq.add(flooded, 32));
    void'(seq.add(drained, 32 + DrainLag));
    bursts[0] = flooded;
    bursts[1] = drained;

    // Start the flood so that the first t_sync frame ends FloodLead samples into it
    flood_start = frame_end_sample(tsync_of(flooded)) - FloodLead;
    $display("[flood] t_sync frames %0d and %0d, flooding from input sample %0d for %0d cycles",
             tsync_of(flooded), tsync_of(drained), flood_start, FloodCycles);
    while (env.in_drv.sent() + 16 < flood_start) #(3.0 * 32);
    while (env.in_drv.sent() < flood_start) @(posedge env.rst_vif.clk);
    env.in_drv.flood(FloodCycles);

    wait_air();
    finish(-1);

    // Each record's t_sync frame must lie past the first 16 pending frame ends
    env.check(plk_tb_log_pkg::in_lost.size() > pending_limit, $sformatf(
              "%0d samples lost, more than 16 frame ends (%0d samples)",
              plk_tb_log_pkg::in_lost.size(), pending_limit));
    foreach (bursts[b]) begin
      plk_record record = record_of(bursts[b]);
      env.check(record != null, $sformatf("record of the burst on channel %0d", bursts[b].channel));
      if (record == null) continue;
      $display("[flood] channel %0d: t_sync frame %0d, %0d samples lost up to its end, timestamp %0d, arrival of its last sample %0d",
               record.channel, record.tsync_frame, lost_up_to(record.tsync_frame), record.timestamp,
               plk_tb_log_pkg::in_time[frame_end_sample(record.tsync_frame)]);
      env.check(lost_up_to(record.tsync_frame) > pending_limit, $sformatf(
                "t_sync frame %0d of channel %0d ends after more than %0d lost samples",
                record.tsync_frame, record.channel, pending_limit));
      env.check(record.overrun(), $sformatf("record of channel %0d has the overrun flag",
                                             record.channel));
    end
  endtask
endclass
