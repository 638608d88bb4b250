// Normalizes a short significand into the E48 format.
module bw_ggu_to_e (
    input  wire               sign,
    input  wire        [23:0] man,
    input  wire signed [15:0] lsb_exp,  // weight of man bit 0
    output wire        [64:0] y         // {sign, exp, man48}
);

  wire [4:0] zeros;

  bw_lzc #(
      .W(24)
  ) u_lzc (
      .in   (man),
      .count(zeros)
  );

  wire        [47:0] shifted = {man, 24'd0} << zeros;
  wire signed [15:0] exp = lsb_exp - 16'sd24 - $signed({11'd0, zeros});
  wire               zero = ~|man;

  assign y = zero ? 65'd0 : {sign, exp, shifted};

endmodule
