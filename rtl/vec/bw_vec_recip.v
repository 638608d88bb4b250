// FP32 reciprocal of the shared unit, with registers before the refinement product and the round.
module bw_vec_recip (
    input  wire        clk,
    input  wire [31:0] a,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  localparam SPECIAL_NONE = 2'd0;
  localparam SPECIAL_NAN = 2'd1;
  localparam SPECIAL_INF = 2'd2;
  localparam SPECIAL_ZERO = 2'd3;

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
  reg signed [ 9:0] s1_exp;
  reg               s1_sign;
  reg        [ 1:0] s1_special;

  always @(posedge clk) begin
    s1_mantissa <= mantissa;
    s1_seed <= seed;
    s1_exp <= exponent;
    s1_sign <= a[31];
    s1_special <= special;
  end

  // STAGE 2: FIRST PRODUCT
  reg        [39:0] s2_product;
  reg        [15:0] s2_seed;
  reg signed [ 9:0] s2_exp;
  reg               s2_sign;
  reg        [ 1:0] s2_special;

  always @(posedge clk) begin
    s2_product <= s1_mantissa * s1_seed;
    s2_seed <= s1_seed;
    s2_exp <= s1_exp;
    s2_sign <= s1_sign;
    s2_special <= s1_special;
  end

  // STAGE 3: ERROR TERM
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [40:0] error = $signed({1'b0, 40'h80_0000_0000}) - $signed({1'b0, s2_product});
  /* verilator lint_on UNUSEDSIGNAL */
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [33:0] error_reduced = error[40:7];
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [25:0] s3_error;
  reg         [15:0] s3_seed;
  reg signed  [ 9:0] s3_exp;
  reg                s3_sign;
  reg         [ 1:0] s3_special;

  always @(posedge clk) begin
    s3_error <= error_reduced[25:0];
    s3_seed <= s2_seed;
    s3_exp <= s2_exp;
    s3_sign <= s2_sign;
    s3_special <= s2_special;
  end

  // STAGE 4: SQUARE
  wire signed [17:0] error_top = s3_error[25:8];
  // Only the scaled square is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [35:0] error_square = error_top * error_top;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [25:0] s4_error;
  reg         [15:0] s4_square;
  reg         [15:0] s4_seed;
  reg signed  [ 9:0] s4_exp;
  reg                s4_sign;
  reg         [ 1:0] s4_special;

  always @(posedge clk) begin
    s4_error <= s3_error;
    s4_square <= error_square[31:16];
    s4_seed <= s3_seed;
    s4_exp <= s3_exp;
    s4_sign <= s3_sign;
    s4_special <= s3_special;
  end

  // STAGE 5: REFINEMENT TERMS
  // The factor 2^32 + error + square is positive and below 2^34, so its product with the seed
  // splits into exact terms: the seed times the error and the seed times the square.
  reg signed [42:0] s4b_error_term;
  reg [31:0] s4b_square_term;
  reg [15:0] s4b_seed;
  reg signed [9:0] s4b_exp;
  reg s4b_sign;
  reg [1:0] s4b_special;

  always @(posedge clk) begin
    s4b_error_term <= $signed({1'b0, s4_seed}) * s4_error;
    s4b_square_term <= s4_seed * s4_square;
    s4b_seed <= s4_seed;
    s4b_exp <= s4_exp;
    s4b_sign <= s4_sign;
    s4b_special <= s4_special;
  end

  // STAGE 6: REFINEMENT
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] refined = {2'b00, s4b_seed, 32'd0} + {{7{s4b_error_term[42]}}, s4b_error_term} +
      {18'd0, s4b_square_term};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [31:0] s5_value;
  reg signed [9:0] s5_exp;
  reg s5_sign;
  reg [1:0] s5_special;

  always @(posedge clk) begin
    s5_value <= refined[49:18];
    s5_exp <= s4b_exp;
    s5_sign <= s4b_sign;
    s5_special <= s4b_special;
  end

  // STAGE 7: NORMALIZE
  wire [5:0] value_zeros;
  reg [31:0] s5b_value;
  reg signed [11:0] s5b_exp;
  reg s5b_sign;
  reg [1:0] s5b_special;

  bw_lzc #(
      .W(32)
  ) u_value_lzc (
      .in   (s5_value),
      .count(value_zeros)
  );

  always @(posedge clk) begin
    s5b_value <= s5_value << value_zeros;
    s5b_exp <= 12'sd128 - {{2{s5_exp[9]}}, s5_exp} - $signed({6'd0, value_zeros});
    s5b_sign <= s5_sign;
    s5b_special <= s5_special;
  end

  // STAGE 8: ROUND
  wire [31:0] rounded;
  reg  [31:0] s6_y;

  bw_fp32_round #(
      .SW       (32),
      .SUBNORMAL(1)
  ) u_round (
      .sign       (s5b_sign),
      .exponent   (s5b_exp),
      .significand(s5b_value),
      .sticky     (1'b0),
      .y          (rounded)
  );

  always @(posedge clk) begin
    case (s5b_special)
      SPECIAL_NAN: s6_y <= BW_FP32_QNAN;
      SPECIAL_INF: s6_y <= {s5b_sign, 8'hFF, 23'd0};
      SPECIAL_ZERO: s6_y <= {s5b_sign, 31'd0};
      default: s6_y <= rounded;
    endcase
  end

  assign y = s6_y;

endmodule
