// Ingest unit test

`timescale 1ns / 1ps

// Check tally
class tally;
  static int unsigned passed = 0;
  static int unsigned failed = 0;
  static longint cycles = 0;

  static function void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed <= 30) $display("  FAIL at cycle %0d: %s", cycles, what);
    end
  endfunction
endclass

module tb_plk_in;

  parameter int SEED = 1;

  localparam int DEPTH = 32;
  localparam int LIMIT = 24;
  localparam int NUM_CH = 32;
  localparam longint WATCHDOG = 3_000_000;

  logic clk = 1'b0;
  logic rst_n;
  logic [31:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [63:0] time_base;
  logic reg_dc_bypass;
  logic [3:0] reg_dc_shift;
  logic in_smp_valid;
  logic [31:0] in_smp_data;
  logic [63:0] in_smp_time;
  logic [7:0] in_smp_ovr_cnt;
  logic chz_smp_ready;
  logic in_ovr_evt;

  always #1.5 clk = ~clk;

  plk_in dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .time_base(time_base),
      .reg_dc_bypass(reg_dc_bypass),
      .reg_dc_shift(reg_dc_shift),
      .in_smp_valid(in_smp_valid),
      .in_smp_data(in_smp_data),
      .in_smp_time(in_smp_time),
      .in_smp_ovr_cnt(in_smp_ovr_cnt),
      .chz_smp_ready(chz_smp_ready),
      .in_ovr_evt(in_ovr_evt)
  );

  // Stimulus knobs
  int gap_max = 40;
  int ready_percent = 100;
  int dc_i = 0;
  int dc_q = 0;
  int amplitude = 2000;
  bit square = 1'b0;
  longint accepted = 0;
  longint delivered = 0;
  longint zeros_seen = 0;
  longint ovr_pulses = 0;

  // Free-running time base, started near the 64-bit wrap
  always @(posedge clk) time_base <= time_base + 64'd1;

  // Source holds each beat until it is accepted
  int gap = 0;
  always @(posedge clk) begin
    if (s_axis_tvalid && s_axis_tready) begin
      accepted++;
      s_axis_tvalid <= 1'b0;
      gap = (gap_max == 0) ? 0 : $urandom_range(0, gap_max);
    end
    if (!(s_axis_tvalid && !s_axis_tready)) begin
      if (gap == 0) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= next_sample();
      end else begin
        gap--;
        s_axis_tvalid <= 1'b0;
      end
    end
  end

  function automatic bit [31:0] next_sample();
    int i_value, q_value;
    if (square) begin
      i_value = ($urandom_range(0, 1) ? 32767 : -32768);
      q_value = ($urandom_range(0, 1) ? 32767 : -32768);
    end else begin
      i_value = dc_i + $signed($urandom_range(0, 2 * amplitude)) - amplitude;
      q_value = dc_q + $signed($urandom_range(0, 2 * amplitude)) - amplitude;
    end
    return {clamp(q_value), clamp(i_value)};
  endfunction

  function automatic bit [15:0] clamp(longint value);
    if (value > 32767) return 16'h7FFF;
    if (value < -32768) return 16'h8000;
    return 16'(value);
  endfunction

  // Filter bank stand-in
  always @(posedge clk) chz_smp_ready <= ($urandom_range(0, 99) < ready_percent);

  // Reference model of the ingest path
  typedef struct packed {
    bit [31:0] data;
    bit [63:0] time_value;
    bit zero;
    bit late;
  } entry_t;

  entry_t m_fifo[$];
  bit m_ready;
  bit m_s1_valid;
  bit [31:0] m_s1_data;
  bit [63:0] m_s1_time;
  longint m_acc_i, m_acc_q;
  int m_pending;
  int m_position;
  entry_t m_pend[$];
  int m_run_ends;
  bit [63:0] m_run_time;
  int m_wpos;
  bit [7:0] m_ovr_out;
  longint m_lost;
  int max_pending = 0;

  int late_ends_checked = 0;

  // Zero for the sample lost in this cycle. The first 16 frame ends of a run of lost samples keep
  // their own arrival time, and later ones take the 16th's.
  function automatic entry_t lost_entry(int position);
    entry_t zero = '{data: 0, time_value: m_s1_time, zero: 1, late: 0};
    if (position != NUM_CH / 2 - 1) return zero;
    m_run_ends++;
    if (m_run_ends <= 16) m_run_time = m_s1_time;
    zero.time_value = m_run_time;
    zero.late = m_run_ends > 16;
    return zero;
  endfunction

  // One DC loop step for one component, returning the output and the new accumulator
  function automatic bit [79:0] dc_step(input longint acc, input bit [15:0] x, input int shift);
    longint estimate, difference;
    estimate   = acc >>> shift;
    difference = longint'($signed(x)) - estimate;
    return {clamp(difference), acc + difference};
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_fifo.delete();
      m_position = 0;
      m_ready = 0;
      m_s1_valid = 0;
      m_acc_i = 0;
      m_acc_q = 0;
      m_pending = 0;
      m_ovr_out = 0;
      m_pend.delete();
      m_run_ends = 0;
      m_wpos = 0;
    end else begin
      entry_t head, fresh;
      bit write;
      int occupancy;
      occupancy = m_fifo.size();
      write = 0;

      // Pop the head the filter bank took
      if (in_smp_valid && chz_smp_ready && m_fifo.size() != 0) begin
        head = m_fifo.pop_front();
        if (head.late && m_position == NUM_CH / 2 - 1) late_ends_checked++;
        m_ovr_out += 8'(head.zero);
        delivered++;
        m_position = (m_position + 1) % (NUM_CH / 2);
        if (head.zero) zeros_seen++;
      end

      // Place the registered sample, a reserve zero or a pending zero
      if (m_pending != 0) begin
        int position;
        position = (m_wpos + m_pending) % (NUM_CH / 2);
        if (occupancy != DEPTH) begin
          fresh = m_pend.pop_front();
          write = 1;
          m_pending--;
        end
        if (m_s1_valid) begin
          m_lost++;
          m_pending++;
          m_pend.push_back(lost_entry(position));
        end
      end else if (m_s1_valid) begin
        if (occupancy < LIMIT) begin
          bit [15:0] y_i, y_q;
          if (reg_dc_bypass) begin
            y_i = m_s1_data[15:0];
            y_q = m_s1_data[31:16];
          end else begin
            {y_i, m_acc_i} = dc_step(m_acc_i, m_s1_data[15:0], int'(reg_dc_shift));
            {y_q, m_acc_q} = dc_step(m_acc_q, m_s1_data[31:16], int'(reg_dc_shift));
            tally::check(m_acc_i < 64'sh8000_0000 && m_acc_i >= -64'sh8000_0000,
                         "DC accumulator stays within 32 bits");
          end
          fresh = '{data: {y_q, y_i}, time_value: m_s1_time, zero: 0, late: 0};
          write = 1;
          m_run_ends = 0;
        end else if (occupancy != DEPTH) begin
          fresh = lost_entry(m_wpos);
          write = 1;
          m_lost++;
        end else begin
          m_lost++;
          m_pending = 1;
          m_pend.push_back(lost_entry(m_wpos));
        end
      end
      if (write) begin
        m_fifo.push_back(fresh);
        m_wpos = (m_wpos + 1) % (NUM_CH / 2);
      end
      if (m_pending > max_pending) max_pending = m_pending;
      if (reg_dc_bypass) begin
        m_acc_i = 0;
        m_acc_q = 0;
      end

      // Register the beat accepted in this cycle
      m_s1_valid = s_axis_tvalid && m_ready;
      m_s1_data = s_axis_tdata;
      m_s1_time = time_base;
      m_ready = 1;
    end
  end

  // Compare the outputs in every cycle
  always @(negedge clk) begin
    tally::cycles++;
    if (tally::cycles > WATCHDOG) begin
      $display("watchdog expired");
      $display("%0d passed, %0d failed", tally::passed, tally::failed + 1);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      tally::check(s_axis_tready === 1'b0 && in_smp_valid === 1'b0, "ports closed in reset");
    end else begin
      tally::check(s_axis_tready === m_ready, $sformatf(
                   "tready %b, model %b", s_axis_tready, m_ready));
      tally::check(in_smp_valid === (m_fifo.size() != 0), $sformatf(
                   "in_smp_valid %b, model holds %0d", in_smp_valid, m_fifo.size()));
      if (in_smp_valid && m_fifo.size() != 0) begin
        entry_t head;
        head = m_fifo[0];
        tally::check(
            in_smp_data === head.data &&
            (m_position != NUM_CH / 2 - 1 || in_smp_time === head.time_value)
                     && in_smp_ovr_cnt === m_ovr_out + 8'(head.zero),
            $sformatf(
            "head %h time %h count %0d, model %h time %h count %0d",
            in_smp_data,
            in_smp_time,
            in_smp_ovr_cnt,
            head.data,
            head.time_value,
            m_ovr_out + 8'(head.zero)
            ));
      end
    end
  end

  always @(posedge clk) if (rst_n && in_ovr_evt) ovr_pulses++;

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  // Let the FIFO drain with the source idle
  task automatic drain();
    int saved_gap, saved_ready;
    saved_gap = gap_max;
    saved_ready = ready_percent;
    gap_max = 1_000_000;
    gap = 1_000_000;
    ready_percent = 100;
    run(200);
    tally::check(m_fifo.size() == 0 && m_pending == 0, "FIFO drains");
    gap_max = saved_gap;
    gap = 0;
    ready_percent = saved_ready;
  endtask

  task automatic report(string phase);
    $display("  %s: %0d accepted, %0d delivered, %0d zeros, %0d lost, %0d passed, %0d failed",
             phase, accepted, delivered, zeros_seen, m_lost, tally::passed, tally::failed);
  endtask

  initial begin
    void'($urandom(SEED));
    rst_n = 1'b1;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = 32'd0;
    time_base = 64'hFFFF_FFFF_FFF0_0000;
    reg_dc_bypass = 1'b0;
    reg_dc_shift = 4'd10;
    chz_smp_ready = 1'b1;
    m_lost = 0;
    $display("plk_in unit test, seed %0d", SEED);
    #1 rst_n = 1'b0;

    // Reset, with a beat waiting in the first cycle after it
    $display("reset and tready");
    gap_max = 0;
    run(5);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    tally::check(s_axis_tready === 1'b0, "tready low until the first edge after reset");
    @(negedge clk);
    tally::check(s_axis_tready === 1'b1, "tready high after the first edge");
    gap_max = 40;
    run(2000);
    report("reset");

    // DC removal over the shift range
    $display("DC removal");
    for (int shift = 4; shift <= 15; shift++) begin
      reg_dc_shift = 4'(shift);
      dc_i = $urandom_range(0, 20000) - 10000;
      dc_q = $urandom_range(0, 20000) - 10000;
      amplitude = $urandom_range(10, 8000);
      gap_max = $urandom_range(0, 40);
      run(3000);
    end
    report("shift sweep");

    // Bypass and shift changes under traffic
    $display("bypass and shift changes");
    for (int i = 0; i < 40; i++) begin
      reg_dc_bypass = $urandom_range(0, 3) == 0;
      reg_dc_shift = 4'($urandom_range(4, 15));
      dc_i = $urandom_range(0, 60000) - 30000;
      gap_max = $urandom_range(0, 8);
      run($urandom_range(20, 400));
    end
    reg_dc_bypass = 1'b0;
    report("bypass");

    // Saturation with full-scale input and a settled offset
    $display("saturation");
    reg_dc_shift = 4'd4;
    dc_i = 30000;
    dc_q = -30000;
    amplitude = 100;
    gap_max = 2;
    run(2000);
    square = 1'b1;
    run(3000);
    square = 1'b0;
    amplitude = 2000;
    report("saturation");

    // Backpressure from the filter bank
    $display("backpressure");
    reg_dc_shift = 4'd8;
    for (int i = 0; i < 10; i++) begin
      ready_percent = $urandom_range(20, 90);
      gap_max = $urandom_range(0, 6);
      run(2000);
    end
    ready_percent = 100;
    drain();
    report("backpressure");

    // Overruns, reserve zeros and pending zeros
    $display("overrun and zero insertion");
    for (int i = 0; i < 6; i++) begin
      ready_percent = 0;
      gap_max = (i < 3) ? 0 : 3;
      run($urandom_range(60, 600));
      ready_percent = $urandom_range(30, 100);
      gap_max = 40;
      run(3000);
      drain();
    end
    report("overrun");
    tally::check(zeros_seen == m_lost, $sformatf(
                 "%0d zeros for %0d lost samples", zeros_seen, m_lost));
    tally::check(ovr_pulses == m_lost, $sformatf(
                 "%0d in_ovr_evt pulses for %0d lost samples", ovr_pulses, m_lost));
    tally::check(delivered == accepted, $sformatf(
                 "%0d samples delivered for %0d accepted", delivered, accepted));
    tally::check(m_lost > 0 && max_pending > 1, $sformatf(
                 "overruns occurred, up to %0d zeros pending", max_pending));

    // Runs of lost samples with many more than 16 frame ends, each started after a normal sample
    $display("long runs of lost samples");
    for (int i = 0; i < 3; i++) begin
      ready_percent = 0;
      gap_max = 0;
      run(1200 + 200 * i);
      ready_percent = 100;
      gap_max = 3;
      while (m_pending != 0 || m_fifo.size() >= LIMIT) run(1);
      run(20 + 30 * i);
    end
    ready_percent = 100;
    gap_max = 40;
    run(3000);
    drain();
    report("long runs");
    tally::check(late_ends_checked > 0, $sformatf(
                 "%0d frame ends past the 16th of their run checked", late_ends_checked));

    // Reset in the middle of traffic
    $display("reset under traffic");
    for (int i = 0; i < 8; i++) begin
      ready_percent = $urandom_range(0, 100);
      gap_max = $urandom_range(0, 5);
      run($urandom_range(10, 300));
      #0.7 rst_n = 1'b0;
      run($urandom_range(1, 3));
      @(negedge clk);
      rst_n = 1'b1;
      run(200);
    end
    ready_percent = 100;
    gap_max = 40;
    drain();
    report("reset");

    $display("%0d passed, %0d failed", tally::passed, tally::failed);
    if (tally::failed != 0) $fatal(1, "plk_in unit test failed");
    $finish;
  end

endmodule
