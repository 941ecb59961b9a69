// Testbench environment

class plk_env;
  plk_tb_cfg cfg;
  virtual plk_rst_if rst_vif;
  virtual plk_apb_if apb_vif;
  virtual plk_probe_if probe;
  plk_apb_driver apb;
  plk_reg_model regs;
  plk_in_driver in_drv;
  plk_out_monitor out_mon;
  plk_scoreboard sb;

  int passed;
  int failed;

  function new(plk_tb_cfg cfg, virtual plk_rst_if rst_vif, virtual plk_in_if in_vif,
               virtual plk_out_if out_vif, virtual plk_apb_if apb_vif, virtual plk_probe_if probe);
    this.cfg = cfg;
    this.rst_vif = rst_vif;
    this.apb_vif = apb_vif;
    this.probe = probe;
    apb = new(apb_vif);
    regs = new(cfg);
    in_drv = new(in_vif, cfg);
    out_mon = new(out_vif, cfg);
    sb = new(cfg);
    passed = 0;
    failed = 0;
  endfunction

  // Count one check and print it when it fails
  function void check(bit ok, string what);
    if (ok) begin
      passed++;
      if (cfg.verbose > 0) $display("  ok    %s", what);
    end else begin
      failed++;
      $display("  FAIL  %s", what);
    end
  endfunction

  function void summary();
    $display("%0d passed, %0d failed", passed, failed);
  endfunction

  // Start the drivers and the monitor
  task start();
    $urandom(cfg.seed);
    apb.init();
    in_drv.init();
    out_mon.init();
    out_mon.run();
  endtask

  // Hold rst_n low, then release it away from the clock edge
  task reset(int cycles = 8);
    rst_vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge rst_vif.clk);
    regs.reset();
    sb.clear();
    in_drv.clear_log();
    rst_vif.rst_n <= 1'b1;
    @(posedge rst_vif.clk);
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge rst_vif.clk);
  endtask

  // Wait until the input has given count more frames
  task wait_frames(int count);
    in_drv.wait_frames(count);
  endtask

  // Wait for a count of accepted confirmations, bounded in frames
  task wait_confirmations(int unsigned count, int limit_frames);
    int unsigned start = in_drv.frames_sent();
    while (probe.conf_count < count && in_drv.frames_sent() - start < limit_frames)
      #(3.0 * 8 + 1.0);
    @(posedge rst_vif.clk);
  endtask

  // Wait for a count of pilot updates to one context, bounded in frames
  task wait_updates(int context_id, int unsigned count, int limit_frames);
    int unsigned start = in_drv.frames_sent();
    probe.watched_id = context_id;
    while (probe.watched_updates < count && in_drv.frames_sent() - start < limit_frames)
      #(3.0 * 8 + 1.0);
    @(posedge rst_vif.clk);
  endtask

  // Wait for a count of pilot updates to the context of the watched channel's
  // latest burst (set probe.channel_watch before the burst starts)
  task wait_channel_updates(int unsigned count, int limit_frames);
    int unsigned start = in_drv.frames_sent();
    while (probe.channel_updates < count && in_drv.frames_sent() - start < limit_frames)
      #(3.0 * 8 + 1.0);
    @(posedge rst_vif.clk);
  endtask

  // Write through the register model and check PSLVERR against it
  task write(bit [15:0] addr, bit [31:0] data, string what = "");
    bit err;
    bit want;
    want = regs.write_refused(addr, data);
    apb.write(addr, data, err);
    check(err == want, $sformatf(
          "write %s %04h <= %08h gives PSLVERR %0d (expected %0d)",
          what == "" ? regs.name_of(
              addr
          ) : what,
          addr,
          data,
          err,
          want
          ));
    if (!err) regs.written(addr, data, apb.last_frame, sb);
  endtask

  // Read and compare with the mirror where the mirror is exact
  task read_check(bit [15:0] addr, output bit [31:0] data);
    bit err;
    bit [31:0] want;
    bit [31:0] mask;
    apb.read(addr, data, err);
    check(err == regs.read_refused(addr), $sformatf(
          "read %s %04h gives PSLVERR %0d", regs.name_of(addr), addr, err));
    regs.age(apb.last_frame - 1);
    regs.predict(addr, want, mask);
    if (mask != 0 && !err)
      check((data & mask) == (want & mask), $sformatf(
            "read %s %04h = %08h (expected %08h under mask %08h)",
            regs.name_of(
                addr
            ),
            addr,
            data,
            want,
            mask
            ));
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    bit err;
    apb.read(addr, data, err);
    check(!err, $sformatf("read %s %04h without PSLVERR", regs.name_of(addr), addr));
  endtask

  // Load a prototype into the inactive bank and swap it in
  task load_coefficients(int variant);
    int taps = plk_coef_design(variant);
    bit [31:0] value;
    check(taps == 12 * cfg.num_ch, $sformatf("model prototype has %0d taps", taps));
    for (int i = 0; i < taps; i++) write(regs.coef_addr(i), 32'(plk_coef(i)));
    write(REG_SWAP, 32'd1);
    wait_swap_done();
  endtask

  task wait_swap_done();
    bit [31:0] value;
    int polls = 0;
    do begin
      wait_cycles(64);
      read(REG_STATUS, value);
      polls++;
    end while (regs.swap_pending(
        value
    ) && polls < 200);
    check(!regs.swap_pending(value), "coefficient swap completes");
    regs.swap_requested = regs.swap_pending(value);
  endtask

  // Commit settings on a set of channels
  task configure(int channel, bit [31:0] cfg_word, bit [31:0] sync_word);
    write(regs.ch_addr(channel, REG_CH_SHADOW_CFG), cfg_word);
    write(regs.ch_addr(channel, REG_CH_SHADOW_SYNC), sync_word);
  endtask

  task commit(bit [31:0] mask);
    write(REG_COMMIT, mask);
  endtask

  // Wait until every channel in mask can take a commit
  task wait_commit_ready(bit [31:0] mask, int limit_frames = 20000);
    bit [31:0] value;
    int unsigned start = in_drv.frames_sent();
    do begin
      wait_frames(1);
      read(REG_COMMIT_READY, value);
    end while ((value & mask) != mask && in_drv.frames_sent() - start < limit_frames);
    check((value & mask) == mask, $sformatf("channels %08h ready for a commit", mask));
  endtask

  // Bring the block from reset to acquiring on the given channels
  task bring_up(bit [31:0] ch_mask, bit [31:0] cfg_word[], bit [31:0] sync_word[],
                bit do_commit = 1);
    $display("[env] loading coefficients");
    load_coefficients(0);
    if (do_commit) begin
      $display("[env] committing channel settings");
      for (int c = 0; c < cfg.num_ch; c++) if (ch_mask[c]) configure(c, cfg_word[c], sync_word[c]);
      commit(ch_mask);
    end
    write(REG_ACQ_PRE_THRESH, regs.default_pre_thresh());
    write(REG_ACQ_DET_THRESH, regs.default_det_thresh());
    write(REG_ACQ_CONF_THRESH, regs.default_conf_thresh());
    write(REG_CTRL, regs.ctrl_value(1'b1, 1'b0, 4'd10));
    write(REG_CH_ENABLE, ch_mask);
  endtask

  // Wait for the output to go quiet, then check records against the model
  task drain_and_score(int expect_records, int quiet_frames = 400);
    int seen = -1;
    bit [31:0] drops;
    int spacing[];
    while (seen != out_mon.records.size()) begin
      seen = out_mon.records.size();
      wait_frames(quiet_frames);
      out_mon.collect();
    end
    read(REG_CNT_DROP, drops);
    in_drv.set_enabled(0);
    check(out_mon.framing_faults == 0, $sformatf(
          "%0d framing faults on m_axis", out_mon.framing_faults));
    if (expect_records >= 0)
      check(out_mon.records.size() == expect_records, $sformatf(
            "%0d records seen (expected %0d)", out_mon.records.size(), expect_records));
    if (!sb.run_model(plk_tb_log_pkg::in_data, plk_tb_log_pkg::in_time)) begin
      foreach (sb.faults[i]) check(0, sb.faults[i]);
      return;
    end
    spacing = new[cfg.num_ch];
    foreach (spacing[c]) spacing[c] = regs.spacing_of(c);
    void'(sb.compare(out_mon.records, drops, spacing));
    foreach (sb.faults[i]) check(0, sb.faults[i]);
    check(sb.faults.size() == 0 && sb.matched > 0 || expect_records == 0, $sformatf(
          "%0d records match the model", sb.matched));
  endtask
endclass
