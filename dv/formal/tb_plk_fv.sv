// Random run of the proof harnesses

module tb_plk_fv;

  parameter NUM_CH = 2;
  parameter NUM_CTX = 4;
  parameter ACQ_N = 16;
  parameter CHIRP_N = 4;
  parameter MAX_PILOT_SPACING = 128;
  parameter MAX_PAYLOAD = 16;
  parameter SEED = 1;
  parameter PHASE_CYCLES = 40000;

  localparam NUM_PHASES = 4;
  localparam WATCHDOG = NUM_PHASES * PHASE_CYCLES + 1000;

  reg clk;
  reg rst_n;
  integer cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  // Register file stimulus
  reg reg_start;
  reg [2:0] reg_pick;
  reg reg_ch;
  reg reg_write;
  reg reg_full_strb;
  reg [3:0] reg_strb;
  reg [15:0] reg_addr;
  reg [31:0] reg_data;
  reg reg_tick;
  reg reg_snap_req;
  reg reg_snap_ch;
  reg reg_snap_near;
  reg [31:0] reg_snap_frame;
  reg reg_swap_pending;
  reg [7:0] reg_swap_cnt;

  plk_fv_reg #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_reg_h (
      .clk(clk),
      .rst_n(rst_n),
      .any_start(reg_start),
      .any_pick(reg_pick),
      .any_ch(reg_ch),
      .any_write(reg_write),
      .any_full_strb(reg_full_strb),
      .any_strb(reg_strb),
      .any_addr(reg_addr),
      .any_data(reg_data),
      .any_tick(reg_tick),
      .any_snap_req(reg_snap_req),
      .any_snap_ch(reg_snap_ch),
      .any_snap_near(reg_snap_near),
      .any_snap_frame(reg_snap_frame),
      .any_swap_pending(reg_swap_pending),
      .any_swap_cnt(reg_swap_cnt)
  );

  // Context manager stimulus
  reg ctx_conf_valid;
  reg ctx_conf_ch;
  reg [31:0] ctx_conf_frame;
  reg [1:0] ctx_snap_rate;
  reg ctx_tick;
  reg [31:0] ctx_frame_start;
  reg ctx_tok_ready;
  reg ctx_lost_valid;
  reg [5:0] ctx_lost_id;
  reg [31:0] ctx_lost_frame;
  reg ctx_end_valid;
  reg [5:0] ctx_end_id;
  reg [31:0] ctx_end_frame;
  reg [1:0] ctx_end_code;
  reg [NUM_CH-1:0] ctx_disable;
  reg ctx_present;
  reg ctx_ready;
  reg ctx_free_valid;
  reg [5:0] ctx_free_id;

  plk_fv_ctx #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_ctx_h (
      .clk(clk),
      .rst_n(rst_n),
      .any_conf_valid(ctx_conf_valid),
      .any_conf_ch(ctx_conf_ch),
      .any_conf_frame(ctx_conf_frame),
      .any_snap_rate(ctx_snap_rate),
      .any_tick(ctx_tick),
      .any_frame_start(ctx_frame_start),
      .any_tok_ready(ctx_tok_ready),
      .any_lost_valid(ctx_lost_valid),
      .any_lost_id(ctx_lost_id),
      .any_lost_frame(ctx_lost_frame),
      .any_end_valid(ctx_end_valid),
      .any_end_id(ctx_end_id),
      .any_end_frame(ctx_end_frame),
      .any_end_code(ctx_end_code),
      .any_disable(ctx_disable),
      .any_present(ctx_present),
      .any_ready(ctx_ready),
      .any_free_valid(ctx_free_valid),
      .any_free_id(ctx_free_id)
  );

  // Record output stimulus
  reg out_valid;
  reg [1:0] out_type;
  reg [1:0] out_id;
  reg out_present;
  reg [7:0] out_llr;
  reg [4:0] out_ch;
  reg [31:0] out_frame;
  reg out_ready;

  plk_fv_out #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) u_out_h (
      .clk(clk),
      .rst_n(rst_n),
      .any_valid(out_valid),
      .any_type(out_type),
      .any_id(out_id[1:0]),
      .any_present(out_present),
      .any_llr(out_llr),
      .any_ch(out_ch),
      .any_frame(out_frame),
      .any_ready(out_ready)
  );

  // Stimulus mix of the current phase
  integer phase = 0;
  integer ready_pct;
  integer conf_pct;
  integer end_pct;
  integer disable_pct;
  bit aim_reports = 1'b0;
  bit aim_restarts = 1'b0;

  function automatic bit chance(input integer pct);
    chance = ($urandom % 100) < pct;
  endfunction

  function automatic [31:0] near_frame(input [31:0] base);
    near_frame = base + 32'($urandom % 80) - 32'd40;
  endfunction

  // Name any id, or one past the last, in an end or loss report
  function automatic [6:0] end_report(input integer pct);
    reg [5:0] id;
    id = 6'($urandom % (NUM_CTX + 1));
    end_report = {chance(pct), id};
  endfunction

  // Draw every raw input away from the clock edge
  always @(negedge clk) begin
    reg_start <= chance(60);
    reg_pick <= 3'($urandom);
    reg_ch <= 1'($urandom);
    reg_write <= chance(80);
    reg_full_strb <= chance(95);
    reg_strb <= 4'($urandom);
    reg_addr <= 16'($urandom);
    reg_data <= $urandom;
    reg_tick <= chance(30);
    reg_snap_req <= chance(20);
    reg_snap_ch <= 1'($urandom);
    reg_snap_near <= chance(80);
    reg_snap_frame <= $urandom;
    reg_swap_pending <= chance(10);
    reg_swap_cnt <= 8'($urandom);

    ctx_conf_valid <= chance(conf_pct);
    ctx_conf_ch <= 1'($urandom);
    ctx_conf_frame <= near_frame(u_ctx_h.newest_q);
    ctx_snap_rate <= 2'($urandom);
    ctx_tick <= chance(12);
    ctx_frame_start <= (phase == 1) ? 32'hFFFF_FFF0 : $urandom;
    ctx_tok_ready <= chance(ready_pct);
    {ctx_lost_valid, ctx_lost_id} <= end_report(1);
    ctx_lost_frame <= near_frame(u_ctx_h.newest_q);
    {ctx_end_valid, ctx_end_id} <= end_report(end_pct);
    ctx_end_frame <= near_frame(u_ctx_h.newest_q);

    // Aim reports at the context that was just granted, so that its token is cancelled
    if (aim_reports && u_ctx_h.u_ctx.ctx_gnt_q) begin
      if (!u_ctx_h.u_ctx.ctx_end_valid_flat[u_ctx_h.u_ctx.ctx_gnt_id_q]) begin
        ctx_end_valid <= 1'b1;
        ctx_end_id <= 6'(u_ctx_h.u_ctx.ctx_gnt_id_q);
        ctx_end_frame <= u_ctx_h.newest_q + 32'd1000;
        ctx_lost_valid <= 1'b0;
      end else if (!u_ctx_h.u_ctx.ctx_lost_flat[u_ctx_h.u_ctx.ctx_gnt_id_q]) begin
        ctx_lost_valid <= 1'b1;
        ctx_lost_id <= 6'(u_ctx_h.u_ctx.ctx_gnt_id_q);
        ctx_lost_frame <= u_ctx_h.newest_q;
        ctx_end_valid <= 1'b0;
      end
    end
    ctx_end_code <= 2'($urandom % 3);
    ctx_disable <= chance(disable_pct) ? NUM_CH'($urandom) : {NUM_CH{1'b0}};
    ctx_present <= chance(70);
    ctx_ready <= chance(ready_pct);
    ctx_free_valid <= chance(5);
    ctx_free_id <= 6'($urandom % (NUM_CTX + 1));

    // Restart contexts as fast as the ports allow. Every id is confirmed aborted with its first
    // frame ahead of the newest, so it closes at its revisit time, and its record leaves at once.
    if (aim_restarts) begin
      ctx_conf_valid <= 1'b1;
      ctx_conf_frame <= u_ctx_h.newest_q + 32'd1000;
      ctx_disable <= {NUM_CH{1'b1}};
      ctx_ready <= 1'b1;
    end

    out_valid <= chance(85);
    out_type <= chance(60) ? 2'd2 : 2'($urandom);
    out_id <= 2'($urandom);
    out_present <= chance(80);
    out_llr <= 8'($urandom);
    out_ch <= 5'($urandom);
    out_frame <= $urandom;
    out_ready <= chance(ready_pct);
  end

  // Count what the run reached
  integer commits;
  integer refusals;
  integer snapshots_prev;
  integer starts;
  integer closes;
  integer drops;
  integer ctx_records;
  integer out_records;
  integer token_wait_peak;
  integer close_wait_peak;
  integer closes_timed;
  integer closes_exempt;
  integer start_wait_peak;
  integer overtaken_peak;
  integer word_gap_peak;
  integer record_wait_peak;
  integer records_timed;

  always @(posedge clk) begin
    if (cycle == 0) begin
      commits <= 0;
      refusals <= 0;
      snapshots_prev <= 0;
      starts <= 0;
      closes <= 0;
      drops <= 0;
      ctx_records <= 0;
      out_records <= 0;
      token_wait_peak <= 0;
      close_wait_peak <= 0;
      closes_timed <= 0;
      closes_exempt <= 0;
      start_wait_peak <= 0;
      overtaken_peak <= 0;
      word_gap_peak <= 0;
      record_wait_peak <= 0;
      records_timed <= 0;
    end else if (rst_n) begin
      if (|u_reg_h.u_reg.u_reg_props.move_q) commits <= commits + 1;
      if (u_reg_h.u_reg.pslverr && u_reg_h.u_reg.u_reg_props.commit_q) refusals <= refusals + 1;
      if (u_reg_h.any_snap_req && !u_reg_h.u_reg.u_reg_props.snap_use_cur) begin
        snapshots_prev <= snapshots_prev + 1;
      end
      if (u_ctx_h.ctx_tok_valid && u_ctx_h.any_tok_ready) begin
        if (u_ctx_h.ctx_tok[1:0] == 2'd1) starts <= starts + 1;
        if (u_ctx_h.ctx_tok[1:0] == 2'd3) closes <= closes + 1;
      end
      if (u_ctx_h.ctx_drop_evt) drops <= drops + 1;
      if (u_ctx_h.out_free_valid) ctx_records <= ctx_records + 1;
      if (u_out_h.out_free_valid) out_records <= out_records + 1;
      for (int id = 0; id < NUM_CTX; id++) begin
        if (int'(u_ctx_h.u_ctx.u_ctx_props.token_wait_q[id]) > token_wait_peak) begin
          token_wait_peak <= int'(u_ctx_h.u_ctx.u_ctx_props.token_wait_q[id]);
        end
        if (int'(u_ctx_h.u_ctx.u_ctx_props.close_wait_q[id]) > close_wait_peak) begin
          close_wait_peak <= int'(u_ctx_h.u_ctx.u_ctx_props.close_wait_q[id]);
        end
      end
      for (int id = 0; id < NUM_CTX; id++) begin
        if (int'(u_ctx_h.overtaken_flat[3*id+:3]) > overtaken_peak) begin
          overtaken_peak <= int'(u_ctx_h.overtaken_flat[3*id+:3]);
        end
      end
      if (!u_ctx_h.u_ctx.u_ctx_props.start_exempt_q &&
          int'(u_ctx_h.u_ctx.u_ctx_props.start_wait_q) > start_wait_peak) begin
        start_wait_peak <= int'(u_ctx_h.u_ctx.u_ctx_props.start_wait_q);
      end
      if (u_ctx_h.ctx_tok_valid && u_ctx_h.any_tok_ready && u_ctx_h.ctx_tok[1:0] == 2'd3) begin
        if (u_ctx_h.u_ctx.u_ctx_props.exempt_run_q[u_ctx_h.ctx_tok[3:2]]) begin
          closes_exempt <= closes_exempt + 1;
        end else begin
          closes_timed <= closes_timed + 1;
        end
      end
      if (!u_out_h.u_out.u_out_props.gap_exempt_q && int'(u_out_h.u_out.u_out_props.gap_q) > word_gap_peak) begin
        word_gap_peak <= int'(u_out_h.u_out.u_out_props.gap_q);
      end
      for (int id = 0; id < NUM_CTX; id++) begin
        if (u_out_h.u_out.u_out_props.record_open_q[id] &&
            !u_out_h.u_out.u_out_props.record_exempt_q[id] &&
            int'(u_out_h.u_out.u_out_props.record_wait_q[id]) > record_wait_peak) begin
          record_wait_peak <= int'(u_out_h.u_out.u_out_props.record_wait_q[id]);
        end
      end
      if (u_out_h.out_free_valid && !u_out_h.u_out.u_out_props.record_exempt_q[u_out_h.out_free_id[1:0]]) begin
        records_timed <= records_timed + 1;
      end
    end
  end

  // Waits counted without saturation
  integer token_run[NUM_CTX];
  integer close_run[NUM_CTX];
  integer token_run_peak = 0;
  integer close_run_peak = 0;

  always @(posedge clk) begin
    for (int id = 0; id < NUM_CTX; id++) begin
      if (!rst_n || (u_ctx_h.ctx_tok_valid && u_ctx_h.any_tok_ready && u_ctx_h.ctx_tok[3:2] == 2'(id))) begin
        token_run[id] <= 0;
        close_run[id] <= 0;
      end else begin
        token_run[id] <= u_ctx_h.u_ctx.u_ctx_props.wants[id] ? token_run[id] + 1 : 0;
        close_run[id] <= u_ctx_h.u_ctx.u_ctx_props.close_due[id] ? close_run[id] + 1 : 0;
        if (token_run[id] > token_run_peak) token_run_peak <= token_run[id];
        if (close_run[id] > close_run_peak) close_run_peak <= close_run[id];
      end
    end
  end

  // Rounds charged to one wait, against the bound that the progress proof derives
  integer rounds_peak[NUM_CTX];
  genvar wait_id;

  for (wait_id = 0; wait_id < NUM_CTX; wait_id = wait_id + 1) begin : g_rounds
    always @(posedge clk) begin
      if (cycle == 0) rounds_peak[wait_id] <= 0;
      else if (rst_n && int'(u_ctx_h.g_wait[wait_id].rounds) > rounds_peak[wait_id]) begin
        rounds_peak[wait_id] <= int'(u_ctx_h.g_wait[wait_id].rounds);
      end
    end
  end

  function automatic integer most_rounds();
    most_rounds = 0;
    for (int id = 0; id < NUM_CTX; id++) begin
      if (rounds_peak[id] > most_rounds) most_rounds = rounds_peak[id];
    end
  endfunction

  // Run the phases
  integer passed = 0;
  integer failed = 0;
  integer starts_mark;
  integer closes_mark;
  integer records_mark;

  initial begin
    rst_n = 1'b0;
    void'($urandom(SEED));
    aim_reports = $test$plusargs("aim_reports");
    aim_restarts = $test$plusargs("aim_restarts");
    $display("formal-sim: %0d phases of %0d cycles", NUM_PHASES, PHASE_CYCLES);
    for (phase = 0; phase < NUM_PHASES; phase = phase + 1) begin
      ready_pct = (phase == 2) ? 15 : 70;
      conf_pct = (phase == 3) ? 30 : 4;
      end_pct = (phase == 3) ? 10 : 2;
      disable_pct = (phase == 0) ? 0 : 1;

      // Reset, then run with one reset in the middle
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      starts_mark  = starts;
      closes_mark  = closes;
      records_mark = out_records;
      #0.5 rst_n = 1'b1;
      repeat (PHASE_CYCLES / 2) @(posedge clk);
      #0.5 rst_n = 1'b0;
      @(posedge clk);
      #0.5 rst_n = 1'b1;
      repeat (PHASE_CYCLES / 2) @(posedge clk);

      if (starts > starts_mark && closes > closes_mark && out_records > records_mark) begin
        passed = passed + 1;
        $display("formal-sim: phase %0d passed, %0d starts, %0d closes, %0d records", phase,
                 starts - starts_mark, closes - closes_mark, out_records - records_mark);
      end else begin
        failed = failed + 1;
        $display("formal-sim: phase %0d FAILED, no progress (%0d starts, %0d closes, %0d records)",
                 phase, starts - starts_mark, closes - closes_mark, out_records - records_mark);
      end
    end

    $display("formal-sim: %0d commits, %0d refused, %0d snapshots from the previous bank", commits,
             refusals, snapshots_prev);
    $display("formal-sim: %0d drops, %0d records through the context manager", drops, ctx_records);
    $display(
        "formal-sim: %0d CLOSEs timed, %0d exempt, longest token wait %0d, longest close wait %0d",
        closes_timed, closes_exempt, token_wait_peak, close_wait_peak);
    $display("formal-sim: longest wait for a START %0d, most grants to others while eligible %0d",
             start_wait_peak, overtaken_peak);
    $display("formal-sim: %0d records timed, longest word gap %0d, longest record wait %0d",
             records_timed, word_gap_peak, record_wait_peak);
    $display("formal-sim: longest token and close wait without saturation %0d and %0d",
             token_run_peak, close_run_peak);
    $display("formal-sim: most rounds charged to one token wait %0d of %0d", most_rounds(),
             u_ctx_h.u_ctx.u_ctx_props.ROUND_MAX);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "formal-sim: failed");
    $finish;
  end

  // Stop a run that hangs
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "formal-sim: watchdog expired at cycle %0d", cycle);
  end

endmodule
