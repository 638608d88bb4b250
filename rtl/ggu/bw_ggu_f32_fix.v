// FP32 to fixed point with two integer bits, ties away from zero, saturating, NaN to zero, in two stages.
module bw_ggu_f32_fix #(
    parameter FRAC = 39
) (
    input  wire            clk,
    input  wire [    31:0] a,
    output wire [FRAC+1:0] y     // two cycles after a
);

  localparam OW = FRAC + 2;
  localparam WW = OW + 26;

  // STAGE 1: ALIGN
  // A right shift keeps the first bit shifted out as the rounding bit, so
  // the rounding and the sign share one add in stage 2.
  wire [7:0] field = a[30:23];
  wire [23:0] man = {(field != 8'd0), a[22:0]};
  wire signed [9:0] shift = $signed({2'b00, (field == 8'd0) ? 8'd1 : field}) - 10'sd150 + FRAC;

  reg [WW-1:0] wide;
  reg [OW-1:0] magnitude;
  reg round;
  reg saturate;

  always @(*) begin
    wide      = {WW{1'b0}};
    magnitude = {OW{1'b0}};
    round     = 1'b0;
    saturate  = 1'b0;
    if (shift >= 0) begin
      if (shift > OW) begin
        saturate = 1'b1;
      end else begin
        wide = {{(WW - 24) {1'b0}}, man} << shift;
        saturate = |wide[WW-1:OW-1];
        magnitude = wide[OW-1:0];
      end
    end else if (shift > -10'sd26) begin
      wide = {{(WW - 25) {1'b0}}, man, 1'b0} >> (-shift);
      magnitude = wide[OW:1];
      round = wide[0];
    end
  end

  reg [OW-1:0] s1_magnitude;
  reg s1_round;
  reg s1_limit;
  reg s1_nan;
  reg s1_sign;

  always @(posedge clk) begin
    s1_magnitude <= magnitude;
    s1_round     <= round;
    s1_limit     <= saturate || (field == 8'hFF);
    s1_nan       <= (field == 8'hFF) && (a[22:0] != 23'd0);
    s1_sign      <= a[31];
  end

  // STAGE 2: ROUND AND SIGN
  // -(m + r) is ~m + 1 - r, so one add gives either sign.
  wire [OW-1:0] low = {1'b1, {(OW - 1) {1'b0}}};
  wire [OW-1:0] high = {1'b0, {(OW - 1) {1'b1}}};
  wire [OW-1:0] signed_sum = (s1_sign ? ~s1_magnitude : s1_magnitude) +
      {{(OW - 1) {1'b0}}, s1_sign ^ s1_round};

  reg [OW-1:0] s2_y;

  always @(posedge clk) begin
    s2_y <= s1_nan ? {OW{1'b0}} : s1_limit ? (s1_sign ? low : high) : signed_sum;
  end

  assign y = s2_y;

endmodule
