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
  // compare only selects.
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
  reg [7:0] s1_exp;
  reg s1_subtract;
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
      s1_exp <= a_larger ? a_exp : b_exp;
      s1_subtract <= a[31] ^ b[31];
      s1_sign <= a_larger ? a[31] : b[31];
      s1_zero_sign <= a[31] & b[31];
      s1_nan <= a_nan | b_nan | (a_inf & b_inf & (a[31] ^ b[31]));
      s1_inf <= a_inf | b_inf;
      s1_inf_sign <= a_inf ? a[31] : b[31];
    end
  end

  // ALIGN AND ADD
  wire [26:0] smaller_shifted = {s1_smaller_sig, 3'b000} >> s1_shift;
  // The bits that fall below the sticky position are masked beside the shifter,
  // so the sticky bit reaches the adder with the shifted bits.
  wire [23:0] below_mask = 24'hFF_FFFF >> (5'd27 - s1_shift);
  wire smaller_sticky = |(s1_smaller_sig & below_mask);
  wire [26:0] smaller_aligned = {smaller_shifted[26:1], smaller_shifted[0] | smaller_sticky};
  wire [26:0] larger_aligned = {s1_larger_sig, 3'b000};
  wire [27:0] sum = s1_subtract ? {1'b0, larger_aligned} - {1'b0, smaller_aligned}
                                : {1'b0, larger_aligned} + {1'b0, smaller_aligned};

  // STAGE 2 REGISTERS
  reg [27:0] s2_sum;
  reg [7:0] s2_exp;
  reg s2_sign;
  reg s2_zero_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s2_sum <= sum;
      s2_exp <= s1_exp;
      s2_sign <= s1_sign;
      s2_zero_sign <= s1_zero_sign;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
    end
  end

  // NORMALIZE
  // The left shift stops at exponent 1, which leaves a subnormal sum with its
  // leading bit clear for the rounder.
  wire [4:0] lead_zeros;
  wire [7:0] left_limit = s2_exp - 8'd1;
  wire [7:0] left_shift = ({3'd0, lead_zeros} < left_limit) ? {3'd0, lead_zeros} : left_limit;
  wire carry = s2_sum[27];

  bw_lzc #(
      .W(27)
  ) u_lzc (
      .in   (s2_sum[26:0]),
      .count(lead_zeros)
  );

  // STAGE 3 REGISTERS
  reg [26:0] s3_sig;
  reg s3_sticky;
  reg signed [11:0] s3_exp;
  reg s3_sign;
  reg s3_nan;
  reg s3_inf;
  reg s3_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s3_sig <= carry ? s2_sum[27:1] : (s2_sum[26:0] << left_shift);
      s3_sticky <= carry & s2_sum[0];
      s3_exp <= carry ? $signed(
          {4'd0, s2_exp}
      ) + 12'sd1 : $signed(
          {4'd0, s2_exp}
      ) - $signed(
          {4'd0, left_shift}
      );
      s3_sign <= (s2_sum == 28'd0) ? s2_zero_sign : s2_sign;
      s3_nan <= s2_nan;
      s3_inf <= s2_inf;
      s3_inf_sign <= s2_inf_sign;
    end
  end

  // ROUND
  wire [31:0] rounded;

  bw_fp32_round #(
      .SW       (27),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (s3_sign),
      .exponent   (s3_exp),
      .significand(s3_sig),
      .sticky     (s3_sticky),
      .y          (rounded)
  );

  // STAGE 4 REGISTER
  reg [31:0] s4_y;

  always @(posedge clk) begin
    if (en) begin
      if (s3_nan) s4_y <= BW_FP32_QNAN;
      else if (s3_inf) s4_y <= {s3_inf_sign, 8'hFF, 23'd0};
      else s4_y <= rounded;
    end
  end

  assign y = s4_y;

endmodule
