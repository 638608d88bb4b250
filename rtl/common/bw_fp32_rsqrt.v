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
  wire signed [25:0] negated = 26'sd0 - $signed({1'b0, operand});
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

  reg signed [25:0] s1_negated;
  reg        [15:0] s1_seed;
  reg        [31:0] s1_square;
  reg signed [ 8:0] s1_half_exp;
  reg               s1_sign;
  reg        [ 1:0] s1_special;

  always @(posedge clk) begin
    if (en) begin
      s1_negated <= negated;
      s1_seed <= seed;
      s1_square <= seed_square;
      s1_half_exp <= even_exp[9:1];
      s1_sign <= a[31];
      s1_special <= special;
    end
  end

  // STAGE 2: PARTIAL PRODUCTS
  // The error 2^55 - x * seed^2 is kept only in bits 49 to 23, which the constant does not
  // reach, so the stages form -x * seed^2 from the negated operand, in two halves of the square.
  wire signed [42:0] low_product = s1_negated * $signed({1'b0, s1_square[15:0]});
  // The top bits of the high half lie above the kept error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [42:0] high_product = s1_negated * $signed({1'b0, s1_square[31:16]});
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [42:0] s2_low;
  reg signed  [33:0] s2_high;
  reg         [15:0] s2_seed;
  reg signed  [ 8:0] s2_half_exp;
  reg                s2_sign;
  reg         [ 1:0] s2_special;

  always @(posedge clk) begin
    if (en) begin
      s2_low <= low_product;
      s2_high <= high_product[33:0];
      s2_seed <= s1_seed;
      s2_half_exp <= s1_half_exp;
      s2_sign <= s1_sign;
      s2_special <= s1_special;
    end
  end

  // STAGE 3: ERROR TERM
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [49:0] error = {{7{s2_low[42]}}, s2_low} + {s2_high, 16'd0};
  /* verilator lint_on UNUSEDSIGNAL */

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
    if (en) begin
      s4_error <= s3_error;
      s4_square <= error_square[33:16];
      s4_seed <= s3_seed;
      s4_half_exp <= s3_half_exp;
      s4_sign <= s3_sign;
      s4_special <= s3_special;
    end
  end

  // STAGE 5: CORRECTION FACTOR
  wire [36:0] factor = 37'h8_0000_0000 + {{8{s4_error[26]}}, s4_error, 2'b00} + {18'd0, s4_square, 1'b0}
                       + {19'd0, s4_square};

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

  // STAGE 6: REFINEMENT
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [52:0] refined = s5_seed * s5_factor;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [31:0] s6_value;
  reg signed [8:0] s6_half_exp;
  reg s6_sign;
  reg [1:0] s6_special;

  always @(posedge clk) begin
    if (en) begin
      s6_value <= refined[52:21];
      s6_half_exp <= s5_half_exp;
      s6_sign <= s5_sign;
      s6_special <= s5_special;
    end
  end

  // STAGE 7: NORMALIZE
  wire [5:0] value_zeros;

  bw_lzc #(
      .W(32)
  ) u_value_lzc (
      .in   (s6_value),
      .count(value_zeros)
  );

  reg        [31:0] s7_value;
  reg signed [11:0] s7_exp;
  reg               s7_sign;
  reg        [ 1:0] s7_special;

  always @(posedge clk) begin
    if (en) begin
      s7_value <= s6_value << value_zeros;
      s7_exp <= 12'sd128 - {{3{s6_half_exp[8]}}, s6_half_exp} - $signed({6'd0, value_zeros});
      s7_sign <= s6_sign;
      s7_special <= s6_special;
    end
  end

  // STAGE 8: ROUND
  wire [31:0] rounded;
  reg  [31:0] s8_y;

  bw_fp32_round #(
      .SW       (32),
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
