// Burst and configuration sequences

class plk_burst_item;
  rand int channel;
  int rate_code;
  rand int rolloff;
  rand int pilot_len;
  rand int interp;
  rand int spacing;
  int payload;
  rand bit [31:0] sync_word;
  rand int offset_hz;
  rand int rate_hz_s;
  rand int snr_db;
  int num_ch;
  int max_spacing;
  int max_payload;
  int segment_limit;
  longint unsigned payload_seed;
  int burst_id;
  real start;

  constraint c_format {
    channel inside {[0 : num_ch - 1]};
    rolloff inside {0, 1};
    pilot_len inside {8, 16};
    interp inside {0, 1};
    spacing inside {[32 : max_spacing]};
  }

  // Keep bursts inside their own channel and strong enough to be found
  constraint c_channel {
    offset_hz inside {[-48000 : 48000]};
    rate_hz_s inside {[-1000 : 1000]};
    snr_db inside {[6 : 12]};
  }

  function new(int num_ch, int max_spacing, int max_payload);
    this.num_ch = num_ch;
    this.max_spacing = max_spacing;
    this.max_payload = max_payload;
    segment_limit = 2;
    burst_id = -1;
  endfunction

  // Draw the symbol rate and the payload here, because Verilator's solver
  // fails on products of random variables and on dist
  function void post_randomize();
    int limit = segment_limit * spacing;
    if (limit > max_payload) limit = max_payload;
    rate_code = $urandom_range(0, 9) < 6 ? 0 : $urandom_range(1, 3);
    payload = $urandom_range(1, limit);
    payload_seed = {$urandom, $urandom};
  endfunction

  // Take the roll-off, pilot length, interpolation and sync word of another burst
  function void share_format(plk_burst_item from);
    rolloff = from.rolloff;
    pilot_len = from.pilot_len;
    interp = from.interp;
    sync_word = from.sync_word;
  endfunction

  function bit [31:0] cfg_word();
    bit [31:0] value = 0;
    value[1:0] = 2'(rate_code);
    value[2] = 1'(rolloff);
    value[3] = (pilot_len == 16);
    value[4] = 1'(interp);
    value[17:8] = 10'(spacing);
    value[31:20] = 12'(payload);
    return value;
  endfunction

  // Symbols in the burst after the preamble
  function int symbols();
    int segments = (payload + spacing - 1) / spacing;
    return 32 + pilot_len * (1 + segments) + payload;
  endfunction

  // Channel samples from the preamble start to the last symbol
  function int length_frames();
    return 10 * 512 + symbols() * (4 << rate_code) + 64;
  endfunction

  // Place the burst in the scene, starting at an input sample index
  function bit place(real start_sample, real sigma);
    real amplitude = plk_snr_amplitude(real'(snr_db), sigma);
    start = start_sample;
    burst_id =
        plk_scene_burst(channel, real'(offset_hz), real'(rate_hz_s), start_sample, amplitude);
    if (burst_id < 0) return 0;
    if (plk_burst_format(burst_id, rate_code, rolloff, pilot_len, spacing, payload, sync_word) < 0)
      return 0;
    return plk_burst_payload_seed(burst_id, payload_seed) >= 0;
  endfunction

  function string describe();
    return $sformatf(
        "ch %0d rate %0d rolloff %0d PL %0d PS %0d payload %0d offset %0d Hz rate %0d Hz/s snr %0d dB",
        channel,
        rate_code,
        rolloff,
        pilot_len,
        spacing,
        payload,
        offset_hz,
        rate_hz_s,
        snr_db
    );
  endfunction
endclass

// Randomized traffic on a set of channels
class plk_traffic_seq;
  plk_env env;
  plk_burst_item bursts[$];
  real sigma;
  longint unsigned scene_seed;

  function new(plk_env env);
    this.env = env;
    sigma = 64.0;
    scene_seed = 1;
  endfunction

  // Start a noise-only scene and route it to the input
  function void open_scene();
    void'(plk_model_config(
        env.cfg.num_ch,
        env.cfg.num_ctx,
        env.cfg.acq_n,
        env.cfg.max_pilot_spacing,
        env.cfg.max_payload
    ));
    plk_scene_clear(scene_seed);
    plk_scene_noise(sigma);
    env.in_drv.restart();
    env.in_drv.set_source(SRC_SCENE);
    env.in_drv.set_enabled(1);
  endfunction

  // Draw one burst with the given channel and format limits
  function plk_burst_item draw(int channel = -1, int max_rate_code = 1, int max_payload = 256);
    plk_burst_item item = new(env.cfg.num_ch, env.cfg.max_pilot_spacing, env.cfg.max_payload);
    if (!item.randomize()) $display("[seq] burst randomization failed");
    if (channel >= 0) item.channel = channel;
    if (item.rate_code > max_rate_code) item.rate_code = max_rate_code;
    if (item.payload > max_payload) item.payload = max_payload;
    return item;
  endfunction

  // Scene sample index after the last burst has ended
  function longint unsigned air_end();
    longint unsigned last = env.in_drv.offered();
    foreach (bursts[i]) begin
      longint unsigned stop = longint'(bursts[i].start) + longint'(bursts[i].length_frames()) * env.cfg.frame_inputs();
      if (stop > last) last = stop;
    end
    return last;
  endfunction

  // Place a burst a number of frames after the newest offered sample
  function bit add(plk_burst_item item, int lead_frames);
    real start = real'(env.in_drv.offered() + longint'(lead_frames) * env.cfg.frame_inputs());
    bit  ok = item.place(start, sigma);
    env.check(ok, $sformatf("model accepts burst %s", item.describe()));
    bursts.push_back(item);
    $display("[seq] burst %0d at input sample %0d: %s", item.burst_id, longint'(start),
             item.describe());
    return ok;
  endfunction
endclass
