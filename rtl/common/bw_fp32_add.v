// FP32 adder in four stages, round to nearest even.
module bw_fp32_add (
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

  reg [BW_FP32_ADD_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP32_ADD_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_ADD_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_ADD_LAT-1];

  // OPERAND CLASSES
  wire a_max_exp = &a[30:23];
  wire b_max_exp = &b[30:23];
  wire a_nan = a_max_exp && (|a[22:0]);
  wire b_nan = b_max_exp && (|b[22:0]);
  wire a_inf = a_max_exp && !(|a[22:0]);
  wire b_inf = b_max_exp && !(|b[22:0]);

  // ORDER BY MAGNITUDE
  // Both exponent differences are formed beside the magnitude compare, so the
  // compare only selects. The near case needs only the distance of the
  // exponents, so it is taken from both differences without the compare.
  wire [7:0] a_exp = (a[30:23] == 8'd0) ? 8'd1 : a[30:23];
  wire [7:0] b_exp = (b[30:23] == 8'd0) ? 8'd1 : b[30:23];
  wire [7:0] a_over_b = a_exp - b_exp;
  wire [7:0] b_over_a = b_exp - a_exp;
  wire [4:0] a_shift = (a_over_b > 8'd27) ? 5'd27 : a_over_b[4:0];
  wire [4:0] b_shift = (b_over_a > 8'd27) ? 5'd27 : b_over_a[4:0];
  wire a_larger = a[30:0] >= b[30:0];

  // STAGE 1 REGISTERS
  reg [23:0] s1_larger_sig;
  reg [23:0] s1_smaller_sig;
  reg [4:0] s1_shift;
  reg s1_same_exp;
  reg [7:0] s1_exp;
  reg s1_subtract;
  reg s1_near_case;
  reg s1_sign;
  reg s1_zero_sign;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s1_larger_sig <= a_larger ? {a[30:23] != 8'd0, a[22:0]} : {b[30:23] != 8'd0, b[22:0]};
      s1_smaller_sig <= a_larger ? {b[30:23] != 8'd0, b[22:0]} : {a[30:23] != 8'd0, a[22:0]};
      s1_shift <= a_larger ? a_shift : b_shift;
      s1_same_exp <= a_exp == b_exp;
      s1_exp <= a_larger ? a_exp : b_exp;
      s1_subtract <= a[31] ^ b[31];
      s1_near_case <= (a[31] ^ b[31]) && ((a_over_b <= 8'd1) || (b_over_a <= 8'd1));
      s1_sign <= a_larger ? a[31] : b[31];
      s1_zero_sign <= a[31] & b[31];
      s1_nan <= a_nan | b_nan | (a_inf & b_inf & (a[31] ^ b[31]));
      s1_inf <= a_inf | b_inf;
      s1_inf_sign <= a_inf ? a[31] : b[31];
    end
  end

  // FAR PATH ALIGNMENT
  // The far path serves every sum and every difference that loses at most one
  // leading bit, so its result needs at most a one-bit shift.
  wire [26:0] smaller_shifted = {s1_smaller_sig, 3'b000} >> s1_shift;
  // The bits that fall below the sticky position are masked beside the shifter.
  wire [23:0] below_mask = 24'hFF_FFFF >> (5'd27 - s1_shift);
  wire smaller_sticky = |(s1_smaller_sig & below_mask);

  // NEAR PATH DIFFERENCE
  // Operands whose exponents differ by at most one are subtracted exactly in
  // 25 bits. The larger magnitude comes first, so the difference is never
  // negative. The larger operand ends in a zero, so the one of the complement
  // goes into that bit.
  wire [24:0] near_smaller = s1_same_exp ? {s1_smaller_sig, 1'b0} : {1'b0, s1_smaller_sig};
  wire [24:0] near_difference;

  bw_prefix_add #(
      .W(25)
  ) u_near_subtract (
      .a  ({s1_larger_sig, 1'b1}),
      .b  (~near_smaller),
      .sum(near_difference)
  );

  // STAGE 2 REGISTERS
  reg [23:0] s2_larger_sig;
  reg [26:0] s2_smaller_aligned;
  reg [24:0] s2_near_difference;
  reg [7:0] s2_exp;
  reg s2_subtract;
  reg s2_near_case;
  reg s2_sign;
  reg s2_zero_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s2_larger_sig <= s1_larger_sig;
      s2_smaller_aligned <= {smaller_shifted[26:1], smaller_shifted[0] | smaller_sticky};
      s2_near_difference <= near_difference;
      s2_exp <= s1_exp;
      s2_subtract <= s1_subtract;
      s2_near_case <= s1_near_case;
      s2_sign <= s1_sign;
      s2_zero_sign <= s1_zero_sign;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
    end
  end

  // FAR PATH ADD
  wire [26:0] larger_aligned = {s2_larger_sig, 3'b000};
  wire [27:0] far_sum = s2_subtract ? {1'b0, larger_aligned} - {1'b0, s2_smaller_aligned} :
      {1'b0, larger_aligned} + {1'b0, s2_smaller_aligned};

  // NEAR PATH NORMALIZE
  // The left shift stops at exponent 1, which leaves a subnormal difference
  // with its leading bit clear. The near result is exact and needs no rounding.
  wire [4:0] near_zeros;
  wire [7:0] near_limit = s2_exp - 8'd1;
  wire [7:0] near_shift = ({3'd0, near_zeros} < near_limit) ? {3'd0, near_zeros} : near_limit;
  // Bit 0 is clear after a shift of at least one.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [24:0] near_sig = s2_near_difference << near_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] near_exp = near_sig[24] ? s2_exp - near_shift : 8'd0;

  bw_lzc #(
      .W(25)
  ) u_near_lzc (
      .in   (s2_near_difference),
      .count(near_zeros)
  );

  // STAGE 3 REGISTERS
  reg [27:0] s3_far_sum;
  reg [30:0] s3_near_value;
  reg s3_near_zero;
  reg s3_use_near;
  reg [7:0] s3_exp;
  reg s3_sign;
  reg s3_zero_sign;
  reg s3_nan;
  reg s3_inf;
  reg s3_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s3_far_sum <= far_sum;
      s3_near_value <= {near_exp, near_sig[23:1]};
      s3_near_zero <= (s2_near_difference == 25'd0);
      s3_use_near <= s2_near_case && !s2_near_difference[24];
      s3_exp <= s2_exp;
      s3_sign <= s2_sign;
      s3_zero_sign <= s2_zero_sign;
      s3_nan <= s2_nan;
      s3_inf <= s2_inf;
      s3_inf_sign <= s2_inf_sign;
    end
  end

  // FAR PATH NORMALIZE AND ROUND
  // Below exponent 2 only sums of subnormal operands reach this path, and
  // they are rounded in place, which leaves a subnormal result with its
  // leading bit clear.
  wire far_carry = s3_far_sum[27];
  wire far_top = s3_far_sum[26] || (s3_exp == 8'd1);
  wire [26:0] far_sig = far_carry ? s3_far_sum[27:1] :
      far_top ? s3_far_sum[26:0] : {s3_far_sum[25:0], 1'b0};
  wire signed [11:0] far_exp = far_carry ? $signed(
      {4'd0, s3_exp}
  ) + 12'sd1 : far_top ? $signed(
      {4'd0, s3_exp}
  ) : $signed(
      {4'd0, s3_exp}
  ) - 12'sd1;
  wire [31:0] rounded;

  bw_fp32_round #(
      .SW       (27),
      .SUBNORMAL(0)
  ) u_round (
      .sign       ((s3_far_sum == 28'd0) ? s3_zero_sign : s3_sign),
      .exponent   (far_exp),
      .significand(far_sig),
      .sticky     (far_carry & s3_far_sum[0]),
      .y          (rounded)
  );

  // STAGE 4 REGISTER
  reg [31:0] s4_y;

  always @(posedge clk) begin
    if (en) begin
      if (s3_nan) s4_y <= BW_FP32_QNAN;
      else if (s3_inf) s4_y <= {s3_inf_sign, 8'hFF, 23'd0};
      else if (s3_use_near) s4_y <= s3_near_zero ? {s3_zero_sign, 31'd0} : {s3_sign, s3_near_value};
      else s4_y <= rounded;
    end
  end

  assign y = s4_y;

endmodule
