// Acquisition unit testbench

module tb_acq;

  parameter NUM_CH = 16;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter FRAMES = 7000;
  parameter MAX_CONF = 1024;

  localparam FRAME_PERIOD = 8 * NUM_CH + 4;
  localparam CH_BITS = $clog2(NUM_CH);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int reset_at;
  int reset_count;
  logic [31:0] frame_base;
  longint watchdog_cycles;
  logic [2:0] reset_hold;

  `include "tb_acq_dut.svh"

  always #1 clk = ~clk;

  // Scene frame of the newest frame
  wire [31:0] scene_frame = chz_frame_newest - frame_base;

  // Move the sweep grid of the unit by the frame base after each of its resets, to where a unit
  // that has run since frame 0 would have it. Wait until the unit has taken in the newest frame,
  // because the moved grid would be due against the reset value of that frame.
  always @(posedge dut_rst_n) begin
    if (frame_base != 0) begin
      repeat (2) @(negedge clk);
      force dut.acq_next_grid = frame_base + ACQ_N - 1;
      force dut.acq_sweep_grid = frame_base + ACQ_N - 1;
      @(negedge clk);
      release dut.acq_next_grid;
      release dut.acq_sweep_grid;
    end
  end

  logic [31:0] ring[0:FRAMES*NUM_CH-1];
  int enable_frame[0:15];
  logic [31:0] enable_mask[0:15];
  int enable_count;
  int enable_next;
  // Expected confirmations: set 0 from the chapter's reference, set 1 from the reference model
  int expect_count[0:1];
  int expect_dups[0:1];
  int expect_sweeps[0:1];
  logic expect_loaded[0:1];
  int exp_ch[0:1][0:MAX_CONF-1];
  longint exp_frame[0:1][0:MAX_CONF-1];
  int exp_frac[0:1][0:MAX_CONF-1];
  longint exp_freq[0:1][0:MAX_CONF-1];
  int exp_metric[0:1][0:MAX_CONF-1];
  int exp_disabled[0:1][0:MAX_CONF-1];
  int seen;
  int dups;
  longint sweep_begin;
  longint sweep_longest;
  int sweep_late;
  int passed[0:1];
  int failed[0:1];
  longint cycle;
  int frame_timer;
  int slot;
  int quiet;
  int ready_percent;
  logic [3:0] grant_pipe;
  logic [31:0] grant_frame[0:3];
  logic [4:0] grant_ch[0:3];
  logic [3:0] grant_lost;

  // Load the case
  initial begin
    string dir;
    string names[0:1];
    int file;
    int code;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("frame_base=%h", frame_base)) frame_base = 32'd0;

    // The chirp reference phase comes from the low bits of the frame index
    if (frame_base % CHIRP_N != 0) begin
      $display("acq: frame base %h is not a multiple of %0d", frame_base, CHIRP_N);
      $display("0 passed, 1 failed");
      $fatal(1);
    end

    // Allow twice the scene, its replay after a reset and the idle tail
    watchdog_cycles = 2 * FRAME_PERIOD * (longint'(FRAMES) + (reset_at > 0 ? reset_at : 0) + 4 * ACQ_N);
    names[0] = "expected.txt";
    names[1] = "model.txt";
    $readmemh({dir, "/ring.hex"}, ring);
    enable_count = 0;
    file = $fopen({dir, "/enable.txt"}, "r");
    if (file != 0) begin
      while (enable_count < 16 && $fscanf(
          file, "%d %h\n", enable_frame[enable_count], enable_mask[enable_count]
      ) == 2)
      enable_count++;
      $fclose(file);
    end
    for (int set = 0; set < 2; set++) begin
      expect_loaded[set] = 1'b0;
      expect_count[set] = 0;
      expect_dups[set] = 0;
      file = $fopen({dir, "/", names[set]}, "r");
      if (file == 0) begin
        $display("acq: no %s/%s", dir, names[set]);
      end else begin
        expect_loaded[set] = 1'b1;
        code = $fscanf(file, "%d %d %d\n", expect_count[set], expect_dups[set], expect_sweeps[set]);
        if (expect_count[set] > MAX_CONF) begin
          $display("acq: %s lists %0d confirmations, more than MAX_CONF", names[set],
                   expect_count[set]);
          $display("0 passed, 1 failed");
          $fatal(1);
        end
        for (int i = 0; i < expect_count[set]; i++) begin
          code = $fscanf(
              file,
              "%d %d %d %d %d %d\n",
              exp_ch[set][i],
              exp_frame[set][i],
              exp_frac[set][i],
              exp_freq[set][i],
              exp_metric[set][i],
              exp_disabled[set][i]
          );
        end
        $fclose(file);
        $display("acq: %s/%s, %0d confirmations, %0d duplicates", dir, names[set],
                 expect_count[set], expect_dups[set]);
      end
    end
    $display("acq: NUM_CH=%0d ACQ_N=%0d, %0d frames, watchdog at %0d cycles", NUM_CH, ACQ_N,
             FRAMES, watchdog_cycles);
    if (frame_base != 0) $display("acq: scene frame 0 is frame %h", frame_base);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  function automatic bit conf_matches(int set, int index);
    return index < expect_count[set] && acq_conf_ch == exp_ch[set][index] &&
        acq_conf_tsync_frame - frame_base == exp_frame[set][index][31:0] &&
        acq_conf_tsync_frac == exp_frac[set][index] && acq_conf_freq == exp_freq[set][index][31:0] &&
        acq_conf_metric == exp_metric[set][index] && acq_conf_disabled == exp_disabled[set][index][0];
  endfunction

  // Frames, ring port and confirmation sink, playing the filter bank and plk_ctx
  always @(posedge clk) begin
    if (!rst_n) begin
      chz_frame_tick <= 1'b0;
      chz_frame_newest <= frame_base - 1;
      chz_acq_ring_gnt <= 1'b0;
      chz_acq_ring_rvalid <= 1'b0;
      chz_acq_ring_rdata <= '0;
      chz_acq_ring_lost <= 1'b0;
      reg_ch_enable <= '1;
      enable_next <= 0;
      dut_rst_n <= 1'b0;
      reset_count <= 0;
      reset_hold <= '0;
      reg_acq_pre_thresh <= 16'h0100;
      reg_acq_det_thresh <= 16'h00C0;
      reg_acq_conf_thresh <= 16'h00C0;
      ctx_conf_ready <= 1'b0;
      frame_timer <= 0;
      slot <= 0;
      grant_pipe <= '0;
      grant_lost <= '0;
      cycle <= 0;
      seen <= 0;
      dups <= 0;
      sweep_begin <= 0;
      sweep_longest <= 0;
      sweep_late <= 0;
      passed[0] <= 0;
      passed[1] <= 0;
      failed[0] <= 0;
      failed[1] <= 0;
      quiet <= 0;
    end else if (reset_hold != 0) begin
      // Hold the unit in reset, then restart the scene with the first tick in the first cycle after it
      cycle <= cycle + 1;
      reset_hold <= reset_hold - 1;
      dut_rst_n <= (reset_hold == 1);
      chz_frame_tick <= 1'b0;
      chz_frame_newest <= frame_base - 1;
      frame_timer <= FRAME_PERIOD - 1;
      chz_acq_ring_gnt <= 1'b0;
      chz_acq_ring_rvalid <= 1'b0;
      chz_acq_ring_lost <= 1'b0;
      grant_pipe <= '0;
      ctx_conf_ready <= 1'b0;
      reg_ch_enable <= '1;
      enable_next <= 0;
      seen <= 0;
      dups <= 0;
      quiet <= 0;
    end else begin
      cycle <= cycle + 1;
      dut_rst_n <= 1'b1;

      // Reset the unit once in the middle of the traffic
      if (chz_frame_tick && reset_count == 0 && int'(scene_frame) == reset_at) begin
        reset_count <= 1;
        reset_hold  <= 3'd4;
        dut_rst_n   <= 1'b0;
        $display(
            "acq: unit reset at frame %0d with %0d confirmations seen, the scene restarts from frame 0",
            scene_frame, seen);
      end

      // Complete one frame per period
      chz_frame_tick <= 1'b0;
      if (frame_timer == FRAME_PERIOD - 1) begin
        frame_timer <= 0;
        if (scene_frame + 1 < FRAMES) begin
          chz_frame_newest <= chz_frame_newest + 1;
          chz_frame_tick   <= 1'b1;
          if ((scene_frame + 1) % 1000 == 0)
            $display("acq: frame %0d, %0d confirmations so far", scene_frame + 1, seen);
        end
      end else begin
        frame_timer <= frame_timer + 1;
      end

      // Grant in slots 1 and 3, data two cycles later
      slot <= (slot + 1) % 4;
      chz_acq_ring_gnt <= acq_ring_req && !chz_acq_ring_gnt && (slot == 0 || slot == 2);
      grant_pipe <= {grant_pipe[2:0], chz_acq_ring_gnt};
      if (chz_acq_ring_gnt) begin
        grant_frame[0] <= acq_ring_frame;
        grant_ch[0] <= acq_ring_ch;
        grant_lost[0] <= !((chz_frame_newest - acq_ring_frame) <= RING_DEPTH - 2);
      end
      grant_frame[1] <= grant_frame[0];
      grant_ch[1] <= grant_ch[0];
      grant_lost[1] <= grant_lost[0];
      chz_acq_ring_rvalid <= grant_pipe[0];
      chz_acq_ring_lost <= grant_pipe[0] && grant_lost[0];
      if (grant_pipe[0])
        chz_acq_ring_rdata <= grant_lost[0] ? 32'd0 : ring[(grant_frame[0]-frame_base)*NUM_CH+grant_ch[0]];

      ctx_conf_ready <= ($urandom % 100) < ready_percent;

      // Apply channel enables from their frame on, between sweeps
      if (chz_frame_tick && enable_next < enable_count &&
          scene_frame == enable_frame[enable_next]) begin
        if (dut.acq_busy)
          $display("acq: enable change at frame %0d lands inside a sweep", scene_frame);
        reg_ch_enable <= enable_mask[enable_next][NUM_CH-1:0];
        enable_next   <= enable_next + 1;
        $display("acq: frame %0d, channel enables %h", scene_frame, enable_mask[enable_next]);
      end

      // Check confirmations in order against both sets
      if (acq_conf_valid && ctx_conf_ready) begin
        quiet <= 0;
        $display("acq: confirmation %0d: ch %0d t_sync %0d+%0d/256 freq %0d metric %0d%s", seen,
                 acq_conf_ch, acq_conf_tsync_frame - frame_base, acq_conf_tsync_frac,
                 $signed(acq_conf_freq), acq_conf_metric, acq_conf_disabled ? " disabled" : "");
        for (int set = 0; set < 2; set++) begin
          if (expect_loaded[set]) begin
            if (conf_matches(set, seen)) begin
              passed[set] <= passed[set] + 1;
            end else begin
              failed[set] <= failed[set] + 1;
              if (seen < expect_count[set])
                $display(
                    "acq:   differs from %s: ch %0d t_sync %0d+%0d freq %0d metric %0d%s",
                    set == 0 ? "the chapter's reference" : "the reference model",
                    exp_ch[set][seen],
                    exp_frame[set][seen],
                    exp_frac[set][seen],
                    $signed(
                        exp_freq[set][seen][31:0]
                    ),
                    exp_metric[set][seen],
                    exp_disabled[set][seen] ? " disabled" : ""
                );
              else
                $display(
                    "acq:   not expected by %s",
                    set == 0 ? "the chapter's reference" : "the reference model"
                );
            end
          end
        end
        seen <= seen + 1;
      end
      if (acq_dup_evt) dups <= dups + 1;

      // Sweep length and start delay
      if (dut.acq_sweep_start) begin
        sweep_begin <= cycle;
        if (int'(chz_frame_newest - dut.acq_sweep_grid) > sweep_late)
          sweep_late <= int'(chz_frame_newest - dut.acq_sweep_grid);
      end
      if (dut.acq_release_done && cycle - sweep_begin > sweep_longest)
        sweep_longest <= cycle - sweep_begin;

      // Finish once the last frame is in and the unit has been idle for two sweeps
      if (scene_frame == FRAMES - 1 && !dut.acq_busy) quiet <= quiet + 1;
      if (quiet > 4 * FRAME_PERIOD * ACQ_N || cycle > watchdog_cycles) begin
        int total_pass;
        int total_fail;
        total_pass = 0;
        total_fail = 0;
        for (int set = 0; set < 2; set++) begin
          if (expect_loaded[set]) begin
            int fails;
            fails = failed[set] + ((seen < expect_count[set]) ? expect_count[set] - seen : 0) +
                ((dups != expect_dups[set]) ? 1 : 0);
            $display(
                "acq: against %s: %0d confirmations match, %0d missing, %0d differ, %0d duplicate events (expected %0d)",
                set == 0 ? "the chapter's reference" : "the reference model", passed[set],
                (seen < expect_count[set]) ? expect_count[set] - seen : 0, failed[set], dups,
                expect_dups[set]);
            total_pass = total_pass + passed[set] + ((dups == expect_dups[set]) ? 1 : 0);
            total_fail = total_fail + fails;
          end else begin
            total_fail = total_fail + 1;
          end
        end
        $display(
            "acq: longest sweep %0d cycles (%0d frames of %0d cycles), latest start %0d frames after its grid point",
            sweep_longest, sweep_longest / FRAME_PERIOD, FRAME_PERIOD, sweep_late);
        if (cycle > watchdog_cycles) begin
          $display("acq: watchdog, no finish within %0d cycles", watchdog_cycles);
          total_fail = total_fail + 1;
        end
        $display("%0d passed, %0d failed", total_pass, total_fail);
        if (total_fail != 0) $fatal(1);
        $finish;
      end
    end
  end

endmodule
