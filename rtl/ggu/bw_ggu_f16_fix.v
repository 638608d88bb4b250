// Exact FP16 value as a signed count of 2^-24.
module bw_ggu_f16_fix (
    input  wire        [15:0] h,
    output wire signed [41:0] value,
    output wire               finite
);

  wire [ 4:0] field = h[14:10];
  wire [10:0] man = {(field != 5'd0), h[9:0]};
  wire [ 4:0] shift = (field == 5'd0) ? 5'd0 : field - 5'd1;
  wire [40:0] magnitude = {30'd0, man} << shift;

  assign finite = (field != 5'h1F);
  assign value  = h[15] ? -$signed({1'b0, magnitude}) : $signed({1'b0, magnitude});

endmodule
