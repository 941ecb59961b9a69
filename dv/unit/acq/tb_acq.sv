// Acquisition unit testbench

module tb_acq;

  parameter NUM_CH = 16;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter FRAMES = 7000;
  parameter MAX_CONF = 64;

  localparam RING_DEPTH = (2 * ACQ_N > 1024) ? 2 * ACQ_N : 1024;
  localparam FRAME_PERIOD = 16 * NUM_CH + 8;
  localparam CH_BITS = $clog2(NUM_CH);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic chz_frame_tick;
  logic [31:0] chz_frame_newest;
  wire acq_ring_req;
  wire [4:0] acq_ring_ch;
  wire [31:0] acq_ring_frame;
  logic chz_acq_ring_gnt;
  logic chz_acq_ring_rvalid;
  logic [31:0] chz_acq_ring_rdata;
  logic chz_acq_ring_lost;
  logic [NUM_CH-1:0] reg_ch_enable;
  logic [15:0] reg_acq_pre_thresh;
  logic [15:0] reg_acq_det_thresh;
  logic [15:0] reg_acq_conf_thresh;
  wire acq_conf_valid;
  logic ctx_conf_ready;
  wire [4:0] acq_conf_ch;
  wire [31:0] acq_conf_tsync_frame;
  wire [7:0] acq_conf_tsync_frac;
  wire [31:0] acq_conf_freq;
  wire [15:0] acq_conf_metric;
  wire acq_dup_evt;

  plk_acq #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .chz_frame_tick(chz_frame_tick),
      .chz_frame_newest(chz_frame_newest),
      .acq_ring_req(acq_ring_req),
      .acq_ring_ch(acq_ring_ch),
      .acq_ring_frame(acq_ring_frame),
      .chz_acq_ring_gnt(chz_acq_ring_gnt),
      .chz_acq_ring_rvalid(chz_acq_ring_rvalid),
      .chz_acq_ring_rdata(chz_acq_ring_rdata),
      .chz_acq_ring_lost(chz_acq_ring_lost),
      .reg_ch_enable(reg_ch_enable),
      .reg_acq_pre_thresh(reg_acq_pre_thresh),
      .reg_acq_det_thresh(reg_acq_det_thresh),
      .reg_acq_conf_thresh(reg_acq_conf_thresh),
      .acq_conf_valid(acq_conf_valid),
      .ctx_conf_ready(ctx_conf_ready),
      .acq_conf_ch(acq_conf_ch),
      .acq_conf_tsync_frame(acq_conf_tsync_frame),
      .acq_conf_tsync_frac(acq_conf_tsync_frac),
      .acq_conf_freq(acq_conf_freq),
      .acq_conf_metric(acq_conf_metric),
      .acq_dup_evt(acq_dup_evt)
  );

  always #1 clk = ~clk;

  logic [31:0] ring[0:FRAMES*NUM_CH-1];
  int expect_count;
  int expect_dups;
  int expect_sweeps;
  int exp_ch[0:MAX_CONF-1];
  longint exp_frame[0:MAX_CONF-1];
  int exp_frac[0:MAX_CONF-1];
  longint exp_freq[0:MAX_CONF-1];
  int exp_metric[0:MAX_CONF-1];
  int seen;
  int dups;
  int passed;
  int failed;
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
    int file;
    int code;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    $readmemh({dir, "/ring.hex"}, ring);
    file = $fopen({dir, "/expected.txt"}, "r");
    if (file == 0) begin
      $display("acq: cannot open %s/expected.txt", dir);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    code = $fscanf(file, "%d %d %d\n", expect_count, expect_dups, expect_sweeps);
    for (int i = 0; i < expect_count; i++) begin
      code = $fscanf(file, "%d %d %d %d %d\n", exp_ch[i], exp_frame[i], exp_frac[i], exp_freq[i],
                     exp_metric[i]);
    end
    $fclose(file);
    $display(
        "acq: %s, NUM_CH=%0d ACQ_N=%0d, %0d frames, %0d expected confirmations, %0d duplicates",
        dir, NUM_CH, ACQ_N, FRAMES, expect_count, expect_dups);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  // Frames, ring port and confirmation sink, playing the filter bank and plk_ctx
  always @(posedge clk) begin
    if (!rst_n) begin
      chz_frame_tick <= 1'b0;
      chz_frame_newest <= 32'hFFFF_FFFF;
      chz_acq_ring_gnt <= 1'b0;
      chz_acq_ring_rvalid <= 1'b0;
      chz_acq_ring_rdata <= '0;
      chz_acq_ring_lost <= 1'b0;
      reg_ch_enable <= '1;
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
      passed <= 0;
      failed <= 0;
      quiet <= 0;
    end else begin
      cycle <= cycle + 1;

      // Complete one frame per period
      chz_frame_tick <= 1'b0;
      if (frame_timer == FRAME_PERIOD - 1) begin
        frame_timer <= 0;
        if (chz_frame_newest + 1 < FRAMES) begin
          chz_frame_newest <= chz_frame_newest + 1;
          chz_frame_tick   <= 1'b1;
          if ((chz_frame_newest + 1) % 1000 == 0)
            $display("acq: frame %0d, %0d confirmations so far", chz_frame_newest + 1, seen);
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
        chz_acq_ring_rdata <= grant_lost[0] ? 32'd0 : ring[grant_frame[0]*NUM_CH+grant_ch[0]];

      ctx_conf_ready <= ($urandom % 100) < ready_percent;

      // Check confirmations in order
      if (acq_conf_valid && ctx_conf_ready) begin
        quiet <= 0;
        if (seen >= expect_count) begin
          failed <= failed + 1;
          $display("acq: unexpected confirmation ch %0d t_sync %0d+%0d freq %0d metric %0d",
                   acq_conf_ch, acq_conf_tsync_frame, acq_conf_tsync_frac, $signed(acq_conf_freq),
                   acq_conf_metric);
        end else if (acq_conf_ch == exp_ch[seen] && acq_conf_tsync_frame == exp_frame[seen][31:0] &&
                     acq_conf_tsync_frac == exp_frac[seen] &&
                     acq_conf_freq == exp_freq[seen][31:0] && acq_conf_metric == exp_metric[seen]) begin
          passed <= passed + 1;
          $display("acq: confirmation %0d matches: ch %0d t_sync %0d+%0d/256 freq %0d metric %0d",
                   seen, acq_conf_ch, acq_conf_tsync_frame, acq_conf_tsync_frac,
                   $signed(acq_conf_freq), acq_conf_metric);
        end else begin
          failed <= failed + 1;
          $display(
              "acq: confirmation %0d differs: seen ch %0d t_sync %0d+%0d freq %0d metric %0d, expected ch %0d t_sync %0d+%0d freq %0d metric %0d",
              seen, acq_conf_ch, acq_conf_tsync_frame, acq_conf_tsync_frac, $signed(acq_conf_freq),
              acq_conf_metric, exp_ch[seen], exp_frame[seen], exp_frac[seen],
              $signed(exp_freq[seen][31:0]), exp_metric[seen]);
        end
        seen <= seen + 1;
      end
      if (acq_dup_evt) dups <= dups + 1;

      // Finish once the last frame is in and the unit has been idle for two sweeps
      if (chz_frame_newest == FRAMES - 1 && !dut.acq_busy) quiet <= quiet + 1;
      if (quiet > 4 * FRAME_PERIOD * ACQ_N || cycle > 64'd200000000) begin
        int fails;
        fails = failed;
        if (seen < expect_count) begin
          $display("acq: %0d expected confirmations missing", expect_count - seen);
          fails = fails + expect_count - seen;
        end
        if (dups != expect_dups) begin
          $display("acq: %0d duplicate events, expected %0d", dups, expect_dups);
          fails = fails + 1;
        end else begin
          $display("acq: %0d duplicate events as expected", dups);
        end
        if (cycle > 64'd200000000) begin
          $display("acq: watchdog");
          fails = fails + 1;
        end
        $display("%0d passed, %0d failed", passed + (dups == expect_dups ? 1 : 0), fails);
        if (fails != 0) $fatal(1);
        $finish;
      end
    end
  end

endmodule
