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

    // Report an error text
    check(plk_model_config(3, 64, 512, 512, 2048) < 0 && plk_model_error() != "", "error text");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference model DPI-C check failed");
    $finish;
  end
endmodule
