// Top-level tests

virtual class plk_test;
  plk_env env;
  string  name;

  function new(plk_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  pure virtual task body();

  task run();
    $display("[test] %s, seed %0d, %0d channels, %0d contexts, ACQ_N %0d, PS up to %0d", name,
             env.cfg.seed, env.cfg.num_ch, env.cfg.num_ctx, env.cfg.acq_n,
             env.cfg.max_pilot_spacing);
    env.start();
    body();
    env.summary();
  endtask
endclass

// Registers at the top level
class plk_regs_test extends plk_test;
  function new(plk_env env);
    super.new(env, "regs");
  endfunction

  // Read every register against its reset value
  task check_reset_values();
    bit [31:0] value;
    bit [15:0] globals[] = '{
        REG_ID,
        REG_BUILD,
        REG_CTRL,
        REG_STATUS,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_FRAME,
        REG_SWAP,
        REG_CH_ENABLE,
        REG_COMMIT,
        REG_COMMIT_READY,
        REG_ACTIVE,
        REG_ACQ_PRE_THRESH,
        REG_ACQ_DET_THRESH,
        REG_ACQ_CONF_THRESH,
        REG_CNT_CONFIRM,
        REG_CNT_DROP,
        REG_CNT_DUPLICATE,
        REG_CNT_RING_TRUNC,
        REG_CNT_RECORD,
        REG_CNT_OVERRUN,
        REG_CNT_COMMIT,
        REG_CNT_ABORT
    };
    $display("[regs] reset values");
    foreach (globals[i]) env.read_check(globals[i], value);
    env.read_check(REG_FRAME, value);
    env.check(value == 32'hFFFF_FFFF, $sformatf("FRAME reads %08h before the first frame", value));
    foreach (globals[i]) begin
      if (globals[i] == REG_ID || globals[i] == REG_BUILD || globals[i] == REG_CTRL ||
          globals[i] == REG_COMMIT_READY || globals[i] == REG_FRAME ||
          (globals[i] >= REG_ACQ_PRE_THRESH && globals[i] <= REG_ACQ_CONF_THRESH))
        continue;
      env.read(globals[i], value);
      env.check(value == 0, $sformatf(
                "%s resets to zero (%08h)", env.regs.name_of(globals[i]), value));
    end
    for (int c = 0; c < env.cfg.num_ch; c++)
      for (int k = 0; k < 8; k++) env.read_check(env.regs.ch_addr(c, 16'(4 * k)), value);
    env.read_check(env.regs.coef_addr(0), value);
    env.read_check(env.regs.coef_addr(12 * env.cfg.num_ch - 1), value);
  endtask

  // Accesses that must be refused
  task check_refusals();
    bit [31:0] value;
    bit err;
    bit [15:0] last_coef = env.regs.coef_addr(12 * env.cfg.num_ch - 1);
    bit [15:0] unmapped[] = '{
        16'h003C,
        16'h0060,
        16'h03FC,
        env.regs.ch_addr(env.cfg.num_ch, 0),
        last_coef + 16'd4,
        16'h0FFC,
        16'hFFFC
    };
    $display("[regs] refused accesses");

    // Unmapped and misaligned
    foreach (unmapped[i]) begin
      if (env.regs.is_mapped(unmapped[i])) continue;
      env.read_check(unmapped[i], value);
      env.write(unmapped[i], 32'h5A5A_5A5A);
    end
    env.read_check(REG_CTRL + 16'd1, value);
    env.write(REG_IRQ_ENABLE + 16'd2, 32'hFF);

    // Partial strobes
    env.apb.access(1'b1, REG_IRQ_ENABLE, 32'h0000_00FF, 4'b0001, value, err);
    env.check(err, "write with pstrb 0001 refused");
    env.apb.access(1'b1, REG_ACQ_PRE_THRESH, 32'h0000_1234, 4'b0011, value, err);
    env.check(err, "write with pstrb 0011 refused");

    // Read-only registers
    env.write(REG_ID, 32'h0);
    env.write(REG_FRAME, 32'h0);
    env.write(REG_COMMIT_READY, 32'h0);
    env.write(REG_CNT_COMMIT, 32'h1);
    env.write(env.regs.ch_addr(1, REG_CH_CUR_CFG), 32'h1000_8000);
    env.write(env.regs.ch_addr(0, REG_CH_PREV_SYNC), 32'h0);

    // Out-of-range values
    env.write(REG_CTRL, env.regs.ctrl_value(1'b0, 1'b0, 4'd3));
    env.write(REG_CTRL, env.regs.ctrl_value(1'b0, 1'b0, 4'd4));
    env.write(REG_CTRL, env.regs.ctrl_value(1'b0, 1'b0, 4'd10));
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(0, 1, 16, 0, 31, 100));
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(
              0, 1, 16, 0, env.cfg.max_pilot_spacing + 1, 100));
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(0, 1, 16, 0, 64, 0));
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(
              0, 1, 16, 0, 64, env.cfg.max_payload + 1));
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(0, 1, 16, 0, 64, 100
              ) | 32'h20);
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(0, 1, 16, 0, 64, 100
              ) | 32'h40000);
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(3, 0, 8, 1, 32, 1));
    env.write(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), env.regs.cfg_value(
              2, 1, 16, 0, env.cfg.max_pilot_spacing, env.cfg.max_payload));
    env.read_check(env.regs.ch_addr(0, REG_CH_SHADOW_CFG), value);

    // Swap pending refuses coefficient writes and a second request
    env.write(env.regs.coef_addr(5), 32'h0000_1234);
    env.write(REG_SWAP, 32'd0);
    env.write(REG_SWAP, 32'd1);
    env.write(env.regs.coef_addr(6), 32'h0000_4321);
    env.write(REG_SWAP, 32'd1);
    env.read_check(REG_SWAP, value);
    env.check(value[0], $sformatf("SWAP.PENDING set after a request (%08h)", value));
  endtask

  // Shadow writes, commits, holds and the age-out
  task check_commits();
    bit [31:0] value;
    bit [31:0] cfg_a = env.regs.cfg_value(1, 0, 8, 1, 64, 300);
    bit [31:0] cfg_b = env.regs.cfg_value(2, 1, 16, 0, 96, 500);
    int last = env.cfg.num_ch - 1;
    $display("[regs] commit path");

    // Shadow writes leave the committed banks alone
    env.configure(1, cfg_a, 32'hDEAD_BEEF);
    env.configure(last, cfg_b, 32'h0123_4567);
    for (int k = 0; k < 8; k++) env.read_check(env.regs.ch_addr(1, 16'(4 * k)), value);

    // Commit two channels while frames are being written
    env.commit(32'd0);
    env.commit((32'd1 << 1) | (32'd1 << last));
    for (int k = 0; k < 8; k++) begin
      env.read_check(env.regs.ch_addr(1, 16'(4 * k)), value);
      env.read_check(env.regs.ch_addr(last, 16'(4 * k)), value);
    end
    env.read_check(env.regs.ch_addr(1, REG_CH_CUR_STATE), value);
    env.check(value[8], "HELD set after a commit");
    env.read_check(REG_COMMIT_READY, value);
    env.read_check(REG_CNT_COMMIT, value);

    // A held channel refuses the whole commit
    env.configure(1, cfg_b, 32'h0F0F_0F0F);
    env.commit(32'd1 | (32'd1 << 1));
    env.commit(32'd1 << 1);
    env.read_check(env.regs.ch_addr(0, REG_CH_CUR_STATE), value);
    env.read_check(env.regs.ch_addr(1, REG_CH_CUR_CFG), value);

    // Another channel still takes one
    env.commit(32'd1);
    env.read_check(env.regs.ch_addr(0, REG_CH_CUR_STATE), value);
    env.read_check(REG_CNT_COMMIT, value);

    // Wait for the hold to age out, then commit again
    $display("[regs] waiting %0d frames for the commit hold to end", env.cfg.hold_frames());
    env.wait_frames(env.cfg.hold_frames() - 40);
    env.read_check(REG_COMMIT_READY, value);
    env.check(value[1] == 1'b0, "channel 1 still held before the hold ends");
    env.wait_commit_ready(32'd1 << 1, 200);
    env.read_check(env.regs.ch_addr(1, REG_CH_CUR_STATE), value);
    env.commit(32'd1 << 1);
    for (int k = 0; k < 8; k++) env.read_check(env.regs.ch_addr(1, 16'(4 * k)), value);
    env.read_check(REG_CNT_COMMIT, value);
  endtask

  // Interrupt on a completed swap
  task check_interrupt();
    bit [31:0] value;
    $display("[regs] swap interrupt");
    env.wait_swap_done();
    env.read_check(REG_SWAP, value);
    env.check(value[15:8] == 8'd1, $sformatf(
              "SWAP.COUNT is %0d once PENDING has cleared", value[15:8]));
    env.wait_frames(2);
    env.read_check(REG_SWAP, value);
    env.check(value[15:8] == 8'd1, $sformatf("SWAP.COUNT is %0d two frames later", value[15:8]));
    env.read_check(REG_IRQ_STATUS, value);
    env.check(value[IRQ_SWAP_DONE_BIT], "IRQ_STATUS.SWAP_DONE set");
    env.check(!env.apb_vif.irq, "irq low while disabled");
    env.write(REG_IRQ_ENABLE, 32'd1 << IRQ_SWAP_DONE_BIT);
    env.wait_cycles(2);
    env.check(env.apb_vif.irq, "irq high once enabled");
    env.read_check(REG_STATUS, value);
    env.check(value[0], "STATUS.IRQ follows irq");
    env.write(REG_IRQ_STATUS, 32'd1 << IRQ_SWAP_DONE_BIT);
    env.wait_cycles(2);
    env.check(!env.apb_vif.irq, "irq low after write-one-to-clear");
    env.read_check(REG_IRQ_STATUS, value);
    env.check(!value[IRQ_SWAP_DONE_BIT], "SWAP_DONE cleared");
  endtask

  task body();
    bit [31:0] value;
    env.reset();
    check_reset_values();

    // Start frames with noise at the input
    env.in_drv.set_source(SRC_NOISE);
    env.in_drv.set_enabled(1);
    env.wait_frames(4);
    env.read(REG_FRAME, value);
    env.check(value != 32'hFFFF_FFFF, $sformatf("FRAME advances with input (%08h)", value));

    check_refusals();
    check_interrupt();
    check_commits();
  endtask
endclass

// Resets under traffic and accesses right after release
class plk_reset_test extends plk_test;
  int rounds;
  bit traffic_stop;

  function new(plk_env env);
    super.new(env, "reset");
    rounds = 6;
  endfunction

  // Watch that no port accepts a transfer while the logic is in reset
  task watch_closed(int cycles);
    repeat (cycles) begin
      @(posedge env.rst_vif.clk);
      if (!env.in_drv.vif.tready && !env.apb_vif.pready && !env.out_mon.vif.tvalid && !env.apb_vif.irq)
        continue;
      env.check(0, $sformatf(
                "port open in reset: tready %0b pready %0b tvalid %0b irq %0b",
                env.in_drv.vif.tready,
                env.apb_vif.pready,
                env.out_mon.vif.tvalid,
                env.apb_vif.irq
                ));
      return;
    end
    env.check(1, "ports closed in reset");
  endtask

  // Release reset with a read of ID and an input sample already waiting
  task release_with_access();
    bit [31:0] value;
    bit err;
    int read_edges = -1;
    int sample_edges = -1;

    // Let an aborted transfer give up the bus while reset is held
    repeat (2) @(posedge env.rst_vif.clk);
    env.in_drv.set_enabled(0);
    env.regs.reset();
    env.sb.clear();
    env.in_drv.clear_log();
    // Release between clock edges, so that the first rising edge after it
    // is edge 1 without a race against the synchronizer
    env.in_drv.set_every_cycle();
    @(negedge env.rst_vif.clk);
    env.rst_vif.rst_n = 1'b1;
    #0.1;

    // Present both in the first cycle after rst_n rises and count edges
    env.in_drv.set_enabled(1);
    fork
      begin
        env.apb.read(REG_ID, value, err);
      end
      begin
        for (int edges = 1; edges <= 12 && (read_edges < 0 || sample_edges < 0); edges++) begin
          @(posedge env.rst_vif.clk);
          if (sample_edges < 0 && env.in_drv.vif.tvalid && env.in_drv.vif.tready)
            sample_edges = edges;
          if (read_edges < 0 && env.apb_vif.psel && env.apb_vif.penable && env.apb_vif.pready)
            read_edges = edges;
        end
      end
    join
    env.in_drv.set_speed(1);

    // Both complete at the first edge that samples the ports open
    env.check(!err && value == ID_VALUE, $sformatf(
              "ID read across reset release gives %08h, PSLVERR %0d", value, err));
    env.check(read_edges == 4, $sformatf(
              "first APB transfer completes at edge %0d after rst_n rises (expected 4)", read_edges
              ));
    env.check(sample_edges == 4, $sformatf(
              "first input sample accepted at edge %0d after rst_n rises (expected 4)", sample_edges
              ));
  endtask

  task check_after_reset();
    bit [31:0] value;
    bit [15:0] addrs[] = '{
        REG_CTRL,
        REG_CH_ENABLE,
        REG_COMMIT_READY,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_SWAP,
        REG_CNT_COMMIT,
        REG_CNT_OVERRUN,
        REG_CNT_RECORD,
        REG_ACTIVE
    };
    foreach (addrs[i]) env.read_check(addrs[i], value);
    for (int k = 0; k < 8; k++) env.read_check(env.regs.ch_addr(0, 16'(4 * k)), value);
  endtask

  // Keep register traffic going until stopped
  task register_traffic();
    bit [31:0] value;
    bit err;
    while (!traffic_stop) begin

      // Idle here rather than in the driver, so that no transfer starts after a stop
      repeat ($urandom_range(0, 3)) @(posedge env.rst_vif.clk);
      if (traffic_stop) break;
      case ($urandom_range(
          0, 3
      ))
        0: env.apb.write(REG_IRQ_ENABLE, $urandom & 32'hFF, err);
        1:
        env.apb.write(env.regs.ch_addr($urandom_range(0, env.cfg.num_ch - 1), REG_CH_SHADOW_SYNC),
                      $urandom, err);
        2: env.apb.read(REG_FRAME, value, err);
        default:
        env.apb.write(env.regs.coef_addr($urandom_range(0, 12 * env.cfg.num_ch - 1)), $urandom,
                      err);
      endcase
      if (!env.rst_vif.rst_n) break;
    end
  endtask

  task body();
    bit [31:0] value;
    env.reset();
    env.in_drv.set_source(SRC_NOISE);
    env.in_drv.set_enabled(1);

    for (int round = 0; round < rounds; round++) begin
      int reset_cycles = $urandom_range(1, 40);
      $display("[reset] round %0d: traffic, then reset for %0d cycles", round, reset_cycles);

      // Run register and input traffic, commit once to make state
      env.configure(round % env.cfg.num_ch, env.regs.cfg_value(round % 4, 1, 8, 0, 64, 64 + round),
                    $urandom);
      env.commit(32'd1 << (round % env.cfg.num_ch));
      env.write(REG_CTRL, env.regs.ctrl_value(1'b0, round[0], 4'd8));
      traffic_stop = 0;
      fork
        register_traffic();
      join_none
      env.wait_cycles($urandom_range(500, 3000));

      // Assert reset between clock edges with transfers in flight
      #1;
      env.rst_vif.rst_n = 1'b0;
      traffic_stop = 1;
      watch_closed(reset_cycles);
      release_with_access();
      check_after_reset();
    end

    // A final reset with the input source waiting throughout
    env.rst_vif.rst_n = 1'b0;
    watch_closed(3);
    release_with_access();
    env.wait_frames(2);
    env.read(REG_FRAME, value);
    env.check(value != 32'hFFFF_FFFF, "frames written after the last reset");
  endtask
endclass

// Common steps of tests with bursts
virtual class plk_traffic_test extends plk_test;
  plk_traffic_seq seq;
  bit [31:0] cfg_words[];
  bit [31:0] sync_words[];

  function new(plk_env env, string name);
    super.new(env, name);
    seq = new(env);
    cfg_words = new[env.cfg.num_ch];
    sync_words = new[env.cfg.num_ch];
    foreach (cfg_words[c]) begin
      cfg_words[c]  = 32'h1000_800C;
      sync_words[c] = 32'h1ACF_FC1D;
    end
  endfunction

  // Take a burst format as the setting of its channel
  function void adopt(plk_burst_item item);
    cfg_words[item.channel]  = item.cfg_word();
    sync_words[item.channel] = item.sync_word;
  endfunction

  // Give a burst the reset setting of its channel
  function void keep_reset_format(plk_burst_item item);
    item.rate_code = 0;
    item.rolloff   = 1;
    item.pilot_len = 16;
    item.spacing   = 128;
    item.payload   = 256;
    item.sync_word = 32'h1ACF_FC1D;
  endfunction

  // Reset, open a noise scene and bring the block up
  task open(bit [31:0] mask, bit do_commit = 1);
    env.reset();
    seq.bursts.delete();
    seq.scene_seed = env.cfg.seed;
    seq.sigma = 200.0;
    seq.open_scene();
    env.bring_up(mask, cfg_words, sync_words, do_commit);
  endtask

  // Wait until every burst is off the air and confirmed
  task wait_air(int extra_frames = 0);
    longint unsigned target = seq.air_end() + longint'(env.cfg.acq_n + 200 + extra_frames) * env.cfg.frame_inputs();
    $display("[test] waiting for the air to clear at input sample %0d", target);
    while (env.in_drv.offered() < target) #(3.0 * 512 + 1.0);
    @(posedge env.rst_vif.clk);
  endtask

  // Counters must agree with the records seen
  task check_counters(int aborted = -1);
    bit [31:0] confirms;
    bit [31:0] drops;
    bit [31:0] sent;
    bit [31:0] aborts;
    env.read(REG_CNT_CONFIRM, confirms);
    env.read(REG_CNT_DROP, drops);
    env.read(REG_CNT_RECORD, sent);
    env.read(REG_CNT_ABORT, aborts);
    env.check(sent == env.out_mon.records.size(), $sformatf(
              "CNT_RECORD %0d equals records seen %0d", sent, env.out_mon.records.size()));
    env.check(confirms == sent + drops, $sformatf(
              "CNT_CONFIRM %0d = records %0d + drops %0d", confirms, sent, drops));
    if (aborted >= 0)
      env.check(aborts == aborted, $sformatf("CNT_ABORT %0d (expected %0d)", aborts, aborted));
  endtask
endclass

// One burst end to end, under output backpressure
class plk_burst_test extends plk_traffic_test;
  function new(plk_env env);
    super.new(env, "burst");
  endfunction

  task body();
    plk_burst_item item = seq.draw(-1, 1, 192);
    adopt(item);
    env.out_mon.set_load(600, 3, 200);
    open(32'd1 << item.channel);
    void'(seq.add(item, 64));
    wait_air();
    env.drain_and_score(1);
    check_counters(0);
  endtask
endclass

// Commits under traffic and their epochs
class plk_commit_test extends plk_traffic_test;
  function new(plk_env env);
    super.new(env, "commit");
  endfunction

  task body();
    plk_burst_item first;
    plk_burst_item second;
    plk_burst_item bystander;
    plk_burst_item late;
    bit [31:0] value;
    int first_ch = 2;
    int second_ch = 5;
    int late_ch = 11 % env.cfg.num_ch;
    int bystander_ch = 8;

    // The first burst runs on the reset setting, epoch 0
    first = seq.draw(first_ch);
    keep_reset_format(first);
    bystander = seq.draw(bystander_ch);
    keep_reset_format(bystander);
    late = seq.draw(late_ch);
    keep_reset_format(late);
    second = seq.draw(second_ch, 1, 160);
    env.out_mon.set_load(800, 2, 100);
    open((32'd1 << first_ch) | (32'd1 << second_ch) | (32'd1 << bystander_ch) | (32'd1 << late_ch),
         0);
    void'(seq.add(first, 32));
    void'(seq.add(bystander, 40));

    // Commit a new format to the first two channels while the first preamble is on air
    env.wait_frames(2500);
    $display("[commit] committing channels %0d and %0d during the preamble", first_ch, second_ch);
    env.configure(first_ch, second.cfg_word(), second.sync_word);
    env.configure(second_ch, second.cfg_word(), second.sync_word);
    env.commit((32'd1 << first_ch) | (32'd1 << second_ch));
    env.read_check(env.regs.ch_addr(first_ch, REG_CH_CUR_STATE), value);
    env.read_check(REG_COMMIT_READY, value);
    void'(seq.add(second, 16));

    // A commit as the late burst is confirmed takes the previous bank
    void'(seq.add(late, 200));
    env.wait_confirmations(4, 8000);
    env.check(env.probe.conf_count == 4, $sformatf(
              "%0d confirmations before the late commit", env.probe.conf_count));
    env.configure(late_ch, second.cfg_word(), second.sync_word);
    env.commit(32'd1 << late_ch);
    $display("[commit] commit landed %0d cycles after the latest confirmation",
             env.probe.cycle - env.probe.last_conf_cycle);

    wait_air();
    env.drain_and_score(4);
    foreach (env.out_mon.records[i]) begin
      plk_record item = env.out_mon.records[i];
      int want = (item.channel == second_ch) ? 1 : 0;
      env.check(item.epoch == want, $sformatf(
                "channel %0d record has epoch %0d (expected %0d)", item.channel, item.epoch, want));
    end
    check_counters(0);
  endtask
endclass

// Reset while records and input are moving
class plk_reset_traffic_test extends plk_traffic_test;
  function new(plk_env env);
    super.new(env, "reset_traffic");
  endfunction

  task body();
    plk_burst_item item;
    int channel = 3;
    int beats;

    // Abort a burst early so that its record is on m_axis soon
    item = seq.draw(channel, 0, 64);
    adopt(item);
    env.out_mon.set_load(30);
    open(32'd1 << channel);
    void'(seq.add(item, 32));
    env.wait_confirmations(1, 8000);
    env.write(REG_CH_ENABLE, 32'd0);

    // Reset between clock edges once the record has started
    while (plk_tb_log_pkg::out_data.size() == 0 && env.in_drv.frames_sent() < 12000)
      #(3.0 * 4 + 1.0);
    beats = plk_tb_log_pkg::out_data.size();
    env.check(beats > 0 && beats < 4, $sformatf("record in flight at reset (%0d words sent)", beats
              ));
    #1;
    env.rst_vif.rst_n = 1'b0;
    env.wait_cycles(5);
    env.out_mon.collect();
    env.check(env.out_mon.cut_records == 1, $sformatf(
              "%0d records cut by the reset", env.out_mon.cut_records));
    env.check(env.out_mon.records.size() == 0, "no whole record before the reset");

    // Start again and check a whole burst after the reset
    $display("[reset] bringing the block up again after a reset in mid-record");
    env.out_mon.set_load(700, 2, 50);
    item = seq.draw(channel, 1, 128);
    adopt(item);
    open(32'd1 << channel);
    void'(seq.add(item, 32));
    wait_air();
    env.drain_and_score(1);
    check_counters(0);
  endtask
endclass

// Design review cases at the top level
class plk_review_test extends plk_traffic_test;
  string scenario;

  function new(plk_env env, string scenario);
    super.new(env, scenario);
    this.scenario = scenario;
  endfunction

  // Disable a channel while its segment is read out, with every other context busy
  task readout();
    plk_burst_item target;
    plk_burst_item follower;
    plk_burst_item others[$];
    bit [31:0] mask = 0;
    int target_ch = 0;
    int follower_ch = 9;
    int aborted_id;

    // Long-running bursts hold all other contexts
    for (int k = 1; k < env.cfg.num_ctx && 2 * k < env.cfg.num_ch; k++) begin
      plk_burst_item item = seq.draw(2 * k, 2, 96);
      item.rate_code = 2;
      adopt(item);
      others.push_back(item);
      mask[2*k] = 1;
    end
    target = seq.draw(target_ch, 0, 3 * env.cfg.max_pilot_spacing);
    target.spacing = env.cfg.max_pilot_spacing;
    target.payload = 3 * env.cfg.max_pilot_spacing;
    target.pilot_len = 16;
    adopt(target);
    follower = seq.draw(follower_ch, 0, 64);
    adopt(follower);
    mask[target_ch]   = 1;
    mask[follower_ch] = 1;

    env.out_mon.set_load(900);
    env.probe.channel_watch = target_ch;
    open(mask);
    void'(seq.add(target, 8));
    foreach (others[i]) void'(seq.add(others[i], 24 + 4 * i));
    void'(seq.add(follower, 900));

    // Pilot block 1 closes segment 0 and starts its readout. Follow whichever
    // context the channel's burst takes, because other confirmations may come first.
    env.wait_confirmations(1, 8000);
    env.wait_channel_updates(2, 6000);
    env.write(REG_CH_ENABLE, mask & ~(32'd1 << target_ch));
    $display("[review] channel %0d disabled after %0d pilot updates to context %0d", target_ch,
             env.probe.channel_updates, env.probe.channel_id);

    wait_air();
    env.drain_and_score(-1);
    aborted_id = -1;
    foreach (env.out_mon.records[i])
      if (env.out_mon.records[i].channel == target_ch) begin
        aborted_id = env.out_mon.records[i].context_id;
        env.check(env.out_mon.records[i].reason() == REASON_ABORTED,
                  "disabled burst gives an aborted record");
      end
    foreach (env.out_mon.records[i])
      if (env.out_mon.records[i].channel == follower_ch)
        $display(
            "[review] follower took context %0d, the aborted burst had %0d",
            env.out_mon.records[i].context_id,
            aborted_id
        );
    check_counters(1);
  endtask

  // Disable a channel right after its confirmation
  task early();
    plk_burst_item item;
    int channel = 6;
    item = seq.draw(channel, 1, 128);
    adopt(item);
    open(32'd1 << channel);
    void'(seq.add(item, 32));
    env.wait_confirmations(1, 8000);
    env.write(REG_CH_ENABLE, 32'd0);
    $display("[review] disabled %0d cycles after the confirmation",
             env.probe.cycle - env.probe.last_conf_cycle);
    wait_air();
    env.drain_and_score(1);
    foreach (env.out_mon.records[i]) begin
      env.check(env.out_mon.records[i].reason() == REASON_ABORTED,
                "early disable gives an aborted record");
      env.check(env.out_mon.records[i].count == 0, $sformatf(
                "aborted record holds %0d LLRs", env.out_mon.records[i].count));
    end
    check_counters(1);
  endtask

  // Two coefficient swaps inside one burst and one inside a preamble
  task swaps();
    plk_burst_item within_burst;
    plk_burst_item straddle;
    within_burst = seq.draw(4, 1, 192);
    within_burst.rate_code = 1;
    adopt(within_burst);
    straddle = seq.draw(12 % env.cfg.num_ch, 0, 96);
    adopt(straddle);
    open((32'd1 << within_burst.channel) | (32'd1 << straddle.channel));
    void'(seq.add(within_burst, 32));
    void'(seq.add(straddle, 3000));
    env.wait_confirmations(1, 8000);
    env.wait_frames(100);
    $display("[review] two swaps inside the burst");
    env.load_coefficients(0);
    env.wait_frames(2);
    env.load_coefficients(0);
    wait_air();
    env.drain_and_score(2);
    foreach (env.out_mon.records[i])
      env.check(env.out_mon.records[i].crossed(), $sformatf(
                "record on channel %0d is config-crossed", env.out_mon.records[i].channel));
    check_counters(0);
  endtask

  // Overrun inside one burst and after another
  task overrun();
    plk_burst_item longer;
    plk_burst_item shorter;
    bit [31:0] lost;
    bit [31:0] irq_status;
    longer = seq.draw(1, 1, 256);
    longer.rate_code = 1;
    longer.payload = 256;
    adopt(longer);
    shorter = seq.draw(7, 0, 32);
    shorter.payload = 32;
    shorter.spacing = 32;
    adopt(shorter);
    open((32'd1 << longer.channel) | (32'd1 << shorter.channel));
    void'(seq.add(longer, 32));
    void'(seq.add(shorter, 40));

    env.sb.overrun_blind = 1;

    // Flood after the short burst has ended
    env.wait_confirmations(2, 8000);
    env.wait_frames(shorter.length_frames() - 5120 + 100);
    $display("[review] flooding the input");
    env.in_drv.flood(400);
    wait_air();
    env.read(REG_CNT_OVERRUN, lost);
    env.read(REG_IRQ_STATUS, irq_status);
    env.check(lost > 0 && lost == env.probe.overrun_count, $sformatf(
              "CNT_OVERRUN %0d counts every lost sample (%0d)", lost, env.probe.overrun_count));
    env.check(irq_status[IRQ_OVERRUN_BIT], "IRQ_STATUS.OVERRUN set");
    env.drain_and_score(2);
    foreach (env.out_mon.records[i]) begin
      bit want = env.out_mon.records[i].channel == longer.channel;
      env.check(env.out_mon.records[i].overrun() == want, $sformatf(
                "record on channel %0d has overrun flag %0d",
                env.out_mon.records[i].channel,
                env.out_mon.records[i].overrun()
                ));
    end
  endtask

  // The same traffic at two output loads gives the same records
  task loads();
    plk_record first[$];
    plk_burst_item items[$];
    bit [31:0] mask = 0;
    for (int k = 0; k < 3; k++) begin
      plk_burst_item item = seq.draw(3 * k + 1, 1, 128);
      adopt(item);
      items.push_back(item);
      mask[item.channel] = 1;
    end
    for (int pass = 0; pass < 2; pass++) begin
      $display("[review] pass %0d at %0d permille ready", pass, pass == 0 ? 1000 : 250);
      if (pass == 0) env.out_mon.set_load(1000);
      else env.out_mon.set_load(250, 5, 400);
      env.in_drv.restart();
      open(mask);
      foreach (items[i]) begin
        items[i].burst_id = -1;
        void'(seq.add(items[i], 32 + 8 * i));
      end
      wait_air();
      env.drain_and_score(3);
      if (pass == 0) begin
        first = env.out_mon.records;
        env.out_mon.records.delete();
      end
    end
    env.check(first.size() == env.out_mon.records.size(),
              "both loads give the same number of records");
    foreach (first[i]) begin
      bit found = 0;
      foreach (env.out_mon.records[k]) begin
        plk_record other = env.out_mon.records[k];
        if (other.channel != first[i].channel || other.tsync_frame != first[i].tsync_frame)
          continue;
        found = 1;
        env.check(
            other.words.size() == first[i].words.size() && other.words[4:$] == first[i].words[4:$] &&
                  other.words[0][63:16] == first[i].words[0][63:16] && other.words[2] == first[i].words[2] &&
                  other.words[3] == first[i].words[3],
            $sformatf("channel %0d record equal at both loads", other.channel));
      end
      env.check(found, $sformatf("channel %0d record seen at both loads", first[i].channel));
    end
  endtask

  task body();
    case (scenario)
      "review_readout": readout();
      "review_early": early();
      "review_swaps": swaps();
      "review_overrun": overrun();
      default: loads();
    endcase
  endtask
endclass
