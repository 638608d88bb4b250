// FP32 multiplier in four stages, round to nearest even.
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

  reg [BW_FP32_MUL_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP32_MUL_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_MUL_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_MUL_LAT-1];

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
  // The leading zeros of the product are those of the two operands, plus one
  // when the normalized product lies below 2. They are counted beside the
  // multiplier, so the next stage only shifts.
  wire [23:0] a_sig = {a[30:23] != 8'd0, a[22:0]};
  wire [23:0] b_sig = {b[30:23] != 8'd0, b[22:0]};
  wire [7:0] a_exp = (a[30:23] == 8'd0) ? 8'd1 : a[30:23];
  wire [7:0] b_exp = (b[30:23] == 8'd0) ? 8'd1 : b[30:23];
  wire [4:0] a_zeros;
  wire [4:0] b_zeros;
  wire [5:0] operand_zeros = {1'b0, a_zeros} + {1'b0, b_zeros};
  wire signed [11:0] top_exp = $signed({4'd0, a_exp}) + $signed({4'd0, b_exp}) - 12'sd126;
  wire signed [11:0] right_distance = 12'sd1 - top_exp;
  wire signed [11:0] left_room = top_exp - 12'sd1;
  wire signed [11:0] zeros_wide = $signed({6'd0, operand_zeros});

  bw_lzc #(
      .W(24)
  ) u_a_lzc (
      .in   (a_sig),
      .count(a_zeros)
  );

  bw_lzc #(
      .W(24)
  ) u_b_lzc (
      .in   (b_sig),
      .count(b_zeros)
  );

  wire [47:0] product_sum;
  wire [47:0] product_carry;

  bw_mul_csa #(
      .AW(24),
      .BW(24)
  ) u_product (
      .a    (a_sig),
      .b    (b_sig),
      .sum  (product_sum),
      .carry(product_carry)
  );

  // STAGE 1 REGISTERS
  // top_exp is the biased exponent of product bit 47.
  reg [47:0] s1_product_sum;
  reg [47:0] s1_product_carry;
  reg [5:0] s1_zeros;
  reg signed [11:0] s1_norm_exp;
  reg s1_fits_high;
  reg s1_fits_low;
  reg [5:0] s1_right;
  reg [5:0] s1_left_limit;
  reg s1_tiny;
  reg s1_sign;
  reg s1_nan;
  reg s1_inf;
  reg s1_zero;

  always @(posedge clk) begin
    if (en) begin
      s1_product_sum <= product_sum;
      s1_product_carry <= product_carry;
      s1_zeros <= operand_zeros;
      s1_norm_exp <= top_exp - zeros_wide;
      s1_fits_high <= zeros_wide <= left_room;
      s1_fits_low <= zeros_wide < left_room;
      s1_right <= (right_distance > 12'sd48) ? 6'd48 : right_distance[5:0];
      s1_left_limit <= left_room[5:0];
      s1_tiny <= top_exp < 12'sd1;
      s1_sign <= a[31] ^ b[31];
      s1_nan <= a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
      s1_inf <= a_inf | b_inf;
      s1_zero <= a_zero | b_zero;
    end
  end

  // STAGE 2: PRODUCT ADD
  // The add is split into halves, and the upper half is added with and
  // without the carry of the lower one. Stage 3 picks the upper half. As one
  // 48-bit add, synthesis built a carry chain inside large units that met its
  // layout estimate and missed the clock in its timing report.
  wire [24:0] low_sum = {1'b0, s1_product_sum[23:0]} + {1'b0, s1_product_carry[23:0]};
  wire [23:0] high_plain = s1_product_sum[47:24] + s1_product_carry[47:24];
  wire [23:0] high_plus_one = s1_product_sum[47:24] + s1_product_carry[47:24] + 24'd1;

  reg [23:0] s2_product_low;
  reg s2_low_carry;
  reg [23:0] s2_high_plain;
  reg [23:0] s2_high_plus_one;
  reg [5:0] s2_zeros;
  reg signed [11:0] s2_norm_exp;
  reg s2_fits_high;
  reg s2_fits_low;
  reg [5:0] s2_right;
  reg [5:0] s2_left_limit;
  reg s2_tiny;
  reg s2_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_zero;

  always @(posedge clk) begin
    if (en) begin
      s2_product_low <= low_sum[23:0];
      s2_low_carry <= low_sum[24];
      s2_high_plain <= high_plain;
      s2_high_plus_one <= high_plus_one;
      s2_zeros <= s1_zeros;
      s2_norm_exp <= s1_norm_exp;
      s2_fits_high <= s1_fits_high;
      s2_fits_low <= s1_fits_low;
      s2_right <= s1_right;
      s2_left_limit <= s1_left_limit;
      s2_tiny <= s1_tiny;
      s2_sign <= s1_sign;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_zero <= s1_zero;
    end
  end

  // NORMALIZE
  // A result below the normal range is shifted straight to exponent 1 here, left
  // by less than the leading zeros or right with a sticky bit, so the rounder
  // needs no subnormal shifter of its own.
  wire [47:0] product = {s2_low_carry ? s2_high_plus_one : s2_high_plain, s2_product_low};
  wire [47:0] operand_shifted = product << s2_zeros;
  wire high = operand_shifted[47];
  wire fits = high ? s2_fits_high : s2_fits_low;
  wire [47:0] limit_shifted = product << s2_left_limit;
  wire [95:0] right_spread = {product, 48'd0} >> s2_right;

  // STAGE 3 REGISTERS
  reg [47:0] s3_sig;
  reg s3_sticky;
  reg signed [11:0] s3_exp;
  reg s3_sign;
  reg s3_nan;
  reg s3_inf;
  reg s3_zero;

  always @(posedge clk) begin
    if (en) begin
      if (s2_tiny) begin
        s3_sig <= right_spread[95:48];
        s3_sticky <= |right_spread[47:0];
        s3_exp <= 12'sd1;
      end else if (fits) begin
        s3_sig <= high ? operand_shifted : {operand_shifted[46:0], 1'b0};
        s3_sticky <= 1'b0;
        s3_exp <= high ? s2_norm_exp : s2_norm_exp - 12'sd1;
      end else begin
        s3_sig <= limit_shifted;
        s3_sticky <= 1'b0;
        s3_exp <= 12'sd1;
      end
      s3_sign <= s2_sign;
      s3_nan  <= s2_nan;
      s3_inf  <= s2_inf;
      s3_zero <= s2_zero;
    end
  end

  // ROUND
  wire [31:0] rounded;

  bw_fp32_round #(
      .SW       (48),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (s3_sign),
      .exponent   (s3_exp),
      .significand(s3_sig),
      .sticky     (s3_sticky),
      .y          (rounded)
  );

  // STAGE 4 REGISTER
  reg [31:0] s4_y;

  always @(posedge clk) begin
    if (en) begin
      if (s3_nan) s4_y <= BW_FP32_QNAN;
      else if (s3_inf) s4_y <= {s3_sign, 8'hFF, 23'd0};
      else if (s3_zero) s4_y <= {s3_sign, 31'd0};
      else s4_y <= rounded;
    end
  end

  assign y = s4_y;

endmodule
