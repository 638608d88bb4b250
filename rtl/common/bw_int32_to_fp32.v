// Signed 32-bit integer to FP32 in two stages, round to nearest even.
module bw_int32_to_fp32 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [31:0] a,
    output wire        out_valid,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  reg [BW_INT32_TO_FP32_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_INT32_TO_FP32_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_INT32_TO_FP32_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_INT32_TO_FP32_LAT-1];

  // MAGNITUDE
  wire [31:0] magnitude = a[31] ? 32'd0 - a : a;
  wire [ 5:0] lead_zeros;

  bw_lzc #(
      .W(32)
  ) u_lzc (
      .in   (magnitude),
      .count(lead_zeros)
  );

  // STAGE 1 REGISTERS
  reg [31:0] s1_magnitude;
  reg [5:0] s1_zeros;
  reg s1_sign;

  always @(posedge clk) begin
    if (en) begin
      s1_magnitude <= magnitude;
      s1_zeros <= lead_zeros;
      s1_sign <= a[31];
    end
  end

  // NORMALIZE AND ROUND
  wire [31:0] norm = s1_magnitude << s1_zeros;
  wire signed [11:0] exponent = 12'sd158 - $signed({6'd0, s1_zeros});
  wire [31:0] rounded;

  bw_fp32_round #(
      .SW       (32),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (s1_sign),
      .exponent   (exponent),
      .significand(norm),
      .sticky     (1'b0),
      .y          (rounded)
  );

  // STAGE 2 REGISTER
  reg [31:0] s2_y;

  always @(posedge clk) begin
    if (en) s2_y <= (s1_magnitude == 32'd0) ? 32'd0 : rounded;
  end

  assign y = s2_y;

endmodule
