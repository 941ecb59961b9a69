// Testbench settings

class plk_tb_cfg;
  int num_ch;
  int num_ctx;
  int acq_n;
  int max_pilot_spacing;
  int max_payload;

  string test_name;
  int unsigned seed;
  longint unsigned cycle_limit;
  int verbose;

  // Output load in permille of cycles with m_axis_tready high
  int ready_permille;

  function new(int num_ch, int num_ctx, int acq_n, int max_pilot_spacing, int max_payload);
    this.num_ch = num_ch;
    this.num_ctx = num_ctx;
    this.acq_n = acq_n;
    this.max_pilot_spacing = max_pilot_spacing;
    this.max_payload = max_payload;
    test_name = "regs";
    seed = 1;
    cycle_limit = 64'd4_000_000;
    verbose = 0;
    ready_permille = 1000;
  endfunction

  // Read run options
  function void read_plusargs();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("verbose=%d", verbose));
    void'($value$plusargs("ready=%d", ready_permille));
  endfunction

  function int frame_inputs();
    return num_ch / 2;
  endfunction

  function int ring_depth();
    return (4 * acq_n > 2048) ? 4 * acq_n : 2048;
  endfunction

  function int hold_frames();
    return 11 * 512 + 2 * acq_n;
  endfunction
endclass
