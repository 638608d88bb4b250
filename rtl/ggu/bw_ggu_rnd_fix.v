// Rounds a signed fixed-point value to OW bits, ties away from zero, saturating.
module bw_ggu_rnd_fix #(
    parameter W     = 100,  // input bits, signed
    parameter SHIFT = 44,   // fraction bits dropped
    parameter OW    = 41    // output bits, two integer bits
) (
    input  wire [ W-1:0] value,
    output wire [OW-1:0] y
);

  // A negative value takes half less one, so that one add rounds both signs away from zero.
  wire negative = value[W-1];
  wire signed [W:0] half = $signed({{(W - SHIFT + 1) {1'b0}}, 1'b1, {(SHIFT - 1) {1'b0}}});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [W:0] biased = $signed({negative, value}) + half - $signed({{W{1'b0}}, negative});
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [W-SHIFT:0] rounded = biased[W:SHIFT];

  // SATURATION
  wire signed [W-SHIFT:0] limit_high = $signed({{(W - SHIFT - OW + 2) {1'b0}}, {(OW - 1) {1'b1}}});
  wire signed [W-SHIFT:0] limit_low = ~limit_high;

  assign y = (rounded > limit_high) ? {1'b0, {(OW - 1) {1'b1}}} :
      (rounded < limit_low) ? {1'b1, {(OW - 1) {1'b0}}} : rounded[OW-1:0];

endmodule
