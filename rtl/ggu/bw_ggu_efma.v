// Extended-precision multiply-add rnd48(a * b + c) in five stages, a in FP32, b and c in E48.
module bw_ggu_efma (
    input  wire               clk,
    input  wire               en,
    input  wire        [31:0] a,       // finite FP32
    input  wire               b_sign,
    input  wire signed [15:0] b_exp,   // weight of b_man bit 0
    input  wire        [47:0] b_man,   // need not be normalized
    input  wire               c_sign,
    input  wire signed [15:0] c_exp,
    input  wire        [47:0] c_man,   // normalized or zero
    output wire               y_sign,  // BW_GGU_EFMA_LAT - 1 cycles after the operands
    output wire signed [15:0] y_exp,
    output wire        [47:0] y_man
);

  localparam WIN = 128;

  // STAGE 1: PRODUCT IN CARRY-SAVE FORM AND ALIGNMENT
  wire        [ 7:0] a_field = a[30:23];
  wire        [23:0] a_man = {(a_field != 8'd0), a[22:0]};
  wire signed [15:0] a_exp = $signed({8'd0, (a_field == 8'd0) ? 8'd1 : a_field}) - 16'sd150;
  wire signed [15:0] p_exp = a_exp + b_exp;
  wire signed [15:0] delta = p_exp - c_exp;
  wire               p_zero = ~|a_man | ~|b_man;
  wire               c_zero = ~|c_man;

  // The window is anchored at the larger of the product top (p_exp + 72) and
  // the addend top (c_exp + 48), so the other operand alone needs a shifter.
  wire               p_anchor = !p_zero && (c_zero || (delta > -16'sd24));

  wire        [71:0] product_sum;
  wire        [71:0] product_carry;

  reg         [71:0] s1_sum;
  reg         [71:0] s1_carry;
  reg                s1_p_sign;
  reg                s1_p_zero;
  reg                s1_c_sign;
  reg                s1_c_zero;
  reg         [47:0] s1_c_man;
  reg signed  [15:0] s1_p_shift;
  reg signed  [15:0] s1_c_shift;
  reg signed  [15:0] s1_window_lsb;

  always @(posedge clk) begin
    if (en) begin
      s1_sum        <= product_sum;
      s1_carry      <= product_carry;
      s1_p_sign     <= a[31] ^ b_sign;
      s1_p_zero     <= p_zero;
      s1_c_sign     <= c_sign;
      s1_c_zero     <= c_zero;
      s1_c_man      <= c_man;
      s1_p_shift    <= p_anchor ? 16'sd56 : delta + 16'sd80;
      s1_c_shift    <= p_anchor ? 16'sd56 - delta : 16'sd80;
      s1_window_lsb <= p_anchor ? p_exp - 16'sd56 : c_exp - 16'sd80;
    end
  end

  // STAGE 2: PRODUCT AND OPERANDS ON THE WINDOW
  wire [    71:0] p_man = s1_sum + s1_carry;

  // A product that falls below the window is replaced by a sticky one. The
  // addend is then normalized and at least eight bits above it, so its exact
  // bits cannot change the rounded sum, and no right shifter is needed.
  reg  [ WIN-1:0] p_aligned;
  reg  [ WIN-1:0] c_aligned;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [WIN+71:0] spill;  // shift workspace, only its low bits are read
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    p_aligned = {WIN{1'b0}};
    c_aligned = {WIN{1'b0}};
    spill = {(WIN + 72) {1'b0}};
    if (!s1_p_zero) begin
      if (s1_p_shift >= 0) begin
        p_aligned = {{(WIN - 72) {1'b0}}, p_man} << s1_p_shift[5:0];
      end else begin
        p_aligned = {{(WIN - 1) {1'b0}}, 1'b1};
      end
    end
    if (!s1_c_zero) begin
      if (s1_c_shift >= 0) begin
        c_aligned = {{(WIN - 48) {1'b0}}, s1_c_man} << s1_c_shift;
      end else if (s1_c_shift > -48) begin
        spill = {{(WIN - 24) {1'b0}}, s1_c_man, 48'd0} >> (-s1_c_shift);
        c_aligned = spill[WIN+47:48] | {{(WIN - 1) {1'b0}}, (|spill[47:0])};
      end else begin
        c_aligned = {{(WIN - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // product of stage 1, reduced to carry-save form
  bw_mul_csa #(
      .AW(48),
      .BW(24)
  ) u_product (
      .a    (b_man),
      .b    (a_man),
      .sum  (product_sum),
      .carry(product_carry)
  );

  // The addend is complemented here for a subtraction, so the sign decision
  // does not fan out in front of the adders of the next stage.
  wire                 subtract = s1_p_sign ^ s1_c_sign;

  reg        [WIN-1:0] s2_p;
  reg        [WIN-1:0] s2_c_term;
  reg                  s2_subtract;
  reg                  s2_p_sign;
  reg signed [   15:0] s2_window_lsb;

  always @(posedge clk) begin
    if (en) begin
      s2_p          <= p_aligned;
      s2_c_term     <= subtract ? ~c_aligned : c_aligned;
      s2_subtract   <= subtract;
      s2_p_sign     <= s1_p_sign;
      s2_window_lsb <= s1_window_lsb;
    end
  end

  // STAGE 3: SIGNED SUM AS SIGN AND MAGNITUDE
  // p + c or p - c comes from one adder and c - p from another, and the next
  // stage picks the positive one, so no negation follows an add.
  wire [WIN+1:0] first_sum = {2'b00, s2_p} + {1'b0, s2_subtract, s2_c_term} +
      {{(WIN + 1) {1'b0}}, s2_subtract};

  // c - p is the complement of p + ~c, and it is used only when it is positive,
  // so it needs no sign bit.
  wire [WIN-1:0] c_minus_p = ~(s2_p + s2_c_term);
  // The sign of the sum is decided in the next stage from registered flags,
  // so that only the pick of the positive sum follows the carry out here.
  wire p_below = s2_subtract && !first_sum[WIN+1];

  reg [WIN:0] s3_first;
  reg [WIN-1:0] s3_second;
  reg s3_take_second;
  reg s3_equal;
  reg s3_nonzero;
  reg s3_subtract;
  reg s3_p_sign;
  reg signed [15:0] s3_window_lsb;

  always @(posedge clk) begin
    if (en) begin
      s3_first       <= first_sum[WIN:0];
      s3_second      <= c_minus_p;
      s3_take_second <= p_below;
      s3_equal       <= &(s2_p ^ s2_c_term);
      s3_nonzero     <= (|s2_p) || (|s2_c_term);
      s3_subtract    <= s2_subtract;
      s3_p_sign      <= s2_p_sign;
      s3_window_lsb  <= s2_window_lsb;
    end
  end

  // STAGE 4: NORMALIZE
  // The shift is split at 16 bits. This stage finds the 16-bit group that
  // holds the leading one (group 0 is bits 128 to 113) and shifts by whole
  // groups. Both candidates are searched, so the pick does not delay it.
  wire [WIN:0] second_wide = {1'b0, s3_second};
  wire [WIN:0] magnitude = s3_take_second ? second_wide : s3_first;
  wire [  8:0] first_groups;
  wire [  8:0] second_groups;

  genvar group;
  generate
    for (group = 0; group < 8; group = group + 1) begin : g_group
      assign first_groups[group]  = |s3_first[WIN-16*group-:16];
      assign second_groups[group] = |second_wide[WIN-16*group-:16];
    end
  endgenerate

  assign first_groups[8]  = s3_first[0];
  assign second_groups[8] = s3_second[0];

  wire    [8:0] groups = s3_take_second ? second_groups : first_groups;
  reg     [3:0] coarse_zeros;
  reg           coarse_low;
  integer       index;

  always @(*) begin
    coarse_zeros = 4'd8;
    for (index = 8; index >= 0; index = index - 1) begin
      if (groups[index]) coarse_zeros = index[3:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [  WIN:0] coarse = magnitude << {coarse_zeros, 4'd0};  // only its top 65 bits are kept
  /* verilator lint_on UNUSEDSIGNAL */

  // The count inside each group is formed for every group, and the one of the
  // leading group is picked beside the coarse shift.
  wire [4*9-1:0] group_counts;

  generate
    for (group = 0; group < 9; group = group + 1) begin : g_count
      /* verilator lint_off UNUSEDSIGNAL */
      wire [4:0] count;  // 16 only for an empty group, which is never picked
      /* verilator lint_on UNUSEDSIGNAL */

      if (group < 8) begin : g_full
        bw_lzc #(
            .W(16)
        ) u_lzc (
            .in   (magnitude[WIN-16*group-:16]),
            .count(count)
        );
      end else begin : g_last
        assign count = 5'd0;
      end

      assign group_counts[4*group+:4] = count[3:0];
    end
  endgenerate

  wire [3:0] fine_zeros = group_counts[4*coarse_zeros+:4];
  wire [7:0] zeros = {coarse_zeros, fine_zeros};

  // Bits that the coarse shift leaves below bit 64 can only be sticky bits.
  always @(*) begin
    case (coarse_zeros)
      4'd0: coarse_low = |magnitude[63:0];
      4'd1: coarse_low = |magnitude[47:0];
      4'd2: coarse_low = |magnitude[31:0];
      4'd3: coarse_low = |magnitude[15:0];
      default: coarse_low = 1'b0;
    endcase
  end

  // The fine shift follows at once, so the leading one leaves this stage on
  // bit 64 and the rounding sees fixed places.
  wire [64:0] normalized = coarse[WIN:64] << fine_zeros;

  wire p_above = s3_subtract && !s3_take_second && !s3_equal;
  wire negative = !s3_subtract ? (s3_p_sign && s3_nonzero) : (s3_p_sign ? p_above : s3_take_second);

  reg [64:0] s4_normalized;
  reg s4_coarse_low;
  reg s4_zero;
  reg s4_sign;
  reg [7:0] s4_zeros;
  reg signed [15:0] s4_window_lsb;

  always @(posedge clk) begin
    if (en) begin
      s4_normalized <= normalized;
      s4_coarse_low <= coarse_low;
      s4_zero       <= ~|groups;
      s4_sign       <= negative;
      s4_zeros      <= zeros;
      s4_window_lsb <= s3_window_lsb;
    end
  end

  // STAGE 5: ROUND TO 48 BITS
  wire [47:0] kept = s4_normalized[64:17];
  wire guard = s4_normalized[16];
  wire sticky = (|s4_normalized[15:0]) | s4_coarse_low;
  wire round_up = guard & (sticky | kept[0]);
  wire [47:0] rounded = kept + {47'd0, round_up};

  // exponent of the leading bit, and of the carry out of the rounding
  wire signed [15:0] msb_exp = s4_window_lsb + 16'sd81 - $signed({8'd0, s4_zeros});
  wire signed [15:0] carry_exp = s4_window_lsb + 16'sd82 - $signed({8'd0, s4_zeros});

  // A carry out of the rounding leaves every lower bit clear, and a zero sum
  // rounds to zero, so the significand needs no select behind the increment.
  // The carry is decoded from the kept bits, not taken from the adder.
  wire carry_out = (&kept) & round_up;

  assign y_sign = s4_sign;
  assign y_man  = {rounded[47] | carry_out, rounded[46:0]};
  assign y_exp  = s4_zero ? 16'sd0 : carry_out ? carry_exp : msb_exp;

endmodule
