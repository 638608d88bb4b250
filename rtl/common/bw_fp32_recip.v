// FP32 reciprocal from a seed table and a second-order correction.
module bw_fp32_recip (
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

  reg [BW_FP32_RECIP_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP32_RECIP_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_RECIP_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_RECIP_LAT-1];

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
  wire signed [11:0] result_exp = 12'sd126 - {{2{exponent[9]}}, exponent};
  wire [15:0] seed;
  reg [1:0] special;

  bw_lzc #(
      .W(24)
  ) u_lzc (
      .in   (raw_sig),
      .count(lead_zeros)
  );

  bw_fp32_recip_rom u_rom (
      .index(mantissa[22:15]),
      .seed (seed)
  );

  always @(*) begin
    if (max_exp && (|a[22:0])) special = SPECIAL_NAN;
    else if (max_exp) special = SPECIAL_ZERO;
    else if (is_zero) special = SPECIAL_INF;
    else special = SPECIAL_NONE;
  end

  reg        [23:0] s1_mantissa;
  reg        [15:0] s1_seed;
  reg signed [11:0] s1_exp;
  reg               s1_sign;
  reg        [ 1:0] s1_special;

  always @(posedge clk) begin
    if (en) begin
      s1_mantissa <= mantissa;
      s1_seed <= seed;
      s1_exp <= result_exp;
      s1_sign <= a[31];
      s1_special <= special;
    end
  end

  // STAGE 2: OPERAND TIMES SEED
  // The error 2^39 - m * seed is kept only in bits 32 to 7, which the constant
  // does not reach, so the product is reduced modulo 2^33.
  wire [32:0] product_sum;
  wire [32:0] product_carry;

  bw_mul_csa #(
      .AW(24),
      .BW(16),
      .W (33)
  ) u_product (
      .a    (s1_mantissa),
      .b    (s1_seed),
      .sum  (product_sum),
      .carry(product_carry)
  );

  reg        [32:0] s2_product_sum;
  reg        [32:0] s2_product_carry;
  reg        [15:0] s2_seed;
  reg signed [11:0] s2_exp;
  reg               s2_sign;
  reg        [ 1:0] s2_special;

  always @(posedge clk) begin
    if (en) begin
      s2_product_sum <= product_sum;
      s2_product_carry <= product_carry;
      s2_seed <= s1_seed;
      s2_exp <= s1_exp;
      s2_sign <= s1_sign;
      s2_special <= s1_special;
    end
  end

  // STAGE 3: ERROR TERM
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [32:0] error = 33'd0 - s2_product_sum - s2_product_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [25:0] s3_error;
  reg        [15:0] s3_seed;
  reg signed [11:0] s3_exp;
  reg               s3_sign;
  reg        [ 1:0] s3_special;

  always @(posedge clk) begin
    if (en) begin
      s3_error <= error[32:7];
      s3_seed <= s2_seed;
      s3_exp <= s2_exp;
      s3_sign <= s2_sign;
      s3_special <= s2_special;
    end
  end

  // STAGE 4: SQUARE AND SEED PRODUCT
  // A negative top r is squared as its complement u = -r - 1, with 2u + 1 as
  // one more row, so every row is positive and the pair sums to r^2 exactly.
  wire [17:0] error_top = s3_error[25:8];
  wire error_negative = error_top[17];
  wire [17:0] error_magnitude = error_top ^ {18{error_negative}};
  wire [35:0] base_sum;
  wire [35:0] base_carry;
  wire [35:0] square_extra = error_negative ? {17'd0, error_magnitude, 1'b1} : 36'd0;
  wire [35:0] square_sum = base_sum ^ base_carry ^ square_extra;
  wire [34:0] square_majority = (base_sum[34:0] & base_carry[34:0]) |
      (base_sum[34:0] & square_extra[34:0]) | (base_carry[34:0] & square_extra[34:0]);
  wire [49:0] seed_error_sum;
  wire [49:0] seed_error_carry;

  bw_mul_csa #(
      .AW(18),
      .BW(18)
  ) u_square (
      .a    (error_magnitude),
      .b    (error_magnitude),
      .sum  (base_sum),
      .carry(base_carry)
  );

  bw_mul_csa #(
      .AW      (26),
      .BW      (16),
      .A_SIGNED(1),
      .W       (50)
  ) u_seed_error (
      .a    (s3_error),
      .b    (s3_seed),
      .sum  (seed_error_sum),
      .carry(seed_error_carry)
  );

  // Bits 35 to 31 of the square are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [35:0] s4_square_sum;
  reg        [35:0] s4_square_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [49:0] s4_seed_error_sum;
  reg        [49:0] s4_seed_error_carry;
  reg        [15:0] s4_seed;
  reg signed [11:0] s4_exp;
  reg               s4_sign;
  reg        [ 1:0] s4_special;

  // The square is at most 2^30, so the carry out of bit 35 is always zero.
  always @(posedge clk) begin
    if (en) begin
      s4_square_sum <= square_sum;
      s4_square_carry <= {square_majority, 1'b0};
      s4_seed_error_sum <= seed_error_sum;
      s4_seed_error_carry <= seed_error_carry;
      s4_seed <= s3_seed;
      s4_exp <= s3_exp;
      s4_sign <= s3_sign;
      s4_special <= s3_special;
    end
  end

  // STAGE 5: REFINEMENT PRODUCT
  // The refinement is seed * (2^32 + e + q) with q = r^2 >> 16. The square is
  // exact in carry-save form and below 2^31, so q is its two parts in bits 30
  // to 16 plus the carry out of their lower bits, and each of them multiplies
  // the seed as its own rows. The rounding constant of the last stage is one
  // more row, at bit 5 of the refined value or one or two bits above for a
  // subnormal result.
  // Only the carry out of the lower parts is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] square_low = {1'b0, s4_square_sum[15:0]} + {1'b0, s4_square_carry[15:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [49:0] seed_wide = {34'd0, s4_seed};
  wire tiny = s4_exp < 12'sd1;
  wire [1:0] distance = tiny ? 2'd1 - s4_exp[1:0] : 2'd0;
  wire [34*50-1:0] refine_rows;
  wire [49:0] partial_sum;
  wire [49:0] partial_carry;
  wire [49:0] round_row = seed_wide & {50{square_low[16]}};
  wire [49:0] refined_sum = partial_sum ^ partial_carry ^ round_row;
  wire [48:0] refined_majority = (partial_sum[48:0] & partial_carry[48:0]) |
      (partial_sum[48:0] & round_row[48:0]) | (partial_carry[48:0] & round_row[48:0]);

  genvar i;

  generate
    for (i = 0; i < 15; i = i + 1) begin : g_square_rows
      assign refine_rows[i*50+:50] = (seed_wide & {50{s4_square_sum[16+i]}}) << i;
      assign refine_rows[(15+i)*50+:50] = (seed_wide & {50{s4_square_carry[16+i]}}) << i;
    end
  endgenerate

  assign refine_rows[30*50+:50] = seed_wide << 32;
  assign refine_rows[31*50+:50] = s4_seed_error_sum;
  assign refine_rows[32*50+:50] = s4_seed_error_carry;
  assign refine_rows[33*50+:50] = 50'd1 << ({3'd0, distance} + 5'd23);

  bw_csa_tree #(
      .N(34),
      .W(50)
  ) u_refine (
      .rows (refine_rows),
      .sum  (partial_sum),
      .carry(partial_carry)
  );

  reg [49:0] s5_refined_sum;
  reg [49:0] s5_refined_carry;
  reg [ 1:0] s5_distance;
  reg [ 7:0] s5_exp;
  reg [ 7:0] s5_exp_up;
  reg        s5_overflow;
  reg        s5_sign;
  reg [ 1:0] s5_special;

  always @(posedge clk) begin
    if (en) begin
      s5_refined_sum <= refined_sum;
      s5_refined_carry <= {refined_majority, 1'b0};
      s5_distance <= distance;
      s5_exp <= tiny ? 8'd1 : s4_exp[7:0];
      s5_exp_up <= s4_exp[7:0] + 8'd1;
      s5_overflow <= s4_exp >= 12'sd255;
      s5_sign <= s4_sign;
      s5_special <= s4_special;
    end
  end

  // STAGE 6: REFINEMENT ADD AND ROUND
  // With half an ulp already added, the rounded significand is the top of the
  // sum, less one in its last bit when the bits below it are all zero (a tie
  // that rounded up to an odd value).
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_prefix_add #(
      .W(50)
  ) u_refined_add (
      .a  (s5_refined_sum),
      .b  (s5_refined_carry),
      .sum(refined)
  );

  wire [30:0] half_up = refined[48:18];
  reg [24:0] rounded_sig;
  reg tie;
  wire [24:0] even_sig = {rounded_sig[24:1], rounded_sig[0] & !tie};
  // A subnormal significand has bit 23 set only when it rounded up to the
  // smallest normal number, so s5_exp holds 1 for a subnormal result.
  wire [30:0] magnitude = even_sig[24] ? {s5_exp_up, 23'd0} :
      even_sig[23] ? {s5_exp, even_sig[22:0]} : {8'd0, even_sig[22:0]};
  reg [31:0] s6_y;

  always @(*) begin
    case (s5_distance)
      2'd1: begin
        rounded_sig = {1'b0, half_up[30:7]};
        tie = (half_up[6:0] == 7'd0);
      end
      2'd2: begin
        rounded_sig = {2'b0, half_up[30:8]};
        tie = (half_up[7:0] == 8'd0);
      end
      default: begin
        rounded_sig = half_up[30:6];
        tie = (half_up[5:0] == 6'd0);
      end
    endcase
  end

  always @(posedge clk) begin
    if (en) begin
      case (s5_special)
        SPECIAL_NAN: s6_y <= BW_FP32_QNAN;
        SPECIAL_INF: s6_y <= {s5_sign, 8'hFF, 23'd0};
        SPECIAL_ZERO: s6_y <= {s5_sign, 31'd0};
        default: s6_y <= s5_overflow ? {s5_sign, 8'hFF, 23'd0} : {s5_sign, magnitude};
      endcase
    end
  end

  assign y = s6_y;

endmodule
