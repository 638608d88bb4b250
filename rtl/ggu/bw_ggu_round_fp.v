// Rounds an exact sign-magnitude value to an IEEE format, nearest even.
module bw_ggu_round_fp #(
    parameter W    = 64,  // magnitude bits
    parameter MANW = 23,  // stored fraction bits
    parameter EXPW = 8    // exponent field bits
) (
    input  wire                      sign,
    input  wire        [      W-1:0] magnitude,
    input  wire signed [       15:0] lsb_exp,    // weight of magnitude bit 0 is 2^lsb_exp
    output wire        [MANW+EXPW:0] y
);

  localparam CW = $clog2(W + 1);

  wire        [CW-1:0] zeros;
  wire        [MANW:0] kept;
  wire                 guard;
  wire                 sticky;
  wire signed [  17:0] target_exp;

  bw_lzc #(
      .W(W)
  ) u_lzc (
      .in   (magnitude),
      .count(zeros)
  );

  bw_ggu_align #(
      .W   (W),
      .MANW(MANW),
      .EXPW(EXPW)
  ) u_align (
      .magnitude (magnitude),
      .lsb_exp   (lsb_exp),
      .zeros     (zeros),
      .kept      (kept),
      .guard     (guard),
      .sticky    (sticky),
      .target_exp(target_exp)
  );

  bw_ggu_pack #(
      .MANW(MANW),
      .EXPW(EXPW)
  ) u_pack (
      .sign      (sign),
      .zero      (~|magnitude),
      .kept      (kept),
      .guard     (guard),
      .sticky    (sticky),
      .target_exp(target_exp),
      .y         (y)
  );

endmodule
