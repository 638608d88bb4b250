// FP32 reciprocal square root from a seed table and a second-order correction.
module bw_fp32_rsqrt (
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

  localparam SPECIAL_NONE = 2'd0;
  localparam SPECIAL_NAN = 2'd1;
  localparam SPECIAL_INF = 2'd2;
  localparam SPECIAL_ZERO = 2'd3;

  reg [BW_FP32_RSQRT_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP32_RSQRT_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_RSQRT_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_RSQRT_LAT-1];

  // STAGE 1: UNPACK, NORMALIZE, SEED
  wire max_exp = &a[30:23];
  wire is_zero = (a[30:0] == 31'd0);
  wire [23:0] raw_sig = {a[30:23] != 8'd0, a[22:0]};
  wire [4:0] lead_zeros;
  wire [23:0] mantissa = raw_sig << lead_zeros;
  wire signed [9:0] exponent = ((a[30:23] == 8'd0) ? -10'sd126 : $signed(
      {2'd0, a[30:23]}
  ) - 10'sd127) - $signed(
      {5'd0, lead_zeros}
  );
  wire odd = exponent[0];
  // Bit 0 of an even exponent is always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [9:0] even_exp = exponent - $signed({9'd0, odd});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [24:0] operand = odd ? {mantissa, 1'b0} : {1'b0, mantissa};
  wire [15:0] seed;
  wire [31:0] seed_square;
  reg [1:0] special;

  bw_lzc #(
      .W(24)
  ) u_lzc (
      .in   (raw_sig),
      .count(lead_zeros)
  );

  bw_fp32_rsqrt_rom u_rom (
      .index ({odd, mantissa[22:16]}),
      .seed  (seed),
      .square(seed_square)
  );

  always @(*) begin
    if (max_exp && (|a[22:0])) special = SPECIAL_NAN;
    else if (is_zero) special = SPECIAL_INF;
    else if (a[31]) special = SPECIAL_NAN;
    else if (max_exp) special = SPECIAL_ZERO;
    else special = SPECIAL_NONE;
  end

  reg        [24:0] s1_operand;
  reg        [15:0] s1_seed;
  reg        [31:0] s1_square;
  reg signed [ 8:0] s1_half_exp;
  reg               s1_sign;
  reg        [ 1:0] s1_special;

  always @(posedge clk) begin
    if (en) begin
      s1_operand <= operand;
      s1_seed <= seed;
      s1_square <= seed_square;
      s1_half_exp <= even_exp[9:1];
      s1_sign <= a[31];
      s1_special <= special;
    end
  end

  // STAGE 2: OPERAND TIMES SQUARED SEED
  // The error 2^55 - x * seed^2 is kept only in bits 49 to 23, which the
  // constant does not reach, so the product is reduced modulo 2^50.
  wire [49:0] product_sum;
  wire [49:0] product_carry;

  bw_mul_csa #(
      .AW(32),
      .BW(25),
      .W (50)
  ) u_product (
      .a    (s1_square),
      .b    (s1_operand),
      .sum  (product_sum),
      .carry(product_carry)
  );

  reg        [49:0] s2_product_sum;
  reg        [49:0] s2_product_carry;
  reg        [15:0] s2_seed;
  reg signed [ 8:0] s2_half_exp;
  reg               s2_sign;
  reg        [ 1:0] s2_special;

  always @(posedge clk) begin
    if (en) begin
      s2_product_sum <= product_sum;
      s2_product_carry <= product_carry;
      s2_seed <= s1_seed;
      s2_half_exp <= s1_half_exp;
      s2_sign <= s1_sign;
      s2_special <= s1_special;
    end
  end

  // STAGE 3: ERROR TERM
  // The negated pair is ~sum + ~carry + 2. The constant is merged by one row of
  // half adders, which leaves bit 0 of the carry word free for it.
  wire [49:0] negated_sum = ~s2_product_sum;
  wire [49:0] negated_carry = ~s2_product_carry;
  wire [49:0] error_sum = negated_sum ^ negated_carry ^ 50'd2;
  wire       [48:0] error_majority = (negated_sum[48:0] & negated_carry[48:0]) |
      ((negated_sum[48:0] | negated_carry[48:0]) & 49'd2);
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] error;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_prefix_add #(
      .W(50)
  ) u_error_add (
      .a  (error_sum),
      .b  ({error_majority, 1'b0}),
      .sum(error)
  );

  reg signed [26:0] s3_error;
  reg        [15:0] s3_seed;
  reg signed [ 8:0] s3_half_exp;
  reg               s3_sign;
  reg        [ 1:0] s3_special;

  always @(posedge clk) begin
    if (en) begin
      s3_error <= error[49:23];
      s3_seed <= s2_seed;
      s3_half_exp <= s2_half_exp;
      s3_sign <= s2_sign;
      s3_special <= s2_special;
    end
  end

  // STAGE 4: SQUARE
  // A negative top r is squared as its complement u = -r - 1, with 2u + 1 as
  // one more row, so every row is positive and the pair sums to r^2 exactly.
  wire [18:0] error_top = s3_error[26:8];
  wire error_negative = error_top[18];
  wire [18:0] error_magnitude = error_top ^ {19{error_negative}};
  wire [37:0] base_sum;
  wire [37:0] base_carry;
  wire [37:0] square_extra = error_negative ? {18'd0, error_magnitude, 1'b1} : 38'd0;
  wire [37:0] square_sum = base_sum ^ base_carry ^ square_extra;
  wire [36:0] square_majority = (base_sum[36:0] & base_carry[36:0]) |
      (base_sum[36:0] & square_extra[36:0]) | (base_carry[36:0] & square_extra[36:0]);

  bw_mul_csa #(
      .AW(19),
      .BW(19)
  ) u_square (
      .a    (error_magnitude),
      .b    (error_magnitude),
      .sum  (base_sum),
      .carry(base_carry)
  );

  reg signed [26:0] s4_error;
  reg        [37:0] s4_square_sum;
  reg        [37:0] s4_square_carry;
  reg        [15:0] s4_seed;
  reg signed [ 8:0] s4_half_exp;
  reg               s4_sign;
  reg        [ 1:0] s4_special;

  // The square is below 2^34, so the carry out of bit 37 is always zero.
  always @(posedge clk) begin
    if (en) begin
      s4_error <= s3_error;
      s4_square_sum <= square_sum;
      s4_square_carry <= {square_majority, 1'b0};
      s4_seed <= s3_seed;
      s4_half_exp <= s3_half_exp;
      s4_sign <= s3_sign;
      s4_special <= s3_special;
    end
  end

  // STAGE 5: CORRECTION FACTOR
  // The square is shifted down by 16 in carry-save form, and the carry out of
  // its low 16 bits adds three times one to the sum of the two upper halves.
  // The sum is formed with and without that three and picked by the carry, so
  // the low add runs beside the sum rather than ahead of it.
  // Only the carry out of the low half is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] square_low = {1'b0, s4_square_sum[15:0]} + {1'b0, s4_square_carry[15:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [36:0] square_high_sum = {15'd0, s4_square_sum[37:16]};
  wire [36:0] square_high_carry = {15'd0, s4_square_carry[37:16]};
  wire [36:0] error_wide = {{8{s4_error[26]}}, s4_error, 2'b00};
  wire [36:0] factor_plain = 37'h8_0000_0000 + error_wide + {square_high_sum[35:0], 1'b0} +
      {square_high_carry[35:0], 1'b0} + square_high_sum + square_high_carry;
  wire [36:0] factor_carried = 37'h8_0000_0003 + error_wide + {square_high_sum[35:0], 1'b0} +
      {square_high_carry[35:0], 1'b0} + square_high_sum + square_high_carry;
  wire [36:0] factor = square_low[16] ? factor_carried : factor_plain;

  reg [36:0] s5_factor;
  reg [15:0] s5_seed;
  reg signed [8:0] s5_half_exp;
  reg s5_sign;
  reg [1:0] s5_special;

  always @(posedge clk) begin
    if (en) begin
      s5_factor <= factor;
      s5_seed <= s4_seed;
      s5_half_exp <= s4_half_exp;
      s5_sign <= s4_sign;
      s5_special <= s4_special;
    end
  end

  // STAGE 6: REFINEMENT PRODUCT
  wire [52:0] refined_sum;
  wire [52:0] refined_carry;

  bw_mul_csa #(
      .AW(37),
      .BW(16)
  ) u_refine (
      .a    (s5_factor),
      .b    (s5_seed),
      .sum  (refined_sum),
      .carry(refined_carry)
  );

  reg [52:0] s6_refined_sum;
  reg [52:0] s6_refined_carry;
  reg signed [8:0] s6_half_exp;
  reg s6_sign;
  reg [1:0] s6_special;

  always @(posedge clk) begin
    if (en) begin
      s6_refined_sum <= refined_sum;
      s6_refined_carry <= refined_carry;
      s6_half_exp <= s5_half_exp;
      s6_sign <= s5_sign;
      s6_special <= s5_special;
    end
  end

  // STAGE 7: REFINEMENT ADD
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [52:0] refined = s6_refined_sum + s6_refined_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [29:0] s7_value;
  reg signed [11:0] s7_exp;
  reg s7_sign;
  reg [1:0] s7_special;

  // For every normalized operand the refined value lies in [2^29, 2^30), so
  // its leading one is bit 29 and no leading-zero count is needed.
  always @(posedge clk) begin
    if (en) begin
      s7_value <= refined[50:21];
      s7_exp <= 12'sd126 - {{3{s6_half_exp[8]}}, s6_half_exp};
      s7_sign <= s6_sign;
      s7_special <= s6_special;
    end
  end

  // STAGE 8: ROUND
  wire [31:0] rounded;
  reg  [31:0] s8_y;

  bw_fp32_round #(
      .SW       (30),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (1'b0),
      .exponent   (s7_exp),
      .significand(s7_value),
      .sticky     (1'b0),
      .y          (rounded)
  );

  always @(posedge clk) begin
    if (en) begin
      case (s7_special)
        SPECIAL_NAN: s8_y <= BW_FP32_QNAN;
        SPECIAL_INF: s8_y <= {s7_sign, 8'hFF, 23'd0};
        SPECIAL_ZERO: s8_y <= 32'd0;
        default: s8_y <= rounded;
      endcase
    end
  end

  assign y = s8_y;

endmodule
