// Acquisition FFT testbench

module tb_acq_fft;

  parameter NUM_CH = 32;
  parameter NUM_CTX = 64;
  parameter ACQ_N = 512;
  parameter CHIRP_N = 512;
  parameter MAX_PILOT_SPACING = 512;
  parameter MAX_PAYLOAD = 2048;
  parameter BLOCKS = 8;
  parameter STALL = 1;

  localparam AW = $clog2(ACQ_N);
  localparam TOTAL = BLOCKS * ACQ_N;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en;
  logic [35:0] in_data;
  logic [AW-1:0] in_index;
  logic [2:0] in_tag;
  wire [35:0] out_data;
  wire [AW-1:0] out_index;
  wire [2:0] out_tag;

  logic [35:0] stimulus[0:TOTAL-1];
  logic [35:0] expected[0:TOTAL-1];
  int fed;
  int seen;
  int passed;
  int failed;
  int cycles;

  plk_acq_fft #(
      .NUM_CH(NUM_CH),
      .NUM_CTX(NUM_CTX),
      .ACQ_N(ACQ_N),
      .CHIRP_N(CHIRP_N),
      .MAX_PILOT_SPACING(MAX_PILOT_SPACING),
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .TAG_W(3)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_data(in_data),
      .in_index(in_index),
      .in_tag(in_tag),
      .out_data(out_data),
      .out_index(out_index),
      .out_tag(out_tag)
  );

  always #1 clk = ~clk;

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    $readmemh({dir, "/fft_in.hex"}, stimulus);
    $readmemh({dir, "/fft_out.hex"}, expected);
    $display("fft: ACQ_N=%0d, %0d blocks, stalls at random", ACQ_N, BLOCKS);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  // Feed blocks with random stalls, then flush with untagged samples
  always @(posedge clk) begin
    if (!rst_n) begin
      fed <= 0;
      cycles <= 0;
      en <= 1'b0;
      in_data <= '0;
      in_index <= '0;
      in_tag <= '0;
    end else begin
      cycles <= cycles + 1;
      if (STALL == 0 || ($urandom % 4) != 0) begin
        en <= 1'b1;
        in_index <= fed[AW-1:0];
        if (fed < TOTAL) begin
          in_data <= stimulus[fed];
          in_tag  <= {1'b1, fed[AW], 1'b0};
        end else begin
          in_data <= '0;
          in_tag  <= '0;
        end
        fed <= fed + 1;
      end else begin
        en <= 1'b0;
      end
    end
  end

  // Compare every tagged output
  always @(posedge clk) begin
    if (!rst_n) begin
      seen   <= 0;
      passed <= 0;
      failed <= 0;
    end else if (en && out_tag[2]) begin
      if (out_data === expected[seen]) begin
        passed <= passed + 1;
      end else begin
        failed <= failed + 1;
        if (failed < 10)
          $display(
              "fft: mismatch at output %0d (index %0d): expected %09h, seen %09h",
              seen,
              out_index,
              expected[seen],
              out_data
          );
      end
      if (out_index != seen[AW-1:0]) begin
        failed <= failed + 1;
        $display("fft: output %0d carries index %0d", seen, out_index);
      end
      seen <= seen + 1;
      if ((seen + 1) % ACQ_N == 0) $display("fft: block %0d done", (seen + 1) / ACQ_N);
    end
    if (seen == TOTAL || cycles > 4 * TOTAL + 20000) begin
      if (seen != TOTAL) begin
        $display("fft: watchdog, %0d of %0d outputs seen", seen, TOTAL);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1);
      end
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) $fatal(1);
      $finish;
    end
  end

endmodule
