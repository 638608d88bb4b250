// FP16 multiply with FP32 accumulate in three stages: exact product, one rounding.
module bw_fp16_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [15:0] a,
    input  wire [15:0] b,
    input  wire [31:0] c,
    output wire        out_valid,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  reg [BW_FP16_MAC_LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {BW_FP16_MAC_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[BW_FP16_MAC_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP16_MAC_LAT-1];

  // OPERAND CLASSES
  wire a_max_exp = &a[14:10];
  wire b_max_exp = &b[14:10];
  wire c_max_exp = &c[30:23];
  wire a_nan = a_max_exp && (|a[9:0]);
  wire b_nan = b_max_exp && (|b[9:0]);
  wire c_nan = c_max_exp && (|c[22:0]);
  wire a_inf = a_max_exp && !(|a[9:0]);
  wire b_inf = b_max_exp && !(|b[9:0]);
  wire c_inf = c_max_exp && !(|c[22:0]);
  wire a_zero = (a[14:0] == 15'd0);
  wire b_zero = (b[14:0] == 15'd0);
  wire product_sign = a[15] ^ b[15];
  wire product_nan = a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
  wire product_inf = a_inf | b_inf;

  // ALIGNMENT
  // The sum is formed in a 51-bit window whose bit 49 holds the leading bit of
  // the operand with the larger exponent: the normalized product, or c when
  // its exponent is above the product's. c is shifted into place beside the
  // multiplier, and the product is placed through its multiplier operand b,
  // which is shifted left before the partial products are formed. The
  // product's exponent depends on the leading zeros of subnormal factors, but
  // the shift of b that places the product under c does not.
  wire [10:0] a_raw = {a[14:10] != 5'd0, a[9:0]};
  wire [10:0] b_raw = {b[14:10] != 5'd0, b[9:0]};
  wire [4:0] a_exp = (a[14:10] == 5'd0) ? 5'd1 : a[14:10];
  wire [4:0] b_exp = (b[14:10] == 5'd0) ? 5'd1 : b[14:10];
  wire [3:0] a_zeros;
  wire [3:0] b_zeros;
  wire [23:0] c_sig = {c[30:23] != 8'd0, c[22:0]};
  wire [7:0] c_exp = (c[30:23] == 8'd0) ? 8'd1 : c[30:23];

  bw_lzc #(
      .W(11)
  ) u_a_lzc (
      .in   (a_raw),
      .count(a_zeros)
  );

  bw_lzc #(
      .W(11)
  ) u_b_lzc (
      .in   (b_raw),
      .count(b_zeros)
  );

  // Biased exponent of bit 21 of the normalized product.
  wire signed [10:0] product_exp = $signed(
      {6'd0, a_exp}
  ) + $signed(
      {6'd0, b_exp}
  ) - $signed(
      {7'd0, a_zeros}
  ) - $signed(
      {7'd0, b_zeros}
  ) + 11'sd98;
  wire signed [10:0] c_over = $signed({3'd0, c_exp}) - product_exp;
  wire c_larger = c_over > 11'sd0;
  wire product_below = c_over > 11'sd27;
  wire [5:0] normal_shift = {2'd0, a_zeros} + {2'd0, b_zeros} + 6'd28;
  // Only the low bits of the shift are used, where the product lies in the window.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [10:0] under_shift = $signed(
      {6'd0, a_exp}
  ) + $signed(
      {6'd0, b_exp}
  ) - $signed(
      {3'd0, c_exp}
  ) + 11'sd126;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] b_shift = c_larger ? under_shift[5:0] : normal_shift;
  wire [49:0] b_placed = (c_larger && product_below) ? 50'd0 : {39'd0, b_raw} << b_shift;
  wire signed [10:0] c_under = product_exp - $signed({3'd0, c_exp});
  wire [5:0] c_shift = c_larger ? 6'd0 : (c_under > 11'sd50) ? 6'd50 : c_under[5:0];
  wire [49:0] c_placed = {c_sig, 26'd0} >> c_shift;
  // Bit i of c falls below the window when i < c_shift - 26, so the sticky bit
  // is found from the trailing zeros of c beside the shifter.
  wire [4:0] c_trailing;
  wire [23:0] c_reversed;
  wire c_sticky = (c_sig != 24'd0) && ({1'b0, c_trailing} + 6'd26 < c_shift);

  genvar i;

  generate
    for (i = 0; i < 24; i = i + 1) begin : g_reverse
      assign c_reversed[i] = c_sig[23-i];
    end
  endgenerate

  bw_lzc #(
      .W(24)
  ) u_c_tzc (
      .in   (c_reversed),
      .count(c_trailing)
  );
  wire product_sticky = c_larger && product_below && !(a_zero || b_zero);
  wire [51:0] product_sum;
  wire [51:0] product_carry;

  bw_mul_csa #(
      .AW(50),
      .BW(11),
      .W (52)
  ) u_product (
      .a    (b_placed),
      .b    (a_raw),
      .sum  (product_sum),
      .carry(product_carry)
  );

  // MERGE
  // A product below the window, or bits of c shifted out of it, leave a
  // sticky bit at bit 0, far below every rounding place. For a difference c
  // enters complemented, and the next stage adds the pair with and without the
  // carry in, which gives p - c and, complemented, c - p.
  wire subtract = product_sign ^ c[31];
  wire [51:0] product_row = {product_sum[51:1], product_sum[0] | product_sticky};
  wire [51:0] c_row = {2'd0, c_placed[49:1], c_placed[0] | c_sticky} ^ {52{subtract}};
  wire [51:0] merged_sum = product_row ^ product_carry ^ c_row;
  wire [50:0] merged_majority = (product_row[50:0] & product_carry[50:0]) |
      (product_row[50:0] & c_row[50:0]) | (product_carry[50:0] & c_row[50:0]);

  // STAGE 1 REGISTERS
  reg [51:0] s1_sum;
  reg [51:0] s1_carry;
  reg [7:0] s1_exp;
  reg s1_subtract;
  reg s1_product_sign;
  reg s1_product_zero;
  reg [31:0] s1_c;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s1_sum <= merged_sum;
      s1_carry <= {merged_majority, 1'b0};
      s1_exp <= c_larger ? c_exp : product_exp[7:0];
      s1_subtract <= subtract;
      s1_product_sign <= product_sign;
      s1_product_zero <= a_zero | b_zero;
      s1_c <= c;
      s1_nan <= product_nan | c_nan | (product_inf & c_inf & (product_sign ^ c[31]));
      s1_inf <= product_inf | c_inf;
      s1_inf_sign <= product_inf ? product_sign : c[31];
    end
  end

  // SUM
  // Of the two differences the one that is not negative is kept. Each add is
  // split into halves, the upper one for both carries, because a single carry
  // chain of this width was built just to meet the estimate of the layout
  // and missed the clock.
  wire [26:0] low_plain = {1'b0, s1_sum[25:0]} + {1'b0, s1_carry[25:0]};
  wire [26:0] low_up = {1'b0, s1_sum[25:0]} + {1'b0, s1_carry[25:0]} + 27'd1;
  wire [25:0] high_plain = s1_sum[51:26] + s1_carry[51:26];
  wire [25:0] high_up = s1_sum[51:26] + s1_carry[51:26] + 26'd1;
  wire [51:0] sum_plain = {low_plain[26] ? high_up : high_plain, low_plain[25:0]};
  // Bit 51 of the incremented sum is unused, because p - c is kept only when positive.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [51:0] sum_up = {low_up[26] ? high_up : high_plain, low_up[25:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [50:0] forward = s1_subtract ? sum_up[50:0] : sum_plain[50:0];
  wire [50:0] backward = ~sum_plain[50:0];
  wire use_backward = s1_subtract && sum_plain[51];

  // STAGE 2 REGISTERS
  reg [50:0] s2_magnitude;
  reg s2_sign;
  reg [7:0] s2_exp;
  reg s2_zero_sign;
  reg s2_product_zero;
  reg [31:0] s2_c;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;

  always @(posedge clk) begin
    if (en) begin
      s2_magnitude <= use_backward ? backward : forward;
      s2_sign <= use_backward ? s1_c[31] : s1_product_sign;
      s2_exp <= s1_exp;
      s2_zero_sign <= s1_product_sign & s1_c[31];
      s2_product_zero <= s1_product_zero;
      s2_c <= s1_c;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
    end
  end

  // FAR NORMALIZE AND ROUND
  // The leading bit of a sum, or of a difference that cancels at most two
  // bits, lies in bits 50 to 47.
  reg [26:0] far_sig;
  reg far_sticky;
  reg signed [11:0] far_exp;
  wire far_case = |s2_magnitude[50:47];
  wire [31:0] far_rounded;

  always @(*) begin
    if (s2_magnitude[50]) begin
      far_sig = s2_magnitude[50:24];
      far_sticky = |s2_magnitude[23:0];
      far_exp = $signed({4'd0, s2_exp}) + 12'sd1;
    end else if (s2_magnitude[49]) begin
      far_sig = s2_magnitude[49:23];
      far_sticky = |s2_magnitude[22:0];
      far_exp = $signed({4'd0, s2_exp});
    end else if (s2_magnitude[48]) begin
      far_sig = s2_magnitude[48:22];
      far_sticky = |s2_magnitude[21:0];
      far_exp = $signed({4'd0, s2_exp}) - 12'sd1;
    end else begin
      far_sig = s2_magnitude[47:21];
      far_sticky = |s2_magnitude[20:0];
      far_exp = $signed({4'd0, s2_exp}) - 12'sd2;
    end
  end

  bw_fp32_round #(
      .SW       (27),
      .SUBNORMAL(0)
  ) u_round (
      .sign       (s2_sign),
      .exponent   (far_exp),
      .significand(far_sig),
      .sticky     (far_sticky),
      .y          (far_rounded)
  );

  // NEAR NORMALIZE
  // A difference that cancels more bits comes from operands whose exponents
  // differ by at most two, so none of its bits lies below bit 24 and it is
  // exact. It never reaches the subnormal range.
  wire [5:0] near_zeros;
  // Bits below 23 of the shifted difference are always zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [46:0] near_sig = s2_magnitude[46:0] << near_zeros;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] near_exp = s2_exp - 8'd3 - {2'd0, near_zeros};
  wire near_zero = (s2_magnitude[46:0] == 47'd0);
  wire [31:0] near_value = near_zero ? {s2_zero_sign, 31'd0} : {s2_sign, near_exp, near_sig[45:23]};

  bw_lzc #(
      .W(47)
  ) u_near_lzc (
      .in   (s2_magnitude[46:0]),
      .count(near_zeros)
  );

  // STAGE 3 REGISTER
  reg [31:0] s3_y;

  always @(posedge clk) begin
    if (en) begin
      if (s2_nan) s3_y <= BW_FP32_QNAN;
      else if (s2_inf) s3_y <= {s2_inf_sign, 8'hFF, 23'd0};
      else if (s2_product_zero) s3_y <= (s2_c[30:0] == 31'd0) ? {s2_zero_sign, 31'd0} : s2_c;
      else if (far_case) s3_y <= far_rounded;
      else s3_y <= near_value;
    end
  end

  assign y = s3_y;

endmodule
