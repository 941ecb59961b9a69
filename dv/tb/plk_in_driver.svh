// Input stream driver

typedef enum int {
  SRC_ZERO  = 0,
  SRC_NOISE = 1,
  SRC_SCENE = 2
} plk_source_e;

// The per-cycle work sits in plk_in_if, so that long runs stay fast.
class plk_in_driver;
  virtual plk_in_if vif;
  plk_tb_cfg cfg;

  function new(virtual plk_in_if vif, plk_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
  endfunction

  // Pace samples at the nominal NUM_CH x 320 ksps on a 1e9/3 Hz clock
  task init();
    vif.rate_num = longint'(cfg.num_ch) * 960;
    vif.rate_den = 1_000_000;
    vif.enabled  = 0;
    vif.source   = SRC_ZERO;
  endtask

  function void set_source(plk_source_e source);
    vif.source = int'(source);
  endfunction

  function void set_enabled(bit enabled);
    vif.enabled = enabled;
  endfunction

  function void set_speed(int factor);
    vif.rate_num = longint'(cfg.num_ch) * 960 * factor;
  endfunction

  // Offer one sample every so many cycles
  function void set_period(int cycles);
    vif.rate_num = vif.rate_den / cycles;
  endfunction

  function void set_every_cycle();
    vif.rate_num = vif.rate_den;
  endfunction

  function void set_gaps(int permille);
    vif.gap_permille = permille;
  endfunction

  // Start pacing and scene numbering afresh for a repeated run
  function void restart();
    vif.phase   = 0;
    vif.offered = 0;
  endfunction

  function void clear_log();
    plk_tb_log_pkg::in_data.delete();
    plk_tb_log_pkg::in_time.delete();
    vif.sent_count = 0;
  endfunction

  function longint unsigned offered();
    return vif.offered;
  endfunction

  function int unsigned sent();
    return plk_tb_log_pkg::in_data.size();
  endfunction

  function int unsigned frames_sent();
    return vif.sent_count / cfg.frame_inputs();
  endfunction

  // Wait until count more frames of input have been accepted
  task wait_frames(int count);
    int unsigned target = vif.sent_count + count * cfg.frame_inputs();
    while (vif.sent_count < target) #(3.0 * 32 + 1.0);
    @(posedge vif.clk);
  endtask

  // Offer one sample per cycle for a while to overrun the input FIFO
  task flood(int cycles);
    longint saved = vif.rate_num;
    vif.rate_num = vif.rate_den;
    repeat (cycles) @(posedge vif.clk);
    vif.rate_num = saved;
  endtask
endclass
