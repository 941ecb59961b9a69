// Acquisition detection-rate testbench

module tb_acq_detect (
    input logic clk
);

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;

  localparam HALF = ACQ_N / 2;
  localparam longint STALL_CYCLES = 32 * ACQ_N * NUM_CH;

  logic [2:0] reset_count = 3'd0;

  `include "tb_acq_dut.svh"

  assign reg_acq_pre_thresh  = 16'h0100;
  assign reg_acq_det_thresh  = 16'h00C0;
  assign reg_acq_conf_thresh = 16'h00C0;

  // Hold reset for the first cycles
  always @(posedge clk) begin
    if (reset_count != 3'd7) reset_count <= reset_count + 3'd1;
    dut_rst_n <= reset_count == 3'd7;
  end

  logic [31:0] ring[0:RING_DEPTH*NUM_CH-1];
  logic [31:0] frame_words[0:NUM_CH-1];
  string dir;
  int samples;
  int log_file;
  int frames;
  int gap;
  int confirmations;
  int dups;
  int hold;
  int quiet;
  int ready_percent;
  longint cycle;
  longint progress_cycle;
  logic [1:0] slot;
  logic [1:0] grant_pipe;
  logic [31:0] grant_frame;
  logic [4:0] grant_ch;
  logic grant_lost;

  // Open the scene and the confirmation log
  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("frames=%d", frames)) frames = 0;
    if (!$value$plusargs("gap=%d", gap)) gap = 4;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    samples  = $fopen({dir, "/ring.bin"}, "rb");
    log_file = $fopen({dir, "/rtl.body"}, "w");
    if (samples == 0 || log_file == 0 || frames == 0) begin
      $display("acq-detect: cannot open %s/ring.bin or rtl.body, or no +frames", dir);
      $display("0 passed, 1 failed");
      $fatal(1);
    end
    $display(
        "acq-detect: NUM_CH=%0d ACQ_N=%0d, %0d frames, one frame every %0d cycles between sweeps",
        NUM_CH, ACQ_N, frames, gap);
  end

  // Frames between sweeps, ring port and confirmation sink
  always @(posedge clk) begin
    if (!dut_rst_n) begin
      chz_frame_tick <= 1'b0;
      chz_frame_newest <= 32'hFFFF_FFFF;
      chz_acq_ring_gnt <= 1'b0;
      chz_acq_ring_rvalid <= 1'b0;
      chz_acq_ring_rdata <= '0;
      chz_acq_ring_lost <= 1'b0;
      reg_ch_enable <= '1;
      ctx_conf_ready <= 1'b0;
      slot <= '0;
      grant_pipe <= '0;
      grant_lost <= 1'b0;
      cycle <= 0;
      progress_cycle <= 0;
      hold <= 0;
      quiet <= 0;
      confirmations <= 0;
      dups <= 0;
    end else begin
      cycle <= cycle + 1;

      // Complete the next frame once the unit is idle, and give a sweep time to start
      chz_frame_tick <= 1'b0;
      if (hold > 0) begin
        hold <= hold - 1;
      end else if (!dut.acq_busy && !chz_frame_tick && chz_frame_newest + 1 < frames) begin
        int code;
        code = $fread(frame_words, samples);
        if (code != 4 * NUM_CH) begin
          $display("acq-detect: ring.bin ends at frame %0d", chz_frame_newest + 1);
          $display("0 passed, 1 failed");
          $fatal(1);
        end
        for (int c = 0; c < NUM_CH; c++)
        ring[((chz_frame_newest+1)%RING_DEPTH)*NUM_CH+c] = frame_words[c];
        chz_frame_newest <= chz_frame_newest + 1;
        chz_frame_tick <= 1'b1;
        hold <= ((chz_frame_newest + 2) % HALF == 0) ? 64 : gap - 1;
        if ((chz_frame_newest + 1) % 50000 == 0)
          $display(
              "acq-detect: frame %0d, cycle %0d, %0d confirmations, %0d duplicate events",
              chz_frame_newest + 1,
              cycle,
              confirmations,
              dups
          );
      end

      // Grant in two of four slots, data two cycles later
      slot <= slot + 1;
      chz_acq_ring_gnt <= acq_ring_req && !chz_acq_ring_gnt && !slot[0];
      grant_pipe <= {grant_pipe[0], chz_acq_ring_gnt};
      if (chz_acq_ring_gnt) begin
        grant_frame <= acq_ring_frame;
        grant_ch <= acq_ring_ch;
        grant_lost <= !((chz_frame_newest - acq_ring_frame) <= RING_DEPTH - 2);
      end
      chz_acq_ring_rvalid <= grant_pipe[0];
      chz_acq_ring_lost   <= grant_pipe[0] && grant_lost;
      if (grant_pipe[0])
        chz_acq_ring_rdata <= grant_lost ? 32'd0 : ring[(grant_frame%RING_DEPTH)*NUM_CH+grant_ch];

      ctx_conf_ready <= ($urandom % 100) < ready_percent;

      // Stop a run that has stalled for about sixteen sweeps
      if (chz_frame_tick || (acq_conf_valid && ctx_conf_ready)) progress_cycle <= cycle;
      if (cycle - progress_cycle > STALL_CYCLES) begin
        $display("acq-detect: watchdog, no frame or confirmation for %0d cycles after frame %0d",
                 STALL_CYCLES, chz_frame_newest);
        $display("0 passed, 1 failed");
        $fatal(1);
      end

      // Log confirmations
      if (acq_conf_valid && ctx_conf_ready) begin
        $fdisplay(log_file, "%0d %0d %0d %0d %0d", acq_conf_ch, acq_conf_tsync_frame,
                  acq_conf_tsync_frac, acq_conf_freq, acq_conf_metric);
        confirmations <= confirmations + 1;
      end
      if (acq_dup_evt) dups <= dups + 1;

      // Finish once the last frame is in and the unit has been idle for a while
      if (chz_frame_newest == frames - 1 && !dut.acq_busy && !acq_conf_valid) quiet <= quiet + 1;
      else quiet <= 0;
      if (quiet == 4096) begin
        $fclose(log_file);
        log_file = $fopen({dir, "/rtl.head"}, "w");
        $fdisplay(log_file, "%0d %0d", confirmations, dups);
        $fclose(log_file);
        $display("acq-detect: %0d frames in %0d cycles, %0d confirmations, %0d duplicate events",
                 frames, cycle, confirmations, dups);
        $finish;
      end
    end
  end

endmodule
