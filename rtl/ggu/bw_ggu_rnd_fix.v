// Rounds a signed fixed-point value to OW bits, ties away from zero, saturating.
module bw_ggu_rnd_fix #(
    parameter W     = 100,  // input bits, signed
    parameter SHIFT = 44,   // fraction bits dropped
    parameter OW    = 41    // output bits, two integer bits
) (
    input  wire [ W-1:0] value,
    output wire [OW-1:0] y
);

  wire negative = value[W-1];
  wire [W-1:0] magnitude = negative ? -value : value;
  wire [W-1:0] rounded = (magnitude + ({{(W - 1) {1'b0}}, 1'b1} << (SHIFT - 1))) >> SHIFT;
  wire [W-1:0] limit_low = {{(W - OW) {1'b0}}, 1'b1, {(OW - 1) {1'b0}}};
  wire [W-1:0] limit_high = limit_low - {{(W - 1) {1'b0}}, 1'b1};
  wire too_big = negative ? (rounded > limit_low) : (rounded > limit_high);
  wire [OW-1:0] low = {1'b1, {(OW - 1) {1'b0}}};
  wire [OW-1:0] high = {1'b0, {(OW - 1) {1'b1}}};
  wire [OW-1:0] limited = too_big ? (negative ? low : high) : rounded[OW-1:0];

  assign y = (negative && !too_big) ? -limited : limited;

endmodule
