// Rounds a signed fixed-point value to Q44, ties away from zero, saturating.
module bw_ggu_rnd44 #(
    parameter W     = 100,  // input bits, signed
    parameter SHIFT = 44    // input fraction bits minus 44
) (
    input  wire [W-1:0] value,
    output wire [ 47:0] y
);

  wire negative = value[W-1];
  wire [W-1:0] magnitude = negative ? -value : value;
  wire [W-1:0] rounded = (magnitude + ({{(W - 1) {1'b0}}, 1'b1} << (SHIFT - 1))) >> SHIFT;
  wire [W-1:0] limit_low = {{(W - 48) {1'b0}}, 48'h8000_0000_0000};
  wire [W-1:0] limit_high = {{(W - 48) {1'b0}}, 48'h7FFF_FFFF_FFFF};
  wire too_big = negative ? (rounded > limit_low) : (rounded > limit_high);
  wire [ 47:0] limited = too_big ? (negative ? 48'h8000_0000_0000 : 48'h7FFF_FFFF_FFFF) : rounded[47:0];

  assign y = (negative && !too_big) ? -limited : limited;

endmodule
