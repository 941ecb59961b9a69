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
          globals[i] == REG_COMMIT_READY || globals[i] == REG_FRAME)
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
    env.check(value[15:8] == 8'd1, $sformatf("SWAP.COUNT is %0d after one swap", value[15:8]));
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
    int unsigned waited = 0;
    longint unsigned rise_cycle;
    env.in_drv.set_enabled(0);
    env.regs.reset();
    env.sb.clear();
    env.in_drv.clear_log();
    @(posedge env.rst_vif.clk);
    env.rst_vif.rst_n <= 1'b1;
    rise_cycle = env.out_mon.cycle();

    // Present both in the first cycle after rst_n rises
    env.in_drv.set_enabled(1);
    env.in_drv.set_speed(30);
    fork
      env.apb.read(REG_ID, value, err);
      begin
        while (env.in_drv.sent() == 0 && waited < 20) begin
          @(posedge env.rst_vif.clk);
          waited++;
        end
      end
    join
    env.in_drv.set_speed(1);
    env.check(!err && value == ID_VALUE, $sformatf(
              "ID read across reset release gives %08h, PSLVERR %0d", value, err));
    env.check(env.out_mon.cycle() - rise_cycle <= 5, $sformatf(
              "read across release completes %0d cycles after rst_n rises",
              env.out_mon.cycle() - rise_cycle
              ));
    env.check(env.in_drv.sent() > 0 && waited <= 4, $sformatf(
              "first input sample accepted %0d cycles after rst_n rises", waited));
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
  task register_traffic(ref bit stop);
    bit [31:0] value;
    bit err;
    while (!stop) begin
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
    env.apb.idle_max = 3;

    for (int round = 0; round < rounds; round++) begin
      bit stop = 0;
      int reset_cycles = $urandom_range(1, 40);
      $display("[reset] round %0d: traffic, then reset for %0d cycles", round, reset_cycles);

      // Run register and input traffic, commit once to make state
      env.configure(round % env.cfg.num_ch, env.regs.cfg_value(round % 4, 1, 8, 0, 64, 64 + round),
                    $urandom);
      env.commit(32'd1 << (round % env.cfg.num_ch));
      env.write(REG_CTRL, env.regs.ctrl_value(1'b0, round[0], 4'd8));
      fork
        register_traffic(stop);
      join_none
      env.wait_cycles($urandom_range(500, 3000));

      // Assert reset between clock edges with transfers in flight
      #1;
      env.rst_vif.rst_n = 1'b0;
      stop = 1;
      watch_closed(reset_cycles);
      release_with_access();
      check_after_reset();
    end
    env.apb.idle_max  = 0;

    // A final reset with the input source waiting throughout
    env.rst_vif.rst_n = 1'b0;
    watch_closed(3);
    release_with_access();
    env.wait_frames(2);
    env.read(REG_FRAME, value);
    env.check(value != 32'hFFFF_FFFF, "frames written after the last reset");
  endtask
endclass
