// FP32 exponential as 2^(a log2 e) from two tables and a second-order series.
module bw_fp32_exp (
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

  localparam [33:0] LOG2E = 34'h2_E2A8_ECA5;  // log2(e) * 2^33
  localparam [31:0] LN2 = 32'hB172_17F8;  // ln(2) * 2^32
  localparam [31:0] ONE = 32'h3F80_0000;
  localparam [7:0] LARGE_EXP = 8'd134;  // |a| >= 128

  localparam SPECIAL_NONE = 2'd0;
  localparam SPECIAL_NAN = 2'd1;
  localparam SPECIAL_INF = 2'd2;
  localparam SPECIAL_ZERO = 2'd3;

  reg [BW_FP32_EXP_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP32_EXP_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_EXP_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_EXP_LAT-1];

  // STAGE 1: SCALE BY LOG2(E)
  // For a negative operand the add of the next stage forms 2^k - 1 - U from
  // the complemented pair, so the shift that follows gives -(U >> k) directly.
  wire        max_exp = &a[30:23];
  wire [ 7:0] shift_full = 8'd151 - a[30:23];
  wire [ 5:0] shift = (shift_full > 8'd58) ? 6'd58 : shift_full[5:0];
  wire [59:0] negate_bias = (60'd1 << shift) + 60'd1;
  wire [57:0] scaled_sum;
  wire [57:0] scaled_carry;
  reg  [ 1:0] special;

  bw_mul_csa #(
      .AW(34),
      .BW(24)
  ) u_scale (
      .a    (LOG2E),
      .b    ({1'b1, a[22:0]}),
      .sum  (scaled_sum),
      .carry(scaled_carry)
  );

  always @(*) begin
    if (max_exp && (|a[22:0])) special = SPECIAL_NAN;
    else if (a[30:23] >= LARGE_EXP) special = a[31] ? SPECIAL_ZERO : SPECIAL_INF;
    else special = SPECIAL_NONE;
  end

  // The complemented pair and the bias are merged here, so the next stage
  // holds one add of two words.
  wire [59:0] signed_sum = {2'd0, scaled_sum} ^ {60{a[31]}};
  wire [59:0] signed_carry = {2'd0, scaled_carry} ^ {60{a[31]}};
  wire [59:0] bias = a[31] ? negate_bias : 60'd0;
  wire [59:0] merged_sum = signed_sum ^ signed_carry ^ bias;
  wire [58:0] merged_majority = (signed_sum[58:0] & signed_carry[58:0]) |
      (signed_sum[58:0] & bias[58:0]) | (signed_carry[58:0] & bias[58:0]);

  reg [59:0] s1_value_sum;
  reg [59:0] s1_value_carry;
  reg [5:0] s1_shift;
  reg s1_one;
  reg [1:0] s1_special;

  always @(posedge clk) begin
    if (en) begin
      s1_value_sum <= merged_sum;
      s1_value_carry <= {merged_majority, 1'b0};
      s1_shift <= shift;
      s1_one <= (a[30:23] == 8'd0);
      s1_special <= special;
    end
  end

  // STAGE 2: SIGNED SCALED VALUE
  // The 60-bit add is split into halves, the upper one for both carries, and
  // the next stage selects. A single add of this width was built as a carry
  // chain that just met the estimate of the layout and missed the clock.
  wire [30:0] value_low = {1'b0, s1_value_sum[29:0]} + {1'b0, s1_value_carry[29:0]};
  wire [29:0] value_high = s1_value_sum[59:30] + s1_value_carry[59:30];
  wire [29:0] value_high_up = s1_value_sum[59:30] + s1_value_carry[59:30] + 30'd1;

  reg [30:0] s2_value_low;
  reg [29:0] s2_value_high;
  reg [29:0] s2_value_high_up;
  reg [5:0] s2_shift;
  reg s2_one;
  reg [1:0] s2_special;

  always @(posedge clk) begin
    if (en) begin
      s2_value_low <= value_low;
      s2_value_high <= value_high;
      s2_value_high_up <= value_high_up;
      s2_shift <= s1_shift;
      s2_one <= s1_one;
      s2_special <= s1_special;
    end
  end

  // STAGE 3: FIXED POINT
  wire signed [59:0] scaled_value = {
    s2_value_low[30] ? s2_value_high_up : s2_value_high, s2_value_low[29:0]
  };
  // The upper bits are sign copies below the overflow limit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [59:0] fixed = scaled_value >>> s2_shift;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [8:0] s3_int;
  reg [31:0] s3_frac;
  reg s3_one;
  reg [1:0] s3_special;

  always @(posedge clk) begin
    if (en) begin
      s3_int <= fixed[40:32];
      s3_frac <= fixed[31:0];
      s3_one <= s2_one;
      s3_special <= s2_special;
    end
  end

  // STAGE 4: TABLES AND FINE ARGUMENT
  wire [30:0] coarse;
  wire [23:0] fine;
  wire [51:0] arg_sum;
  wire [51:0] arg_carry;

  bw_fp32_exp_rom u_rom (
      .coarse_index(s3_frac[31:26]),
      .fine_index  (s3_frac[25:20]),
      .coarse      (coarse),
      .fine        (fine)
  );

  bw_mul_csa #(
      .AW(32),
      .BW(20)
  ) u_arg (
      .a    (LN2),
      .b    (s3_frac[19:0]),
      .sum  (arg_sum),
      .carry(arg_carry)
  );

  reg signed [ 8:0] s4_int;
  reg        [30:0] s4_coarse;
  reg        [23:0] s4_fine;
  reg        [51:0] s4_arg_sum;
  reg        [51:0] s4_arg_carry;
  reg               s4_one;
  reg        [ 1:0] s4_special;

  always @(posedge clk) begin
    if (en) begin
      s4_int <= s3_int;
      s4_coarse <= coarse;
      s4_fine <= fine;
      s4_arg_sum <= arg_sum;
      s4_arg_carry <= arg_carry;
      s4_one <= s3_one;
      s4_special <= s3_special;
    end
  end

  // STAGE 5: FINE ARGUMENT ADD AND TABLE PRODUCT
  // The fine factor is 1 + fine * 2^-30, so its leading one is added as the
  // shifted coarse value in the next stage and only fine enters the multiplier.
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [51:0] fine_arg = s4_arg_sum + s4_arg_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [54:0] table_sum;
  wire [54:0] table_carry;

  bw_mul_csa #(
      .AW(31),
      .BW(24)
  ) u_table (
      .a    (s4_coarse),
      .b    (s4_fine),
      .sum  (table_sum),
      .carry(table_carry)
  );

  reg signed [ 8:0] s5_int;
  reg        [30:0] s5_coarse;
  reg        [54:0] s5_table_sum;
  reg        [54:0] s5_table_carry;
  reg        [19:0] s5_arg;
  reg               s5_one;
  reg        [ 1:0] s5_special;

  always @(posedge clk) begin
    if (en) begin
      s5_int <= s4_int;
      s5_coarse <= s4_coarse;
      s5_table_sum <= table_sum;
      s5_table_carry <= table_carry;
      s5_arg <= fine_arg[51:32];
      s5_one <= s4_one;
      s5_special <= s4_special;
    end
  end

  // STAGE 6: TABLE VALUE AND ARGUMENT SQUARE
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [61:0] table_value = {1'b0, s5_coarse, 30'd0} + {7'd0, s5_table_sum} + {7'd0, s5_table_carry};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [39:0] square_sum;
  wire [39:0] square_carry;

  bw_mul_csa #(
      .AW(20),
      .BW(20)
  ) u_square (
      .a    (s5_arg),
      .b    (s5_arg),
      .sum  (square_sum),
      .carry(square_carry)
  );

  // RESULT EXPONENT
  // The result is 2^n times the refined value, whose leading one is bit 30.
  // A subnormal result is rounded d places higher, and one whose rounding
  // place lies above the refined value is zero.
  wire signed [11:0] result_exp = 12'sd127 + {{3{s5_int[8]}}, s5_int};
  wire        [11:0] result_distance = 12'd1 - result_exp;
  wire               result_tiny = result_exp < 12'sd1;
  wire               result_vanish = result_tiny && (result_distance > 12'd24);
  wire        [ 4:0] result_shift = (result_tiny && !result_vanish) ? result_distance[4:0] : 5'd0;

  reg         [ 4:0] s6_distance;
  reg         [ 7:0] s6_exp;
  reg         [ 7:0] s6_exp_up;
  reg                s6_overflow;
  reg                s6_vanish;
  reg         [31:0] s6_table;
  reg         [19:0] s6_arg;
  reg         [39:0] s6_square_sum;
  reg         [39:0] s6_square_carry;
  reg                s6_one;
  reg         [ 1:0] s6_special;

  always @(posedge clk) begin
    if (en) begin
      s6_distance <= result_shift;
      s6_exp <= result_tiny ? 8'd1 : result_exp[7:0];
      s6_exp_up <= result_exp[7:0] + 8'd1;
      s6_overflow <= result_exp >= 12'sd255;
      s6_vanish <= result_vanish;
      s6_table <= table_value[61:30];
      s6_arg <= s5_arg;
      s6_square_sum <= square_sum;
      s6_square_carry <= square_carry;
      s6_one <= s5_one;
      s6_special <= s5_special;
    end
  end

  // STAGE 7: REFINEMENT PRODUCT
  // The series is 2^32 + G + (G^2 >> 33). The square is exact in carry-save
  // form, so its shifted value is the two upper parts plus the carry out of
  // the lower ones, and each part multiplies the table value as its own rows.
  // Half an ulp of the result is one more row.
  // Only the carry out of the lower parts is used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [33:0] square_low = {1'b0, s6_square_sum[32:0]} + {1'b0, s6_square_carry[32:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] table_wide = {32'd0, s6_table};
  wire [36*64-1:0] series_rows;
  wire [63:0] partial_sum;
  wire [63:0] partial_carry;
  wire [63:0] round_row = table_wide & {64{square_low[33]}};
  wire [63:0] refined_sum = partial_sum ^ partial_carry ^ round_row;
  wire [62:0] refined_majority = (partial_sum[62:0] & partial_carry[62:0]) |
      (partial_sum[62:0] & round_row[62:0]) | (partial_carry[62:0] & round_row[62:0]);

  genvar i;

  generate
    for (i = 0; i < 20; i = i + 1) begin : g_arg_rows
      assign series_rows[i*64+:64] = (table_wide & {64{s6_arg[i]}}) << i;
    end
    for (i = 0; i < 7; i = i + 1) begin : g_square_rows
      assign series_rows[(20+i)*64+:64] = (table_wide & {64{s6_square_sum[33+i]}}) << i;
      assign series_rows[(27+i)*64+:64] = (table_wide & {64{s6_square_carry[33+i]}}) << i;
    end
  endgenerate

  assign series_rows[34*64+:64] = table_wide << 32;
  assign series_rows[35*64+:64] = s6_vanish ? 64'd0 : 64'd1 << ({1'b0, s6_distance} + 6'd38);

  bw_csa_tree #(
      .N(36),
      .W(64)
  ) u_series (
      .rows (series_rows),
      .sum  (partial_sum),
      .carry(partial_carry)
  );

  reg [63:0] s7_refined_sum;
  reg [63:0] s7_refined_carry;
  reg [ 4:0] s7_distance;
  reg [31:0] s7_tie_mask;
  reg [ 7:0] s7_exp;
  reg [ 7:0] s7_exp_up;
  reg        s7_overflow;
  reg        s7_vanish;
  reg        s7_one;
  reg [ 1:0] s7_special;

  always @(posedge clk) begin
    if (en) begin
      s7_refined_sum <= refined_sum;
      s7_refined_carry <= {refined_majority, 1'b0};
      s7_distance <= s6_distance;
      s7_tie_mask <= ~(32'hFFFF_FFFF << ({1'b0, s6_distance} + 6'd7));
      s7_exp <= s6_exp;
      s7_exp_up <= s6_exp_up;
      s7_overflow <= s6_overflow;
      s7_vanish <= s6_vanish;
      s7_one <= s6_one;
      s7_special <= s6_special;
    end
  end

  // STAGE 8: REFINEMENT ADD
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] refined;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_prefix_add #(
      .W(64)
  ) u_refined_add (
      .a  (s7_refined_sum),
      .b  (s7_refined_carry),
      .sum(refined)
  );

  reg [31:0] s8_half_up;
  reg [ 4:0] s8_distance;
  reg [31:0] s8_tie_mask;
  reg [ 7:0] s8_exp;
  reg [ 7:0] s8_exp_up;
  reg        s8_overflow;
  reg        s8_vanish;
  reg        s8_one;
  reg [ 1:0] s8_special;

  always @(posedge clk) begin
    if (en) begin
      s8_half_up <= refined[63:32];
      s8_distance <= s7_distance;
      s8_tie_mask <= s7_tie_mask;
      s8_exp <= s7_exp;
      s8_exp_up <= s7_exp_up;
      s8_overflow <= s7_overflow;
      s8_vanish <= s7_vanish;
      s8_one <= s7_one;
      s8_special <= s7_special;
    end
  end

  // STAGE 9: ROUND
  // With half an ulp already added, the rounded significand is the top of the
  // sum, less one in its last bit on a tie. A subnormal significand has bit
  // 23 set only when it rounded up to the smallest normal number, so s8_exp
  // holds 1 for a subnormal result.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rounded_sig = s8_half_up >> ({1'b0, s8_distance} + 6'd7);
  /* verilator lint_on UNUSEDSIGNAL */
  wire tie = (s8_half_up & s8_tie_mask) == 32'd0;
  wire [24:0] even_sig = {rounded_sig[24:1], rounded_sig[0] & !tie};
  wire [30:0] magnitude = even_sig[24] ? {s8_exp_up, 23'd0} :
      even_sig[23] ? {s8_exp, even_sig[22:0]} : {8'd0, even_sig[22:0]};
  reg [31:0] s9_y;

  always @(posedge clk) begin
    if (en) begin
      if (s8_special == SPECIAL_NAN) s9_y <= BW_FP32_QNAN;
      else if (s8_special == SPECIAL_INF) s9_y <= 32'h7F80_0000;
      else if (s8_special == SPECIAL_ZERO) s9_y <= 32'd0;
      else if (s8_one) s9_y <= ONE;
      else if (s8_overflow) s9_y <= 32'h7F80_0000;
      else if (s8_vanish) s9_y <= 32'd0;
      else s9_y <= {1'b0, magnitude};
    end
  end

  assign y = s9_y;

endmodule
