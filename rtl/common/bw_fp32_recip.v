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
  wire signed [24:0] negated = 25'sd0 - $signed({1'b0, mantissa});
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

  reg signed [24:0] s1_negated;
  reg        [15:0] s1_seed;
  reg signed [ 9:0] s1_exp;
  reg               s1_sign;
  reg        [ 1:0] s1_special;

  always @(posedge clk) begin
    if (en) begin
      s1_negated <= negated;
      s1_seed <= seed;
      s1_exp <= exponent;
      s1_sign <= a[31];
      s1_special <= special;
    end
  end

  // STAGE 2: ERROR TERM
  // The error 2^39 - m * seed is kept only in bits 32 to 7, which the constant does not
  // reach, so the stage forms -m * seed from the negated significand and needs no subtractor.
  // The algorithm keeps only the reduced error bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [41:0] error = s1_negated * $signed({1'b0, s1_seed});
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [25:0] s2_error;
  reg         [15:0] s2_seed;
  reg signed  [ 9:0] s2_exp;
  reg                s2_sign;
  reg         [ 1:0] s2_special;

  always @(posedge clk) begin
    if (en) begin
      s2_error <= error[32:7];
      s2_seed <= s1_seed;
      s2_exp <= s1_exp;
      s2_sign <= s1_sign;
      s2_special <= s1_special;
    end
  end

  // STAGE 3: SQUARE AND SEED PRODUCT
  wire signed [17:0] error_top = s2_error[25:8];
  // Only the scaled square is kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [35:0] error_square = error_top * error_top;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [42:0] seed_error = $signed({1'b0, s2_seed}) * s2_error;

  reg signed  [42:0] s3_seed_error;
  reg         [15:0] s3_square;
  reg         [15:0] s3_seed;
  reg signed  [11:0] s3_exp;
  reg                s3_sign;
  reg         [ 1:0] s3_special;

  always @(posedge clk) begin
    if (en) begin
      s3_seed_error <= seed_error;
      s3_square <= error_square[31:16];
      s3_seed <= s2_seed;
      s3_exp <= 12'sd126 - {{2{s2_exp[9]}}, s2_exp};
      s3_sign <= s2_sign;
      s3_special <= s2_special;
    end
  end

  // STAGE 4: FIRST-ORDER SUM AND SECOND-ORDER PRODUCT
  // The refinement seed * (2^32 + e + e^2) is summed as seed * (2^32 + e) plus seed * e^2.
  wire       [49:0] first_order = {2'd0, s3_seed, 32'd0} + {{7{s3_seed_error[42]}}, s3_seed_error};
  wire       [31:0] second_order = s3_seed * s3_square;

  reg        [49:0] s4_first;
  reg        [31:0] s4_second;
  reg signed [11:0] s4_exp;
  reg               s4_sign;
  reg        [ 1:0] s4_special;

  always @(posedge clk) begin
    if (en) begin
      s4_first <= first_order;
      s4_second <= second_order;
      s4_exp <= s3_exp;
      s4_sign <= s3_sign;
      s4_special <= s3_special;
    end
  end

  // STAGE 5: REFINEMENT
  // Products are truncated by the algorithm.
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [49:0] refined = s4_first + {18'd0, s4_second};
  /* verilator lint_on UNUSEDSIGNAL */

  reg        [29:0] s5_value;
  reg signed [11:0] s5_exp;
  reg               s5_sign;
  reg        [ 1:0] s5_special;

  always @(posedge clk) begin
    if (en) begin
      s5_value <= refined[47:18];
      s5_exp <= s4_exp;
      s5_sign <= s4_sign;
      s5_special <= s4_special;
    end
  end

  // STAGE 6: ROUND
  // For every normalized significand the refined value lies in [2^29, 2^30),
  // so its leading one is bit 29 and no leading-zero count is needed.
  wire [31:0] rounded;
  reg  [31:0] s6_y;

  bw_fp32_round #(
      .SW       (30),
      .SUBNORMAL(1)
  ) u_round (
      .sign       (s5_sign),
      .exponent   (s5_exp),
      .significand(s5_value),
      .sticky     (1'b0),
      .y          (rounded)
  );

  always @(posedge clk) begin
    if (en) begin
      case (s5_special)
        SPECIAL_NAN: s6_y <= BW_FP32_QNAN;
        SPECIAL_INF: s6_y <= {s5_sign, 8'hFF, 23'd0};
        SPECIAL_ZERO: s6_y <= {s5_sign, 31'd0};
        default: s6_y <= rounded;
      endcase
    end
  end

  assign y = s6_y;

endmodule
