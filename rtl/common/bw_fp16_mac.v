// FP16 multiply with FP32 accumulate in three stages: exact product, one rounding.
module bw_fp16_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [15:0] a,
    input  wire [15:0] b,
    input  wire [31:0] c,
    output wire        out_valid,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  reg [BW_FP16_MAC_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP16_MAC_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP16_MAC_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP16_MAC_LAT-1];

  // OPERAND CLASSES
  wire a_max_exp = &a[14:10];
  wire b_max_exp = &b[14:10];
  wire c_max_exp = &c[30:23];
  wire a_nan = a_max_exp && (|a[9:0]);
  wire b_nan = b_max_exp && (|b[9:0]);
  wire c_nan = c_max_exp && (|c[22:0]);
  wire a_inf = a_max_exp && !(|a[9:0]);
  wire b_inf = b_max_exp && !(|b[9:0]);
  wire c_inf = c_max_exp && !(|c[22:0]);
  wire a_zero = (a[14:0] == 15'd0);
  wire b_zero = (b[14:0] == 15'd0);
  wire product_sign = a[15] ^ b[15];
  wire product_nan = a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
  wire product_inf = a_inf | b_inf;

  // NORMALIZED FACTORS
  // Subnormal factors are normalized before the multiplier, so the product
  // needs at most a one-bit shift.
  wire [10:0] a_raw = {a[14:10] != 5'd0, a[9:0]};
  wire [10:0] b_raw = {b[14:10] != 5'd0, b[9:0]};
  wire [3:0] a_zeros;
  wire [3:0] b_zeros;
  wire [10:0] a_norm = a_raw << a_zeros;
  wire [10:0] b_norm = b_raw << b_zeros;
  wire signed [9:0] a_scale = $signed(
      {5'd0, (a[14:10] == 5'd0) ? 5'd1 : a[14:10]}
  ) - $signed(
      {6'd0, a_zeros}
  );
  wire signed [9:0] b_scale = $signed(
      {5'd0, (b[14:10] == 5'd0) ? 5'd1 : b[14:10]}
  ) - $signed(
      {6'd0, b_zeros}
  );

  bw_lzc #(
      .W(11)
  ) u_a_lzc (
      .in   (a_raw),
      .count(a_zeros)
  );

  bw_lzc #(
      .W(11)
  ) u_b_lzc (
      .in   (b_raw),
      .count(b_zeros)
  );

  // PRODUCT
  wire [21:0] product = a_norm * b_norm;
  wire product_top = product[21];

  // EXPONENT DIFFERENCE
  // The product exponent is low_exp or low_exp + 1 by product bit 21, so both
  // differences to c are formed beside the multiplier and the bit only selects.
  wire signed [9:0] low_exp = a_scale + b_scale + 10'sd97;
  wire [7:0] c_exp = (c[30:23] == 8'd0) ? 8'd1 : c[30:23];
  wire signed [9:0] low_diff = low_exp - $signed({2'd0, c_exp});
  wire signed [9:0] high_diff = low_diff + 10'sd1;
  wire [9:0] low_abs = low_diff[9] ? 10'd0 - low_diff : low_diff;
  wire [9:0] high_abs = high_diff[9] ? 10'd0 - high_diff : high_diff;
  wire [4:0] low_shift = (low_abs > 10'd27) ? 5'd27 : low_abs[4:0];
  wire [4:0] high_shift = (high_abs > 10'd27) ? 5'd27 : high_abs[4:0];

  // STAGE 1 REGISTERS
  reg [21:0] s1_product;
  reg [7:0] s1_low_exp;
  reg s1_top;
  reg s1_product_larger;
  reg [4:0] s1_shift;
  reg s1_product_sign;
  reg s1_product_zero;
  reg [31:0] s1_c;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s1_product <= product_top ? product : {product[20:0], 1'b0};
      s1_low_exp <= low_exp[7:0];
      s1_top <= product_top;
      s1_product_larger <= product_top ? !high_diff[9] : !low_diff[9];
      s1_shift <= product_top ? high_shift : low_shift;
      s1_product_sign <= product_sign;
      s1_product_zero <= a_zero | b_zero;
      s1_c <= c;
      s1_nan <= product_nan | c_nan | (product_inf & c_inf & (product_sign ^ c[31]));
      s1_inf <= product_inf | c_inf;
      s1_inf_sign <= product_inf ? product_sign : c[31];
    end
  end

  // OPERANDS BY EXPONENT
  // A nonzero product lies in [2^-48, 2^32), so whenever it is not the larger
  // operand c is normal, and the larger operand is always normalized.
  wire [23:0] product_sig = {s1_product, 2'b00};
  wire [23:0] c_sig = {s1_c[30:23] != 8'd0, s1_c[22:0]};
  wire [7:0] product_exp = s1_low_exp + {7'd0, s1_top};
  wire [7:0] c_exp_s1 = (s1_c[30:23] == 8'd0) ? 8'd1 : s1_c[30:23];
  wire [23:0] larger_sig = s1_product_larger ? product_sig : c_sig;
  wire [23:0] smaller_sig = s1_product_larger ? c_sig : product_sig;
  wire larger_sign = s1_product_larger ? s1_product_sign : s1_c[31];
  wire smaller_sign = s1_product_larger ? s1_c[31] : s1_product_sign;
  wire subtract = s1_product_sign ^ s1_c[31];

  // FAR PATH
  // Used for every sum and for differences that lose at most one leading bit.
  wire [26:0] smaller_shifted = {smaller_sig, 3'b000} >> s1_shift;
  // The bits that fall below the sticky position are masked beside the shifter,
  // so the sticky bit reaches the adder with the shifted bits.
  wire [23:0] below_mask = 24'hFF_FFFF >> (5'd27 - s1_shift);
  wire smaller_sticky = |(smaller_sig & below_mask);
  wire [26:0] smaller_aligned = {smaller_shifted[26:1], smaller_shifted[0] | smaller_sticky};
  wire [26:0] larger_aligned = {larger_sig, 3'b000};
  wire [27:0] far_sum = subtract ? {1'b0, larger_aligned} - {1'b0, smaller_aligned}
                                 : {1'b0, larger_aligned} + {1'b0, smaller_aligned};

  // NEAR PATH
  // Differences of operands whose exponents differ by at most one are exact in
  // 25 bits. Both orders are subtracted, because equal exponents do not tell
  // which operand is larger.
  wire [24:0] near_larger = {larger_sig, 1'b0};
  wire [24:0] near_smaller = (s1_shift == 5'd0) ? {smaller_sig, 1'b0} : {1'b0, smaller_sig};
  wire [25:0] near_forward = {1'b0, near_larger} - {1'b0, near_smaller};
  wire [24:0] near_backward = near_smaller - near_larger;

  // STAGE 2 REGISTERS
  reg [27:0] s2_far_sum;
  reg [24:0] s2_near_mag;
  reg s2_near_sign;
  reg s2_near_case;
  reg s2_sign;
  reg [7:0] s2_exp;
  reg s2_zero_sign;
  reg s2_product_zero;
  reg [31:0] s2_c;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s2_far_sum <= far_sum;
      s2_near_mag <= near_forward[25] ? near_backward : near_forward[24:0];
      s2_near_sign <= near_forward[25] ? smaller_sign : larger_sign;
      s2_near_case <= subtract && (s1_shift <= 5'd1);
      s2_sign <= larger_sign;
      s2_exp <= s1_product_larger ? product_exp : c_exp_s1;
      s2_zero_sign <= s1_product_sign & s1_c[31];
      s2_product_zero <= s1_product_zero;
      s2_c <= s1_c;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
    end
  end

  // FAR NORMALIZE AND ROUND
  wire far_carry = s2_far_sum[27];
  wire far_top = s2_far_sum[26];
  wire [26:0] far_sig = far_carry ? s2_far_sum[27:1] :
      far_top ? s2_far_sum[26:0] : {s2_far_sum[25:0], 1'b0};
  wire signed [11:0] far_exp = far_carry ? $signed(
      {4'd0, s2_exp}
  ) + 12'sd1 : far_top ? $signed(
      {4'd0, s2_exp}
  ) : $signed(
      {4'd0, s2_exp}
  ) - 12'sd1;
  wire [31:0] far_rounded;

  bw_fp32_round #(
      .SW       (27),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (s2_sign),
      .exponent   (far_exp),
      .significand(far_sig),
      .sticky     (far_carry & s2_far_sum[0]),
      .y          (far_rounded)
  );

  // NEAR NORMALIZE
  // The near result never needs rounding and stays above exponent 54.
  wire [4:0] near_zeros;
  // The leading one is implied, and bit 0 is clear after a shift of at least one.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [24:0] near_sig = s2_near_mag << near_zeros;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] near_exp = s2_exp - {3'd0, near_zeros};
  wire [31:0] near_value = (s2_near_mag == 25'd0) ? {s2_zero_sign, 31'd0} :
      {s2_near_sign, near_exp, near_sig[23:1]};
  wire use_near = s2_near_case && !s2_near_mag[24];

  bw_lzc #(
      .W(25)
  ) u_near_lzc (
      .in   (s2_near_mag),
      .count(near_zeros)
  );

  // STAGE 3 REGISTER
  reg [31:0] s3_y;

  always @(posedge clk) begin
    if (en) begin
      if (s2_nan) s3_y <= BW_FP32_QNAN;
      else if (s2_inf) s3_y <= {s2_inf_sign, 8'hFF, 23'd0};
      else if (s2_product_zero) s3_y <= (s2_c[30:0] == 31'd0) ? {s2_zero_sign, 31'd0} : s2_c;
      else if (use_near) s3_y <= near_value;
      else s3_y <= far_rounded;
    end
  end

  assign y = s3_y;

endmodule
