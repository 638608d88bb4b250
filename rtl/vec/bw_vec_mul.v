// FP32 multiplier in three stages, bit for bit the shared multiplier with normalize and round split.
module bw_vec_mul (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output reg  [31:0] y
);

  `include "bw_fp.vh"

  // OPERAND CLASSES
  wire a_max_exp = &a[30:23];
  wire b_max_exp = &b[30:23];
  wire a_nan = a_max_exp && (|a[22:0]);
  wire b_nan = b_max_exp && (|b[22:0]);
  wire a_inf = a_max_exp && !(|a[22:0]);
  wire b_inf = b_max_exp && !(|b[22:0]);
  wire a_zero = (a[30:0] == 31'd0);
  wire b_zero = (b[30:0] == 31'd0);

  // PRODUCT
  wire [23:0] a_sig = {a[30:23] != 8'd0, a[22:0]};
  wire [23:0] b_sig = {b[30:23] != 8'd0, b[22:0]};
  wire [7:0] a_exp = (a[30:23] == 8'd0) ? 8'd1 : a[30:23];
  wire [7:0] b_exp = (b[30:23] == 8'd0) ? 8'd1 : b[30:23];
  wire [47:0] product = a_sig * b_sig;
  wire signed [11:0] product_exp = $signed({4'd0, a_exp}) + $signed({4'd0, b_exp}) - 12'sd126;

  // STAGE 1 REGISTERS
  reg [47:0] s1_product;
  reg signed [11:0] s1_exp;
  reg s1_sign;
  reg s1_nan;
  reg s1_inf;
  reg s1_zero;

  always @(posedge clk) begin
    s1_product <= product;
    s1_exp <= product_exp;
    s1_sign <= a[31] ^ b[31];
    s1_nan <= a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
    s1_inf <= a_inf | b_inf;
    s1_zero <= a_zero | b_zero;
  end

  // NORMALIZE
  wire [5:0] lead_zeros;

  bw_lzc #(
      .W(48)
  ) u_lzc (
      .in   (s1_product),
      .count(lead_zeros)
  );

  reg [47:0] s2_sig;
  reg signed [11:0] s2_exp;
  reg s2_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_zero;

  always @(posedge clk) begin
    s2_sig  <= s1_product << lead_zeros;
    s2_exp  <= s1_exp - $signed({6'd0, lead_zeros});
    s2_sign <= s1_sign;
    s2_nan  <= s1_nan;
    s2_inf  <= s1_inf;
    s2_zero <= s1_zero;
  end

  // ROUND
  wire [31:0] rounded;

  bw_fp32_round #(
      .SW       (48),
      .SUBNORMAL(1)
  ) u_round (
      .sign       (s2_sign),
      .exponent   (s2_exp),
      .significand(s2_sig),
      .sticky     (1'b0),
      .y          (rounded)
  );

  always @(posedge clk) begin
    if (s2_nan) y <= BW_FP32_QNAN;
    else if (s2_inf) y <= {s2_sign, 8'hFF, 23'd0};
    else if (s2_zero) y <= {s2_sign, 31'd0};
    else y <= rounded;
  end

endmodule
