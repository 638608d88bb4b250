// Packs an aligned significand into an IEEE format and rounds it to nearest even.
module bw_ggu_pack #(
    parameter MANW = 23,  // stored fraction bits
    parameter EXPW = 8    // exponent field bits
) (
    input  wire                      sign,
    input  wire                      zero,        // the exact value is zero
    input  wire        [     MANW:0] kept,
    input  wire                      guard,
    input  wire                      sticky,
    input  wire signed [       17:0] target_exp,
    output wire        [MANW+EXPW:0] y
);

  localparam signed [17:0] BIAS = (1 << (EXPW - 1)) - 1;

  wire normal = kept[MANW];
  wire signed [17:0] biased = target_exp + BIAS;
  wire overflow = biased >= ((1 << EXPW) - 1);
  wire [MANW+EXPW-1:0] assembled = {(normal ? biased[EXPW-1:0] : {EXPW{1'b0}}), kept[MANW-1:0]};
  wire round_up = guard & (sticky | kept[0]);
  wire [MANW+EXPW-1:0] rounded = assembled + {{(MANW + EXPW - 1) {1'b0}}, round_up};

  assign y = zero ? {(MANW + EXPW + 1) {1'b0}} :
      overflow ? {sign, {EXPW{1'b1}}, {MANW{1'b0}}} : {sign, rounded};

endmodule
