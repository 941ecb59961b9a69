// Constant table test

module tb_tables;

  reg  [10:0] rec_index;
  wire [21:0] rec_value;
  reg  [ 7:0] recip_index;
  wire [ 9:0] recip_value;
  reg  [ 5:0] log_index;
  wire [ 9:0] log_value;

  plk_pil_rec u_rec (
      .index(rec_index),
      .value(rec_value)
  );

  plk_llr_recip u_recip (
      .index(recip_index),
      .value(recip_value)
  );

  plk_llr_log u_log (
      .index(log_index),
      .value(log_value)
  );

  integer failed = 0;
  integer checked = 0;
  integer index;
  longint expected;

  task automatic check(input string name, input integer entry, input longint seen,
                       input longint want);
    checked = checked + 1;
    if (seen != want) begin
      failed = failed + 1;
      if (failed <= 20) $display("  FAIL  %s[%0d] is %0d, expected %0d", name, entry, seen, want);
    end
  endtask

  initial begin
    // Sweep the spacing reciprocals, REC[D] = round(2^21 / D) for D = 1 to 1056
    $display("tables: spacing reciprocals");
    for (index = 0; index < 2048; index = index + 1) begin
      rec_index = index[10:0];
      #1;
      if (index >= 1 && index <= 1056) begin
        expected = ((64'd1 << 22) + index) / (2 * index);
        check("REC", index, rec_value, expected);
      end
    end

    // Sweep the noise reciprocals, RECIP[i] = round(2^17 / (256 + i))
    $display("tables: noise reciprocals");
    for (index = 0; index < 256; index = index + 1) begin
      recip_index = index[7:0];
      #1;
      expected = ((64'd1 << 18) + 256 + index) / (2 * (256 + index));
      check("RECIP", index, recip_value, expected);
    end

    // Sweep the decibel mantissas, LOGT[f] = round(2560 log10(1 + f / 64))
    $display("tables: decibel mantissas");
    for (index = 0; index < 64; index = index + 1) begin
      log_index = index[5:0];
      #1;
      expected = longint'($floor(2560.0 * $log10(1.0 + index / 64.0) + 0.5));
      check("LOGT", index, log_value, expected);
    end

    $display("tables: %0d entries checked", checked);
    $display("%0d passed, %0d failed", failed == 0 ? 1 : 0, failed == 0 ? 0 : 1);
    if (failed != 0) $fatal(1, "%0d table entries differ", failed);
    $finish;
  end

endmodule
