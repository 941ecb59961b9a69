// Round and saturate to one rail

module plk_chz_round (
    value_in,
    value_out
);

  parameter IN_W = 36;
  parameter SHIFT = 15;
  parameter OUT_W = 16;

  localparam SHIFTED_W = IN_W - SHIFT + 1;
  localparam [IN_W:0] HALF = {{IN_W{1'b0}}, 1'b1} << (SHIFT - 1);

  input [IN_W-1:0] value_in;
  output [OUT_W-1:0] value_out;

  /* verilator lint_off UNUSEDSIGNAL */
  // The fraction bits below the output LSB are dropped by design
  wire signed [IN_W:0] chz_round_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SHIFTED_W-1:0] chz_round_shifted;
  wire chz_round_high;
  wire chz_round_low;

  // Add half an output LSB, then drop the fraction
  assign chz_round_sum = $signed({value_in[IN_W-1], value_in}) + $signed(HALF);
  assign chz_round_shifted = chz_round_sum[IN_W:SHIFT];

  // Clamp to the 16-bit range
  assign chz_round_high = !chz_round_shifted[SHIFTED_W-1] &&
      (chz_round_shifted[SHIFTED_W-2:OUT_W-1] != {(SHIFTED_W - OUT_W) {1'b0}});
  assign chz_round_low = chz_round_shifted[SHIFTED_W-1] &&
      (chz_round_shifted[SHIFTED_W-2:OUT_W-1] != {(SHIFTED_W - OUT_W) {1'b1}});
  assign value_out = chz_round_high ? {1'b0, {(OUT_W - 1) {1'b1}}} :
      chz_round_low ? {1'b1, {(OUT_W - 1) {1'b0}}} : chz_round_shifted[OUT_W-1:0];

endmodule
