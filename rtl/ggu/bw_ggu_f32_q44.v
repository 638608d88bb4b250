// FP32 to Q44, ties away from zero, saturating, NaN to zero.
module bw_ggu_f32_q44 (
    input  wire [31:0] a,
    output wire [47:0] y
);

  localparam [47:0] Q_MAX = 48'h7FFF_FFFF_FFFF;

  wire [7:0] field = a[30:23];
  wire [23:0] man = {(field != 8'd0), a[22:0]};
  wire signed [9:0] shift = $signed(
      {2'b00, (field == 8'd0) ? 8'd1 : field}
  ) - 10'sd106;  // exponent + 44
  wire nan = (field == 8'hFF) && (a[22:0] != 23'd0);
  wire infinite = (field == 8'hFF) && (a[22:0] == 23'd0);

  reg [71:0] wide;
  reg [47:0] magnitude;
  reg saturate;

  always @(*) begin
    wide      = 72'd0;
    magnitude = 48'd0;
    saturate  = 1'b0;
    if (shift >= 0) begin
      if (shift > 10'sd24) begin
        saturate = 1'b1;
      end else begin
        wide = {48'd0, man} << shift;
        saturate = |wide[71:47];
        magnitude = wide[47:0];
      end
    end else if (shift > -10'sd26) begin
      wide = ({48'd0, man} + (72'd1 << (-shift - 1))) >> (-shift);
      magnitude = wide[47:0];
    end
  end

  wire [47:0] limited = (saturate || infinite) ? (a[31] ? 48'h8000_0000_0000 : Q_MAX) : magnitude;

  assign y = nan ? 48'd0 : (saturate || infinite) ? limited : (a[31] ? -limited : limited);

endmodule
