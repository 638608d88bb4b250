// FP32 reciprocal square root of the shared unit, with a register before the refinement product.
module bw_vec_rsqrt (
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
    s1_operand <= operand;
    s1_seed <= seed;
    s1_square <= seed_square;
    s1_half_exp <= even_exp[9:1];
    s1_sign <= a[31];
    s1_special <= special;
  end

  // STAGE 2: FIRST PRODUCT
  reg        [56:0] s2_product;
  reg        [15:0] s2_seed;
  reg signed [ 8:0] s2_half_exp;
  reg               s2_sign;
  reg        [ 1:0] s2_special;

  always @(posedge clk) begin
    s2_product <= s1_operand * s1_square;
    s2_seed <= s1_seed;
    s2_half_exp <= s1_half_exp;
    s2_sign <= s1_sign;
    s2_special <= s1_special;
  end

  // STAGE 3: ERROR TERM
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [57:0] error = $signed({2'b0, 56'h80_0000_0000_0000}) - $signed({1'b0, s2_product});
  /* verilator lint_on UNUSEDSIGNAL */
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [34:0] error_reduced = error[57:23];
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [26:0] s3_error;
  reg         [15:0] s3_seed;
  reg signed  [ 8:0] s3_half_exp;
  reg                s3_sign;
  reg         [ 1:0] s3_special;

  always @(posedge clk) begin
    s3_error <= error_reduced[26:0];
    s3_seed <= s2_seed;
    s3_half_exp <= s2_half_exp;
    s3_sign <= s2_sign;
    s3_special <= s2_special;
  end

  // STAGE 4: SQUARE
  wire signed [18:0] error_top = s3_error[26:8];
  // Only the scaled square is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [37:0] error_square = error_top * error_top;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [26:0] s4_error;
  reg         [17:0] s4_square;
  reg         [15:0] s4_seed;
  reg signed  [ 8:0] s4_half_exp;
  reg                s4_sign;
  reg         [ 1:0] s4_special;

  always @(posedge clk) begin
    s4_error <= s3_error;
    s4_square <= error_square[33:16];
    s4_seed <= s3_seed;
    s4_half_exp <= s3_half_exp;
    s4_sign <= s3_sign;
    s4_special <= s3_special;
  end

  // STAGE 5: REFINEMENT FACTOR
  reg [36:0] s4b_factor;
  reg [15:0] s4b_seed;
  reg signed [8:0] s4b_half_exp;
  reg s4b_sign;
  reg [1:0] s4b_special;

  always @(posedge clk) begin
    s4b_factor <= 37'h8_0000_0000 + {{8{s4_error[26]}}, s4_error, 2'b00} +
        {18'd0, s4_square, 1'b0} + {19'd0, s4_square};
    s4b_seed <= s4_seed;
    s4b_half_exp <= s4_half_exp;
    s4b_sign <= s4_sign;
    s4b_special <= s4_special;
  end

  // STAGE 6: REFINEMENT
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [52:0] refined = s4b_seed * s4b_factor;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [31:0] s5_value;
  reg signed [8:0] s5_half_exp;
  reg s5_sign;
  reg [1:0] s5_special;

  always @(posedge clk) begin
    s5_value <= refined[52:21];
    s5_half_exp <= s4b_half_exp;
    s5_sign <= s4b_sign;
    s5_special <= s4b_special;
  end

  // STAGE 7: ROUND
  wire [5:0] value_zeros;
  wire [31:0] norm_value = s5_value << value_zeros;
  wire signed [11:0] norm_exp = 12'sd128 - {{3{s5_half_exp[8]}}, s5_half_exp} - $signed(
      {6'd0, value_zeros}
  );
  wire [31:0] rounded;
  reg [31:0] s6_y;

  bw_lzc #(
      .W(32)
  ) u_value_lzc (
      .in   (s5_value),
      .count(value_zeros)
  );

  bw_fp32_round #(
      .SW       (32),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (1'b0),
      .exponent   (norm_exp),
      .significand(norm_value),
      .sticky     (1'b0),
      .y          (rounded)
  );

  always @(posedge clk) begin
    case (s5_special)
      SPECIAL_NAN: s6_y <= BW_FP32_QNAN;
      SPECIAL_INF: s6_y <= {s5_sign, 8'hFF, 23'd0};
      SPECIAL_ZERO: s6_y <= 32'd0;
      default: s6_y <= rounded;
    endcase
  end

  assign y = s6_y;

endmodule
