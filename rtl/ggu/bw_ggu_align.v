// Aligns an exact magnitude to the grid of an IEEE format, from its leading-zero count.
module bw_ggu_align #(
    parameter W    = 64,  // magnitude bits
    parameter MANW = 23,  // stored fraction bits
    parameter EXPW = 8    // exponent field bits
) (
    input  wire        [          W-1:0] magnitude,
    input  wire signed [           15:0] lsb_exp,    // weight of magnitude bit 0 is 2^lsb_exp
    input  wire        [$clog2(W+1)-1:0] zeros,
    output reg         [         MANW:0] kept,       // significand on the result grid
    output reg                           guard,
    output reg                           sticky,
    output wire signed [           17:0] target_exp  // unbiased exponent of the result
);

  localparam CW = $clog2(W + 1);
  localparam signed [17:0] BIAS = (1 << (EXPW - 1)) - 1;
  localparam signed [17:0] EMIN = 18'sd1 - BIAS;
  localparam signed [17:0] TOP = W - 1;
  localparam signed [17:0] MANW_S = MANW;
  localparam integer XW = W + MANW + 2;

  wire signed [17:0] lsb_wide = {{2{lsb_exp[15]}}, lsb_exp};
  wire signed [17:0] msb_exp = lsb_wide + TOP - $signed({{(18 - CW) {1'b0}}, zeros});
  wire signed [17:0] drop = target_exp - MANW_S - lsb_wide;

  assign target_exp = (msb_exp < EMIN) ? EMIN : msb_exp;

  /* verilator lint_off UNUSEDSIGNAL */
  reg [XW-1:0] wide;  // shift workspace, only its low bits are read
  /* verilator lint_on UNUSEDSIGNAL */
  reg [XW-1:0] mask;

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

endmodule
