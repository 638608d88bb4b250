// FP32 to fixed point with two integer bits, ties away from zero, saturating, NaN to zero.
module bw_ggu_f32_fix #(
    parameter FRAC = 39
) (
    input  wire [    31:0] a,
    output wire [FRAC+1:0] y
);

  localparam OW = FRAC + 2;
  localparam WW = OW + 26;

  wire [7:0] field = a[30:23];
  wire [23:0] man = {(field != 8'd0), a[22:0]};
  wire signed [9:0] shift = $signed({2'b00, (field == 8'd0) ? 8'd1 : field}) - 10'sd150 + FRAC;
  wire nan = (field == 8'hFF) && (a[22:0] != 23'd0);
  wire infinite = (field == 8'hFF) && (a[22:0] == 23'd0);
  wire [OW-1:0] low = {1'b1, {(OW - 1) {1'b0}}};
  wire [OW-1:0] high = {1'b0, {(OW - 1) {1'b1}}};

  reg [WW-1:0] wide;
  reg [OW-1:0] magnitude;
  reg saturate;

  always @(*) begin
    wide      = {WW{1'b0}};
    magnitude = {OW{1'b0}};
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
      wide = ({{(WW - 24) {1'b0}}, man} + ({{(WW - 1) {1'b0}}, 1'b1} << (-shift - 1))) >> (-shift);
      magnitude = wide[OW-1:0];
    end
  end

  wire [OW-1:0] limited = (saturate || infinite) ? (a[31] ? low : high) : magnitude;

  assign y = nan ? {OW{1'b0}} : (saturate || infinite) ? limited : (a[31] ? -limited : limited);

endmodule
