// Record output unit testbench

module tb_out;

  parameter NUM_CH = 16;
  parameter NUM_CTX = 8;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter SEED = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "plk_params.vh"
  `include "plk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WATCHDOG = 3_000_000;
  localparam int CTX_FREE = 0;
  localparam int CTX_OPEN = 1;
  localparam int CTX_DONE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic llr_tok_valid = 1'b0;
  logic [TOK_W-1:0] llr_tok = '0;
  logic [63:0] m_axis_tdata;
  logic [7:0] m_axis_tkeep;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic m_axis_tready = 1'b0;
  logic out_free_valid;
  logic [ID_W-1:0] out_free_id;
  logic out_rec_evt;

  plk_out #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .llr_tok_valid(llr_tok_valid),
      .llr_tok(llr_tok),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tkeep(m_axis_tkeep),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .out_free_valid(out_free_valid),
      .out_free_id(out_free_id),
      .out_rec_evt(out_rec_evt)
  );

  always #5 clk = ~clk;

  // Scoreboard state
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  typedef struct {
    logic [63:0] words[$];
    int id;
  } record_t;

  int ctx_state[NUM_CTX];
  logic [7:0] ctx_llrs[NUM_CTX][$];
  logic [CHN_W-1:0] ctx_ch[NUM_CTX];
  logic [TOK_ARG_W-1:0] ctx_start_arg[NUM_CTX];
  record_t expected[$];
  int records_seen = 0;
  int beat_index = 0;
  int free_due = -1;
  int free_pending_id = -1;
  int tready_pct = 100;
  int reuse_id = -1;
  int idle_run = 0;
  int longest_idle = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic logic [TOK_W-1:0] make_tok(input int kind, input int id, input int ch,
                                                input logic [31:0] frame,
                                                input logic [TOK_ARG_W-1:0] arg);
    logic [TOK_W-1:0] tok;
    tok = '0;
    tok[TOK_TYPE_LSB+:TOK_TYPE_W] = kind[TOK_TYPE_W-1:0];
    tok[TOK_ID_LSB+:ID_W] = id[ID_W-1:0];
    tok[TOK_CH_LSB+:CHN_W] = ch[CHN_W-1:0];
    tok[TOK_FRAME_LSB+:FRAME_W] = frame;
    tok[TOK_ARG_LSB+:TOK_ARG_W] = arg;
    return tok;
  endfunction

  function automatic logic [TOK_ARG_W-1:0] rand_arg();
    logic [TOK_ARG_W-1:0] arg;
    for (int k = 0; k < TOK_ARG_W; k += 32) arg[k+:32] = $urandom;
    return arg;
  endfunction

  // Build the expected record from the tokens sent
  function automatic record_t make_record(input int id, input logic [TOK_ARG_W-1:0] close_arg);
    record_t rec;
    logic [TOK_ARG_W-1:0] sa;
    int count;
    logic [63:0] word;
    sa = ctx_start_arg[id];
    count = ctx_llrs[id].size();
    if (count > MAX_PAYLOAD) count = MAX_PAYLOAD;
    rec.id = id;
    word = '0;
    word[7:0] = 8'(ctx_ch[id]);
    word[15:8] = 8'(id);
    word[23:16] = close_arg[ARG_STATUS_LSB+:8];
    word[31:24] = sa[ARG_EPOCH_LSB+:8];
    word[47:32] = 16'(count);
    word[63:48] = close_arg[ARG_SNR_LSB+:16];
    rec.words.push_back(word);
    rec.words.push_back(close_arg[ARG_TS_LSB+:64]);
    rec.words.push_back({close_arg[ARG_REST_LSB+:32], close_arg[ARG_FEST_LSB+:32]});
    rec.words.push_back({sa[ARG_METRIC_LSB+:16], 8'd0, sa[ARG_TFRAC_LSB+:8], sa[ARG_TSYNC_LSB+:32]
                        });
    for (int w = 0; w < (count + 7) / 8; w++) begin
      word = '0;
      for (int b = 0; b < 8; b++) begin
        if (8 * w + b < count) word[8*b+:8] = ctx_llrs[id][8*w+b];
      end
      rec.words.push_back(word);
    end
    return rec;
  endfunction

  // Token senders, one token per cycle at most
  task automatic send(input logic [TOK_W-1:0] tok);
    llr_tok_valid <= 1'b1;
    llr_tok <= tok;
  endtask

  task automatic send_start(input int id);
    ctx_ch[id] = CHN_W'($urandom_range(0, NUM_CH - 1));
    ctx_start_arg[id] = rand_arg();
    ctx_llrs[id].delete();
    ctx_state[id] = CTX_OPEN;
    send(make_tok(TOK_START, id, ctx_ch[id], $urandom, ctx_start_arg[id]));
  endtask

  task automatic send_llr(input int id, input bit present);
    logic [TOK_ARG_W-1:0] arg;
    logic [7:0] value;
    arg = rand_arg();
    value = arg[ARG_LLR_LSB+:8];
    arg[ARG_PRESENT_BIT] = present;
    if (present) ctx_llrs[id].push_back(value);
    send(make_tok(TOK_DATA, id, ctx_ch[id], $urandom, arg));
  endtask

  task automatic send_close(input int id);
    logic [TOK_ARG_W-1:0] arg;
    arg = rand_arg();
    arg[ARG_STATUS_LSB+7] = 1'b0;
    expected.push_back(make_record(id, arg));
    ctx_state[id] = CTX_DONE;
    send(make_tok(TOK_CLOSE, id, ctx_ch[id], $urandom, arg));
  endtask

  // Output monitor
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (free_due == 0) begin
        check(out_free_valid && out_rec_evt, "free and record event one cycle after tlast");
        if (out_free_valid) begin
          check(int'(out_free_id) == free_pending_id, $sformatf(
                "freed id %0d, expected %0d", out_free_id, free_pending_id));
          ctx_state[free_pending_id] = CTX_FREE;
          reuse_id = free_pending_id;
        end
        free_due = -1;
      end else begin
        check(!out_free_valid && !out_rec_evt, "no free outside a record end");
      end

      // Idle cycles inside a record while the output is always ready
      if (tready_pct == 100 && beat_index > 0 && !(m_axis_tvalid && m_axis_tready)) begin
        idle_run++;
      end else if (m_axis_tvalid && m_axis_tready) begin
        if (idle_run > longest_idle) longest_idle = idle_run;
        idle_run = 0;
      end

      if (m_axis_tvalid && m_axis_tready) begin
        if (expected.size() == 0) begin
          check(0, "word with no record expected");
        end else begin
          record_t rec;
          int n;
          bit last;
          logic [7:0] keep;
          rec = expected[0];
          n = rec.words.size();
          last = (beat_index == n - 1);
          keep = 8'hFF;
          if (last && beat_index >= HDR_WORDS) begin
            int count;
            count = rec.words[0][47:32];
            if (count % 8 != 0) keep = 8'((1 << (count % 8)) - 1);
          end
          check(m_axis_tdata == rec.words[beat_index], $sformatf(
                "record of id %0d word %0d data %h, expected %h",
                rec.id,
                beat_index,
                m_axis_tdata,
                rec.words[beat_index]
                ));
          check(m_axis_tkeep == keep, $sformatf(
                "record of id %0d word %0d keep %h, expected %h",
                rec.id,
                beat_index,
                m_axis_tkeep,
                keep
                ));
          check(m_axis_tlast == last, $sformatf(
                "record of id %0d word %0d tlast %0d", rec.id, beat_index, m_axis_tlast));
          if (last) begin
            void'(expected.pop_front());
            beat_index = 0;
            records_seen++;
            free_due = 0;
            free_pending_id = rec.id;
            if (records_seen % 500 == 0) $display("  %0d records checked", records_seen);
          end else begin
            beat_index++;
          end
        end
      end
    end
  end

  // Random backpressure
  always @(negedge clk) begin
    m_axis_tready <= ($urandom_range(1, 100) <= tready_pct);
  end

  // Wait for one clock edge and clear the token
  task automatic tick();
    @(negedge clk);
    llr_tok_valid <= 1'b0;
  endtask

  task automatic drain(input int limit);
    int waited = 0;
    while ((expected.size() != 0 || free_due >= 0) && waited < limit) begin
      tick();
      waited++;
    end
    check(expected.size() == 0, "all records sent");
  endtask

  // One directed record of n LLRs
  task automatic directed(input int id, input int n);
    @(negedge clk);
    send_start(id);
    for (int k = 0; k < n; k++) begin
      tick();
      send_llr(id, 1'b1);
    end
    tick();
    send_close(id);
    tick();
    drain(10000);
    tick();
  endtask

  // Interleaved traffic on every context
  task automatic random_traffic(input int tokens, input int close_pct, input int long_id);
    for (int t = 0; t < tokens; t++) begin
      int id;
      tick();
      if (reuse_id >= 0 && ctx_state[reuse_id] == CTX_FREE && $urandom_range(0, 1)) begin
        send_start(reuse_id);
        reuse_id = -1;
        continue;
      end
      if ($urandom_range(0, 99) < 15) continue;
      if (long_id >= 0 && $urandom_range(0, 1)) id = long_id;
      else id = $urandom_range(0, NUM_CTX - 1);
      case (ctx_state[id])
        CTX_FREE: send_start(id);
        CTX_OPEN: begin
          if (id != long_id && $urandom_range(0, 999) < close_pct * 10) send_close(id);
          else send_llr(id, $urandom_range(0, 9) != 0);
        end
        default:  ;
      endcase
      if (t % 20000 == 0) $display("  %0d tokens sent, %0d records checked", t, records_seen);
    end
  endtask

  // Close every open context
  task automatic close_all();
    for (int id = 0; id < NUM_CTX; id++) begin
      if (ctx_state[id] == CTX_OPEN) begin
        tick();
        send_close(id);
      end
    end
    tick();
  endtask

  initial begin
    int seed;
    seed = SEED;
    void'($urandom(seed));
    for (int id = 0; id < NUM_CTX; id++) ctx_state[id] = CTX_FREE;
    $display("tb_out: NUM_CTX=%0d MAX_PAYLOAD=%0d seed %0d", NUM_CTX, MAX_PAYLOAD, SEED);
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    repeat (2) @(negedge clk);

    $display("directed records of 0, 1, 7, 8, 9 and 17 LLRs");
    directed(0, 0);
    directed(1, 1);
    directed(2, 7);
    directed(3, 8);
    directed(NUM_CTX - 1, 9);
    directed(0, 17);

    $display("record longer than the payload region");
    directed(1, MAX_PAYLOAD + 5);

    $display("interleaved records, output ready half the time");
    tready_pct = 50;
    random_traffic(60000, 3, -1);
    close_all();
    drain(200000);

    $display("closes during a long LLR stream, ids reused at once");
    tready_pct = 70;
    random_traffic(60000, 5, NUM_CTX - 1);
    close_all();
    drain(200000);

    $display("output stalled most of the time");
    tready_pct = 10;
    random_traffic(20000, 4, -1);
    close_all();
    drain(400000);

    $display("reset in the middle of a record, START in the first cycle after it");
    tready_pct = 30;
    random_traffic(3000, 4, -1);
    close_all();
    repeat (20) tick();
    @(negedge clk);
    rst_n <= 1'b0;
    llr_tok_valid <= 1'b0;
    expected.delete();
    beat_index = 0;
    free_due   = -1;
    reuse_id   = -1;
    for (int id = 0; id < NUM_CTX; id++) ctx_state[id] = CTX_FREE;
    repeat (4) begin
      @(posedge clk);
      check(!m_axis_tvalid && !out_free_valid && !out_rec_evt, "nothing offered in reset");
    end
    @(negedge clk);
    rst_n <= 1'b1;
    tready_pct = 100;
    send_start(2);
    for (int k = 0; k < 11; k++) begin
      tick();
      send_llr(2, 1'b1);
    end
    tick();
    send_close(2);
    tick();
    drain(10000);
    directed(0, 3);

    $display("tb_out: %0d records checked, longest idle run inside a record %0d cycles",
             records_seen, longest_idle);
    check(longest_idle <= 1, "at most one idle cycle inside a record with the output ready");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_out failed");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(WATCHDOG * 10);
    $display("watchdog expired at cycle %0d", cycle);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_out watchdog");
  end

endmodule
