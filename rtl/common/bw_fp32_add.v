// FP32 adder, two stages: align and add, then normalize and round.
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

  // OPERAND CLASSES
  wire a_max_exp = &a[30:23];
  wire b_max_exp = &b[30:23];
  wire a_nan = a_max_exp && (|a[22:0]);
  wire b_nan = b_max_exp && (|b[22:0]);
  wire a_inf = a_max_exp && !(|a[22:0]);
  wire b_inf = b_max_exp && !(|b[22:0]);
  wire subtract = a[31] ^ b[31];

  // ORDER BY MAGNITUDE
  wire a_larger = a[30:0] >= b[30:0];
  wire [31:0] larger = a_larger ? a : b;
  // The sign comes from the larger operand.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] smaller = a_larger ? b : a;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] larger_exp = (larger[30:23] == 8'd0) ? 8'd1 : larger[30:23];
  wire [7:0] smaller_exp = (smaller[30:23] == 8'd0) ? 8'd1 : smaller[30:23];
  wire [23:0] larger_sig = {larger[30:23] != 8'd0, larger[22:0]};
  wire [23:0] smaller_sig = {smaller[30:23] != 8'd0, smaller[22:0]};
  wire [7:0] exp_diff = larger_exp - smaller_exp;

  // ALIGN SMALLER OPERAND
  wire [4:0] shift = (exp_diff > 8'd27) ? 5'd27 : exp_diff[4:0];
  wire [53:0] smaller_spread = {smaller_sig, 3'b000, 27'd0} >> shift;
  wire smaller_sticky = |smaller_spread[26:0];
  wire [26:0] smaller_aligned = {smaller_spread[53:28], smaller_spread[27] | smaller_sticky};
  wire [26:0] larger_aligned = {larger_sig, 3'b000};

  // ADD OR SUBTRACT
  wire [27:0] sum = subtract ? {1'b0, larger_aligned} - {1'b0, smaller_aligned}
                             : {1'b0, larger_aligned} + {1'b0, smaller_aligned};

  // STAGE 1 REGISTERS
  reg s1_valid;
  reg [27:0] s1_sum;
  reg [7:0] s1_exp;
  reg s1_sign;
  reg s1_zero_sign;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (en) s1_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (en) begin
      s1_sum <= sum;
      s1_exp <= larger_exp;
      s1_sign <= larger[31];
      s1_zero_sign <= a[31] & b[31];
      s1_nan <= a_nan | b_nan | (a_inf & b_inf & subtract);
      s1_inf <= a_inf | b_inf;
      s1_inf_sign <= a_inf ? a[31] : b[31];
    end
  end

  // NORMALIZE
  wire [4:0] lead_zeros;
  wire [7:0] left_limit = s1_exp - 8'd1;
  wire [7:0] left_shift = ({3'd0, lead_zeros} < left_limit) ? {3'd0, lead_zeros} : left_limit;
  wire [26:0] left_sig = s1_sum[26:0] << left_shift;
  wire carry = s1_sum[27];
  wire [26:0] norm_sig = carry ? s1_sum[27:1] : left_sig;
  wire norm_sticky = carry & s1_sum[0];
  wire signed [11:0] norm_exp = carry ? $signed(
      {4'd0, s1_exp}
  ) + 12'sd1 : $signed(
      {4'd0, s1_exp}
  ) - $signed(
      {4'd0, left_shift}
  );
  wire result_zero = (s1_sum == 28'd0);
  wire [31:0] rounded;

  bw_lzc #(
      .W(27)
  ) u_lzc (
      .in   (s1_sum[26:0]),
      .count(lead_zeros)
  );

  bw_fp32_round #(
      .SW       (27),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (result_zero ? s1_zero_sign : s1_sign),
      .exponent   (norm_exp),
      .significand(norm_sig),
      .sticky     (norm_sticky),
      .y          (rounded)
  );

  // STAGE 2 REGISTERS
  reg        s2_valid;
  reg [31:0] s2_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s2_valid <= 1'b0;
    else if (en) s2_valid <= s1_valid;
  end

  always @(posedge clk) begin
    if (en) begin
      if (s1_nan) s2_y <= BW_FP32_QNAN;
      else if (s1_inf) s2_y <= {s1_inf_sign, 8'hFF, 23'd0};
      else s2_y <= rounded;
    end
  end

  assign out_valid = s2_valid;
  assign y = s2_y;

endmodule
