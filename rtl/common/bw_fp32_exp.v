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
  wire       max_exp = &a[30:23];
  wire [7:0] shift_full = 8'd151 - a[30:23];
  reg  [1:0] special;

  always @(*) begin
    if (max_exp && (|a[22:0])) special = SPECIAL_NAN;
    else if (a[30:23] >= LARGE_EXP) special = a[31] ? SPECIAL_ZERO : SPECIAL_INF;
    else special = SPECIAL_NONE;
  end

  reg [57:0] s1_scaled;
  reg [ 5:0] s1_shift;
  reg        s1_sign;
  reg        s1_one;
  reg [ 1:0] s1_special;

  always @(posedge clk) begin
    if (en) begin
      s1_scaled <= {1'b1, a[22:0]} * LOG2E;
      s1_shift <= (shift_full > 8'd63) ? 6'd63 : shift_full[5:0];
      s1_sign <= a[31];
      s1_one <= (a[30:23] == 8'd0);
      s1_special <= special;
    end
  end

  // STAGE 2: FIXED POINT AND SIGN
  // The upper bits are zero below the overflow limit.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [57:0] magnitude = s1_scaled >> s1_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [40:0] fixed = s1_sign ? 41'd0 - {1'b0, magnitude[39:0]} : {1'b0, magnitude[39:0]};

  reg signed [ 8:0] s2_int;
  reg        [31:0] s2_frac;
  reg               s2_one;
  reg        [ 1:0] s2_special;

  always @(posedge clk) begin
    if (en) begin
      s2_int <= fixed[40:32];
      s2_frac <= fixed[31:0];
      s2_one <= s1_one;
      s2_special <= s1_special;
    end
  end

  // STAGE 3: TABLES AND FINE ARGUMENT
  wire [30:0] coarse;
  wire [23:0] fine;
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [51:0] fine_arg = s2_frac[19:0] * LN2;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fp32_exp_rom u_rom (
      .coarse_index(s2_frac[31:26]),
      .fine_index  (s2_frac[25:20]),
      .coarse      (coarse),
      .fine        (fine)
  );

  reg signed [ 8:0] s3_int;
  reg        [30:0] s3_coarse;
  reg        [23:0] s3_fine;
  reg        [19:0] s3_arg;
  reg               s3_one;
  reg        [ 1:0] s3_special;

  always @(posedge clk) begin
    if (en) begin
      s3_int <= s2_int;
      s3_coarse <= coarse;
      s3_fine <= fine;
      s3_arg <= fine_arg[51:32];
      s3_one <= s2_one;
      s3_special <= s2_special;
    end
  end

  // STAGE 4: TABLE PRODUCT AND ARGUMENT SQUARE
  // The fine factor is 1 + fine * 2^-30, so its leading one is added as the shifted coarse
  // value in the next stage and only fine enters the multiplier.
  wire       [54:0] table_product = s3_coarse * s3_fine;
  // Only the scaled square is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [39:0] arg_square = s3_arg * s3_arg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [ 8:0] s4_int;
  reg        [54:0] s4_product;
  reg        [30:0] s4_coarse;
  reg        [19:0] s4_arg;
  reg        [ 6:0] s4_square;
  reg               s4_one;
  reg        [ 1:0] s4_special;

  always @(posedge clk) begin
    if (en) begin
      s4_int <= s3_int;
      s4_product <= table_product;
      s4_coarse <= s3_coarse;
      s4_arg <= s3_arg;
      s4_square <= arg_square[39:33];
      s4_one <= s3_one;
      s4_special <= s3_special;
    end
  end

  // STAGE 5: TABLE VALUE AND SERIES
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [61:0] table_value = {1'b0, s4_coarse, 30'd0} + {7'd0, s4_product};
  /* verilator lint_on UNUSEDSIGNAL */
  wire       [32:0] series = 33'h1_0000_0000 + {13'd0, s4_arg} + {26'd0, s4_square};

  reg signed [ 8:0] s5_int;
  reg        [31:0] s5_table;
  reg        [32:0] s5_series;
  reg               s5_one;
  reg        [ 1:0] s5_special;

  always @(posedge clk) begin
    if (en) begin
      s5_int <= s4_int;
      s5_table <= table_value[61:30];
      s5_series <= series;
      s5_one <= s4_one;
      s5_special <= s4_special;
    end
  end

  // STAGE 6: REFINEMENT PRODUCTS
  wire       [48:0] low_product = s5_table * s5_series[16:0];
  wire       [47:0] high_product = s5_table * s5_series[32:17];

  reg signed [ 8:0] s6_int;
  reg        [48:0] s6_low;
  reg        [47:0] s6_high;
  reg               s6_one;
  reg        [ 1:0] s6_special;

  always @(posedge clk) begin
    if (en) begin
      s6_int <= s5_int;
      s6_low <= low_product;
      s6_high <= high_product;
      s6_one <= s5_one;
      s6_special <= s5_special;
    end
  end

  // STAGE 7: REFINEMENT SUM
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [64:0] refined = {16'd0, s6_low} + {s6_high, 17'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [ 8:0] s7_int;
  reg        [31:0] s7_value;
  reg               s7_one;
  reg        [ 1:0] s7_special;

  always @(posedge clk) begin
    if (en) begin
      s7_int <= s6_int;
      s7_value <= refined[63:32];
      s7_one <= s6_one;
      s7_special <= s6_special;
    end
  end

  // STAGE 8: NORMALIZE
  wire [5:0] value_zeros;

  bw_lzc #(
      .W(32)
  ) u_value_lzc (
      .in   (s7_value),
      .count(value_zeros)
  );

  reg        [31:0] s8_value;
  reg signed [11:0] s8_exp;
  reg               s8_one;
  reg        [ 1:0] s8_special;

  always @(posedge clk) begin
    if (en) begin
      s8_value <= s7_value << value_zeros;
      s8_exp <= 12'sd128 + {{3{s7_int[8]}}, s7_int} - $signed({6'd0, value_zeros});
      s8_one <= s7_one;
      s8_special <= s7_special;
    end
  end

  // STAGE 9: ROUND
  wire [31:0] rounded;
  reg  [31:0] s9_y;

  bw_fp32_round #(
      .SW       (32),
      .SUBNORMAL(1)
  ) u_round (
      .sign       (1'b0),
      .exponent   (s8_exp),
      .significand(s8_value),
      .sticky     (1'b0),
      .y          (rounded)
  );

  always @(posedge clk) begin
    if (en) begin
      if (s8_special == SPECIAL_NAN) s9_y <= BW_FP32_QNAN;
      else if (s8_special == SPECIAL_INF) s9_y <= 32'h7F80_0000;
      else if (s8_special == SPECIAL_ZERO) s9_y <= 32'd0;
      else if (s8_one) s9_y <= ONE;
      else s9_y <= rounded;
    end
  end

  assign y = s9_y;

endmodule
