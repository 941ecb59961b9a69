// Reference model import check

module plk_model_dpi_tb;
  import plk_model_pkg::*;

  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string name);
    if (ok) begin
      passed++;
      $display("  pass  %s", name);
    end else begin
      failed++;
      $display("  FAIL  %s", name);
    end
  endtask

  initial begin
    int unsigned first;
    int length;

    $display("reference model over DPI-C");

    // Configure the default build
    check(plk_model_config(32, 64, 512, 512, 2048) == 0, "configure");

    // Draw the same sample twice
    plk_scene_clear(64'd5);
    plk_scene_noise(50.0);
    void'(plk_scene_burst(1, 0.0, 0.0, 0.0, 2000.0));
    first = plk_scene_sample(64'd1234);
    check(plk_scene_sample(64'd1234) == first, "scene sample repeats");

    // Read the prototype
    length = plk_coef_design(0);
    check(length == 384 && plk_coef(0) == plk_coef(383), "prototype over DPI-C");

    // Pass packed tokens through the rotator
    begin
      bit [204:0] token;
      bit [204:0] seen;
      void'(plk_model_config(32, 64, 512, 512, 2048));
      plk_chain_reset();
      token = '0;
      token[1:0] = 2'd1;
      token[7:2] = 6'd9;
      token[12:8] = 5'd3;
      token[44:13] = 32'd1000;
      token[45+:32] = 32'h1000_800C;
      void'(plk_stage_push_tok(0, token));
      void'(plk_stage_out_tok(0, 0, seen));
      check(seen == token, "START token passes the rotator unchanged");
      token[1:0] = 2'd2;
      token[44:13] = 32'd1001;
      token[204:45] = '0;
      token[45+:32] = 32'h0000_1000;
      void'(plk_stage_push_tok(0, token));
      void'(plk_stage_out_tok(0, 1, seen));
      check(
          seen[44:0] == token[44:0] && seen[45+32] && seen[45+:16] == 16'h1000 &&
                seen[61+:16] == 16'hfff3,
          "DATA token keeps its header and carries the mixed sample");
    end

    // Report an error text
    check(plk_model_config(3, 64, 512, 512, 2048) < 0 && plk_model_error() != "", "error text");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference model DPI-C check failed");
    $finish;
  end
endmodule
