// FP32 adder in four stages, bit for bit the shared adder with each of its stages split in two.
module bw_vec_add (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output reg  [31:0] y
);

  `include "bw_fp.vh"

  // OPERAND CLASSES AND ORDER
  wire a_max_exp = &a[30:23];
  wire b_max_exp = &b[30:23];
  wire a_nan = a_max_exp && (|a[22:0]);
  wire b_nan = b_max_exp && (|b[22:0]);
  wire a_inf = a_max_exp && !(|a[22:0]);
  wire b_inf = b_max_exp && !(|b[22:0]);
  wire a_larger = a[30:0] >= b[30:0];
  wire [31:0] larger = a_larger ? a : b;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] smaller = a_larger ? b : a;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] larger_exp = (larger[30:23] == 8'd0) ? 8'd1 : larger[30:23];
  wire [7:0] smaller_exp = (smaller[30:23] == 8'd0) ? 8'd1 : smaller[30:23];
  wire [7:0] exp_diff = larger_exp - smaller_exp;

  // STAGE 0 REGISTERS
  reg [23:0] s0_larger_sig;
  reg [23:0] s0_smaller_sig;
  reg [4:0] s0_shift;
  reg [7:0] s0_exp;
  reg s0_subtract;
  reg s0_sign;
  reg s0_zero_sign;
  reg s0_nan;
  reg s0_inf;
  reg s0_inf_sign;

  always @(posedge clk) begin
    s0_larger_sig <= {larger[30:23] != 8'd0, larger[22:0]};
    s0_smaller_sig <= {smaller[30:23] != 8'd0, smaller[22:0]};
    s0_shift <= (exp_diff > 8'd27) ? 5'd27 : exp_diff[4:0];
    s0_exp <= larger_exp;
    s0_subtract <= a[31] ^ b[31];
    s0_sign <= larger[31];
    s0_zero_sign <= a[31] & b[31];
    s0_nan <= a_nan | b_nan | (a_inf & b_inf & (a[31] ^ b[31]));
    s0_inf <= a_inf | b_inf;
    s0_inf_sign <= a_inf ? a[31] : b[31];
  end

  // ALIGN AND ADD
  wire [53:0] smaller_spread = {s0_smaller_sig, 3'b000, 27'd0} >> s0_shift;
  wire smaller_sticky = |smaller_spread[26:0];
  wire [26:0] smaller_aligned = {smaller_spread[53:28], smaller_spread[27] | smaller_sticky};
  wire [26:0] larger_aligned = {s0_larger_sig, 3'b000};
  wire [27:0] sum = s0_subtract ? {1'b0, larger_aligned} - {1'b0, smaller_aligned}
                                : {1'b0, larger_aligned} + {1'b0, smaller_aligned};

  // STAGE 1 REGISTERS
  reg [27:0] s1_sum;
  reg [7:0] s1_exp;
  reg s1_sign;
  reg s1_zero_sign;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;

  always @(posedge clk) begin
    s1_sum <= sum;
    s1_exp <= s0_exp;
    s1_sign <= s0_sign;
    s1_zero_sign <= s0_zero_sign;
    s1_nan <= s0_nan;
    s1_inf <= s0_inf;
    s1_inf_sign <= s0_inf_sign;
  end

  // NORMALIZE
  wire [4:0] lead_zeros;
  wire [7:0] left_limit = s1_exp - 8'd1;
  wire [7:0] left_shift = ({3'd0, lead_zeros} < left_limit) ? {3'd0, lead_zeros} : left_limit;
  wire carry = s1_sum[27];

  bw_lzc #(
      .W(27)
  ) u_lzc (
      .in   (s1_sum[26:0]),
      .count(lead_zeros)
  );

  // STAGE 2 REGISTERS
  reg [26:0] s2_sig;
  reg s2_sticky;
  reg signed [11:0] s2_exp;
  reg s2_sign;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;

  always @(posedge clk) begin
    s2_sig <= carry ? s1_sum[27:1] : (s1_sum[26:0] << left_shift);
    s2_sticky <= carry & s1_sum[0];
    s2_exp <= carry ? $signed({4'd0, s1_exp}) + 12'sd1 :
        $signed({4'd0, s1_exp}) - $signed({4'd0, left_shift});
    s2_sign <= (s1_sum == 28'd0) ? s1_zero_sign : s1_sign;
    s2_nan <= s1_nan;
    s2_inf <= s1_inf;
    s2_inf_sign <= s1_inf_sign;
  end

  // ROUND
  wire [31:0] rounded;

  bw_fp32_round #(
      .SW       (27),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (s2_sign),
      .exponent   (s2_exp),
      .significand(s2_sig),
      .sticky     (s2_sticky),
      .y          (rounded)
  );

  always @(posedge clk) begin
    if (s2_nan) y <= BW_FP32_QNAN;
    else if (s2_inf) y <= {s2_inf_sign, 8'hFF, 23'd0};
    else y <= rounded;
  end

endmodule
