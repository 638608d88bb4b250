// Signed 32-bit integer to FP32, nearest even.
module bw_int32_to_fp32 (
    input  wire [31:0] a,
    output wire [31:0] y
);

  wire [31:0] magnitude = a[31] ? 32'd0 - a : a;
  wire [5:0] lead_zeros;
  wire [31:0] norm = magnitude << lead_zeros;
  wire signed [11:0] exponent = 12'sd158 - $signed({6'd0, lead_zeros});
  wire [31:0] rounded;

  bw_lzc #(
      .W(32)
  ) u_lzc (
      .in   (magnitude),
      .count(lead_zeros)
  );

  bw_fp32_round #(
      .SW       (32),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (a[31]),
      .exponent   (exponent),
      .significand(norm),
      .sticky     (1'b0),
      .y          (rounded)
  );

  assign y = (magnitude == 32'd0) ? 32'd0 : rounded;

endmodule
