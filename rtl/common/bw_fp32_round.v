// Rounds a significand and biased exponent to FP32, nearest even.
module bw_fp32_round #(
    parameter SW        = 27,  // significand bits, hidden bit at SW-1
    parameter SUBNORMAL = 1    // 0 when the caller never passes an exponent below 1
) (
    input  wire                 sign,
    input  wire signed [  11:0] exponent,     // biased exponent of bit SW-1
    input  wire        [SW-1:0] significand,
    input  wire                 sticky,       // OR of bits already dropped
    output wire        [  31:0] y
);

  localparam DW = $clog2(SW + 2);
  localparam [DW-1:0] MAX_DISTANCE = SW + 1;

  // SUBNORMAL ALIGNMENT
  wire signed [    12:0] distance_full = 13'sd1 - exponent;
  wire        [  DW-1:0] distance;
  wire        [2*SW-1:0] spread;
  wire        [  SW-1:0] aligned;
  wire                   lost;
  wire                   tiny = (SUBNORMAL != 0) && (exponent < 12'sd1);

  assign distance = (distance_full > SW + 1) ? MAX_DISTANCE : distance_full[DW-1:0];
  assign spread = {significand, {SW{1'b0}}} >> (tiny ? distance : {DW{1'b0}});
  assign aligned = spread[2*SW-1:SW];
  assign lost = |spread[SW-1:0];

  // ROUND TO NEAREST EVEN
  wire [ 7:0] exponent_field = (tiny || !aligned[SW-1]) ? 8'd0 : exponent[7:0];
  wire [22:0] fraction = aligned[SW-2:SW-24];
  wire        guard = aligned[SW-25];
  wire        rest;
  wire        increment;
  wire [30:0] magnitude;
  wire        overflow = !tiny && (exponent >= 12'sd255);

  generate
    if (SW > 25) begin : g_rest
      assign rest = (|aligned[SW-26:0]) | lost | sticky;
    end else begin : g_rest_none
      assign rest = lost | sticky;
    end
  endgenerate

  assign increment = guard & (rest | fraction[0]);
  assign magnitude = {exponent_field, fraction} + {30'd0, increment};
  assign y = overflow ? {sign, 8'hFF, 23'd0} : {sign, magnitude};

endmodule
