// Demodulation BER through plk_rot to plk_llr

module plk_chain_ber_tb;

  localparam int NUM_CTX = 64;
  localparam int MAX_PILOT_SPACING = 512;

  `include "plk_chain_wires.svh"

  import "DPI-C" function int chain_ber_setup(
    input real ebn0_db,
    input int symbols,
    input int slots,
    input longint seed,
    input int verbose,
    input int max_burst_errors
  );
  import "DPI-C" function void chain_ber_shape(
    input int rate_code,
    input int pilot_len,
    input int spacing,
    input int payload,
    input int stop,
    input int lock_bound,
    input int check_rate
  );
  import "DPI-C" function int chain_ber_issue(
    input longint cycle,
    output bit [TOK_W-1:0] tok
  );
  import "DPI-C" function void chain_ber_seen(
    input int stage,
    input longint cycle,
    input bit [TOK_W-1:0] tok
  );
  import "DPI-C" function void chain_ber_update(
    input longint cycle,
    input int id,
    input int unsigned frame,
    input int unsigned freq,
    input int unsigned rate
  );
  import "DPI-C" function void chain_ber_end(
    input longint cycle,
    input int id,
    input int unsigned frame,
    input int code
  );
  import "DPI-C" function int chain_ber_finish(input longint cycle);

  assign pil_in_valid = tim_tok_valid;
  assign pil_in_tok = tim_tok;

  `include "plk_chain_front.svh"
  `include "plk_chain_back.svh"

  longint cycle = 0;
  longint max_cycles = 64'd60_000_000;
  bit done = 1'b0;

  // Compare every stage output with the model as it leaves
  always @(posedge clk) begin
    if (rst_n) begin
      if (rot_tok_valid) chain_ber_seen(0, cycle, rot_tok);
      if (mf_tok_valid) chain_ber_seen(1, cycle, mf_tok);
      if (tim_tok_valid) chain_ber_seen(2, cycle, tim_tok);
      if (pil_tok_valid) chain_ber_seen(3, cycle, pil_tok);
      if (cpi_tok_valid) chain_ber_seen(4, cycle, cpi_tok);
      if (llr_tok_valid) chain_ber_seen(5, cycle, llr_tok);
      if (pil_upd_valid)
        chain_ber_update(cycle, int'(pil_upd_id), pil_upd_frame, pil_upd_freq, pil_upd_rate);
      if (pil_end_valid) chain_ber_end(cycle, int'(pil_end_id), pil_end_frame, int'(pil_end_code));
    end
  end

  // Issue the next token, as the context manager would, from the clock edge to keep one evaluation a cycle
  always @(posedge clk) begin
    bit [TOK_W-1:0] tok;
    int status;
    if (rst_n && !done) begin
      cycle <= cycle + 1;
      status = chain_ber_issue(cycle, tok);
      chz_tok_valid <= status == 1;
      chz_tok <= tok;
      if (status < 0) done <= 1'b1;
      if (cycle >= max_cycles) begin
        $display("  FAIL  watchdog of %0d cycles expired", max_cycles);
        $fatal(1, "plk_chain_ber_tb failed");
      end
    end
  end

  initial begin
    real ebn0_db;
    int symbols, slots, verbose, failed, max_burst_errors;
    int rate_code, pilot_len, spacing, payload, lock_bound;
    longint seed;
    if (!$value$plusargs("ebn0=%f", ebn0_db)) ebn0_db = 7.39;
    if (!$value$plusargs("symbols=%d", symbols)) symbols = 300000;
    if (!$value$plusargs("slots=%d", slots)) slots = 21;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd60_000_000;
    if (!$value$plusargs("max_burst_errors=%d", max_burst_errors)) max_burst_errors = -1;
    verbose = $test$plusargs("verbose") ? 1 : 0;
    if (!$value$plusargs("rate_code=%d", rate_code)) rate_code = 3;
    if (!$value$plusargs("pilot_len=%d", pilot_len)) pilot_len = 16;
    if (!$value$plusargs("spacing=%d", spacing)) spacing = 256;
    if (!$value$plusargs("payload=%d", payload)) payload = 2048;
    if (!$value$plusargs("lock_bound=%d", lock_bound)) lock_bound = 4;
    chain_ber_shape(rate_code, pilot_len, spacing, payload, $test$plusargs("stop") ? 1 : 0, lock_bound,
                    $test$plusargs("check_rate") ? 1 : 0);
    void'(chain_ber_setup(ebn0_db, symbols, slots, seed, verbose, max_burst_errors));
    chz_tok_valid = 1'b0;
    chz_tok = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (done);
    repeat (100) @(negedge clk);
    failed = chain_ber_finish(cycle);
    if (failed != 0) $fatal(1, "plk_chain_ber_tb failed");
    $finish;
  end

endmodule