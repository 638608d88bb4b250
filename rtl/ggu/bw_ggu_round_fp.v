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
  localparam signed [17:0] BIAS = (1 << (EXPW - 1)) - 1;
  localparam signed [17:0] EMIN = 18'sd1 - BIAS;
  localparam signed [17:0] TOP = W - 1;
  localparam signed [17:0] MANW_S = MANW;
  localparam integer XW = W + MANW + 2;

  // LEADING ONE
  wire [CW-1:0] zeros;

  bw_lzc #(
      .W(W)
  ) u_lzc (
      .in   (magnitude),
      .count(zeros)
  );

  wire signed [  17:0] lsb_wide = {{2{lsb_exp[15]}}, lsb_exp};
  wire signed [  17:0] msb_exp = lsb_wide + TOP - $signed({{(18 - CW) {1'b0}}, zeros});
  wire signed [  17:0] target_exp = (msb_exp < EMIN) ? EMIN : msb_exp;
  wire signed [  17:0] drop = target_exp - MANW_S - lsb_wide;

  // ALIGN TO THE RESULT GRID
  reg         [MANW:0] kept;
  reg                  guard;
  reg                  sticky;
  /* verilator lint_off UNUSEDSIGNAL */
  reg         [XW-1:0] wide;  // shift workspace, only its low bits are read
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [XW-1:0] mask;

  always @(*) begin
    kept   = {(MANW + 1) {1'b0}};
    guard  = 1'b0;
    sticky = 1'b0;
    wide   = {XW{1'b0}};
    mask   = {XW{1'b0}};
    if (drop <= 0) begin
      wide = {{(MANW + 2) {1'b0}}, magnitude} << (-drop);
      kept = wide[MANW:0];
    end else if (drop > W) begin
      sticky = |magnitude;
    end else begin
      wide   = {{(MANW + 2) {1'b0}}, magnitude} >> drop;
      kept   = wide[MANW:0];
      wide   = {{(MANW + 2) {1'b0}}, magnitude} >> (drop - 1);
      guard  = wide[0];
      mask   = ({{(XW - 1) {1'b0}}, 1'b1} << (drop - 1)) - 1'b1;
      sticky = |({{(MANW + 2) {1'b0}}, magnitude} & mask);
    end
  end

  // PACK AND ROUND
  wire normal = kept[MANW];
  wire signed [17:0] biased = target_exp + BIAS;
  wire overflow = biased >= ((1 << EXPW) - 1);
  wire [MANW+EXPW-1:0] assembled = {(normal ? biased[EXPW-1:0] : {EXPW{1'b0}}), kept[MANW-1:0]};
  wire round_up = guard & (sticky | kept[0]);
  wire [MANW+EXPW-1:0] rounded = assembled + {{(MANW + EXPW - 1) {1'b0}}, round_up};
  wire zero = ~|magnitude;

  assign y = zero ? {(MANW + EXPW + 1) {1'b0}} :
      overflow ? {sign, {EXPW{1'b1}}, {MANW{1'b0}}} : {sign, rounded};

endmodule
