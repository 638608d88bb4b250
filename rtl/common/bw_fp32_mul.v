// FP32 multiplier, two stages: product, then normalize and round.
module bw_fp32_mul (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        out_valid,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  // OPERAND CLASSES
  wire               a_max_exp = &a[30:23];
  wire               b_max_exp = &b[30:23];
  wire               a_nan = a_max_exp && (|a[22:0]);
  wire               b_nan = b_max_exp && (|b[22:0]);
  wire               a_inf = a_max_exp && !(|a[22:0]);
  wire               b_inf = b_max_exp && !(|b[22:0]);
  wire               a_zero = (a[30:0] == 31'd0);
  wire               b_zero = (b[30:0] == 31'd0);

  // PRODUCT
  wire        [23:0] a_sig = {a[30:23] != 8'd0, a[22:0]};
  wire        [23:0] b_sig = {b[30:23] != 8'd0, b[22:0]};
  wire        [ 7:0] a_exp = (a[30:23] == 8'd0) ? 8'd1 : a[30:23];
  wire        [ 7:0] b_exp = (b[30:23] == 8'd0) ? 8'd1 : b[30:23];
  wire        [47:0] product = a_sig * b_sig;
  wire signed [11:0] product_exp = $signed({4'd0, a_exp}) + $signed({4'd0, b_exp}) - 12'sd126;

  // STAGE 1 REGISTERS
  reg                s1_valid;
  reg         [47:0] s1_product;
  reg signed  [11:0] s1_exp;
  reg                s1_sign;
  reg                s1_nan;
  reg                s1_inf;
  reg                s1_zero;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (en) s1_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (en) begin
      s1_product <= product;
      s1_exp <= product_exp;
      s1_sign <= a[31] ^ b[31];
      s1_nan <= a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
      s1_inf <= a_inf | b_inf;
      s1_zero <= a_zero | b_zero;
    end
  end

  // NORMALIZE AND ROUND
  wire [5:0] lead_zeros;
  wire [47:0] norm_sig = s1_product << lead_zeros;
  wire signed [11:0] norm_exp = s1_exp - $signed({6'd0, lead_zeros});
  wire [31:0] rounded;

  bw_lzc #(
      .W(48)
  ) u_lzc (
      .in   (s1_product),
      .count(lead_zeros)
  );

  bw_fp32_round #(
      .SW       (48),
      .SUBNORMAL(1)
  ) u_round (
      .sign       (s1_sign),
      .exponent   (norm_exp),
      .significand(norm_sig),
      .sticky     (1'b0),
      .y          (rounded)
  );

  // STAGE 2 REGISTERS
  reg        s2_valid;
  reg [31:0] s2_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (en) s2_valid <= s1_valid;
  end

  always @(posedge clk) begin
    if (en) begin
      if (s1_nan) s2_y <= BW_FP32_QNAN;
      else if (s1_inf) s2_y <= {s1_sign, 8'hFF, 23'd0};
      else if (s1_zero) s2_y <= {s1_sign, 31'd0};
      else s2_y <= rounded;
    end
  end

  assign out_valid = s2_valid;
  assign y = s2_y;

endmodule
