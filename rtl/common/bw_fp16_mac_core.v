// FP16 multiply with FP32 accumulate in three stages: exact product, one rounding.
module bw_fp16_mac_core #(
    parameter DEFER_ROUND = 0  // 1 leaves the rounding increment to the next operation
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [15:0] a,
    input  wire [15:0] b,
    input  wire [31:0] c,
    input  wire        c_up,       // c is one unit in its last place above its bits
    output wire        out_valid,
    output wire [31:0] y,
    output wire        y_up        // y is one unit in its last place above its bits
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  // The sum is formed in a window of 74 bits plus a sign bit. The product stays
  // at bits 47:26 and c is shifted right from bits 73:50. The lowest leading
  // bit of a product (two subnormal factors) is bit 26, so 24 bits and a guard
  // bit always fit under it. Bits of c that fall below bit 1 are folded into
  // bit 0 as a sticky bit, which keeps a borrow through the window exact.
  localparam HALF_W = 11;
  localparam SIG_W = 24;
  localparam FRAC_W = SIG_W - 1;
  localparam PROD_W = 2 * HALF_W;
  localparam PROD_LSB = 26;
  localparam WIN_W = 74;
  localparam SUM_W = WIN_W + 2;  // two's complement sum with a carry bit
  localparam MAG_W = WIN_W + 1;
  localparam [6:0] ALIGN_MAX = 7'd74;
  localparam signed [9:0] ALIGN_LIMIT = 10'sd74;
  localparam [6:0] STICKY_BASE = 7'd49;  // c bits under this shift step fall below bit 1
  localparam EXP_W = 10;
  localparam LZ_W = 7;
  localparam LZ_SPAN = 1 << LZ_W;
  localparam PREFIX_LEVELS = 7;  // spans of 1 to 64 cover the 76-bit sum
  localparam NORM_W = MAG_W + 2;  // the anticipated leading bit lands on bit NORM_W - 2
  localparam KEEP_W = SIG_W + 3;  // shifter bits kept, NORM_W - 1 down to the lowest guard bit
  localparam LOW_W = NORM_W - KEEP_W;  // shifter bits under the lowest guard bit
  localparam ROUND_W = 31;
  localparam ROUND_LEVELS = 5;  // spans of 1 to 16 cover the 31-bit increment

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
  wire c_zero_bits = (c[30:0] == 31'd0);

  // PENDING INCREMENT OF C
  // With DEFER_ROUND the previous result comes truncated, with its rounding increment in c_up,
  // and the increment is made here on the significand, ahead of the alignment. A carry out of
  // the significand moves c to the next binade, and from the largest finite value to infinity.
  // A subnormal c that reaches 2^-126 needs no change of exponent, because c_exp already
  // counts it as 1.
  wire pending = (DEFER_ROUND != 0) && c_up;
  wire c_carry = pending && (&c[22:0]) && (c[30:23] != 8'd0);
  wire c_zero = c_zero_bits && !pending;
  wire c_inf_up = c_carry && (c[30:23] == 8'hFE);
  wire c_infinite = c_inf || c_inf_up;

  wire product_sign = a[15] ^ b[15];
  wire subtract = product_sign ^ c[31];
  wire product_inf = a_inf | b_inf;
  wire product_zero = a_zero | b_zero;
  wire invalid = a_nan | b_nan | c_nan | (a_inf & b_zero) | (b_inf & a_zero) |
                 (product_inf & c_infinite & subtract);

  wire [HALF_W-1:0] a_sig = {a[14:10] != 5'd0, a[9:0]};
  wire [HALF_W-1:0] b_sig = {b[14:10] != 5'd0, b[9:0]};
  wire [SIG_W-1:0] c_sig_bits = {c[30:23] != 8'd0, c[22:0]};
  wire [SIG_W-1:0] c_sig_plus_one = c_sig_bits + {{(SIG_W - 1) {1'b0}}, 1'b1};
  wire [SIG_W-1:0] c_sig = !pending ? c_sig_bits : c_carry ? {1'b1, {FRAC_W{1'b0}}} : c_sig_plus_one;
  wire [4:0] a_exp = (a[14:10] == 5'd0) ? 5'd1 : a[14:10];
  wire [4:0] b_exp = (b[14:10] == 5'd0) ? 5'd1 : b[14:10];
  wire [7:0] c_exp_bits = (c[30:23] == 8'd0) ? 8'd1 : c[30:23];
  wire [7:0] c_exp = c_exp_bits + {7'd0, c_carry};

  // PRODUCT
  wire [PROD_W-1:0] product_sum;
  wire [PROD_W-1:0] product_carry;

  bw_mul_csa #(
      .AW(HALF_W),
      .BW(HALF_W)
  ) u_product (
      .a    (b_sig),
      .b    (a_sig),
      .sum  (product_sum),
      .carry(product_carry)
  );

  // ADDEND ALIGNMENT
  // distance is how far c moves right from the top of the window. At or below
  // zero c is clamped to the top, where the whole product lies more than two
  // bits under its last bit and only acts as a sticky bit. A zero product
  // clamps too, so that c passes through exact.
  wire signed [EXP_W-1:0] a_exp_wide = {5'd0, a_exp};
  wire signed [EXP_W-1:0] b_exp_wide = {5'd0, b_exp};
  wire signed [EXP_W-1:0] c_exp_wide = {2'd0, c_exp};
  wire signed [EXP_W-1:0] c_exp_bits_wide = {2'd0, c_exp_bits};
  wire signed [EXP_W-1:0] carry_wide = {{(EXP_W - 1) {1'b0}}, c_carry};
  wire signed [EXP_W-1:0] distance = a_exp_wide + b_exp_wide - c_exp_bits_wide - carry_wide + 10'sd124;
  wire clamp = product_zero | ((distance <= 10'sd0) & !c_zero);
  wire [6:0] shift = (clamp || distance <= 10'sd0) ? 7'd0 :
                     (distance >= ALIGN_LIMIT) ? ALIGN_MAX : distance[6:0];
  wire [WIN_W-2:0] addend_high = {c_sig, {(WIN_W - 1 - SIG_W) {1'b0}}} >> shift;
  wire [4:0] c_trailing_zeros;
  wire [4:0] c_trailing_ones;
  wire [SIG_W-1:0] c_sig_reversed;

  // The sticky bit is taken from the trailing zeros of c, beside the shifter
  // rather than behind it. A subtracted c is inverted here, which keeps the
  // fan-out of the sign out of stage 2.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < SIG_W; bit_index = bit_index + 1) begin : g_reverse
      assign c_sig_reversed[bit_index] = c_sig_bits[SIG_W-1-bit_index];
    end
  endgenerate

  bw_lzc #(
      .W (SIG_W),
      .CW(5)
  ) u_trailing (
      .in   (c_sig_reversed),
      .count(c_trailing_zeros)
  );

  // The trailing zeros of c + 1 are the trailing ones of c, counted beside the increment.
  bw_lzc #(
      .W (SIG_W),
      .CW(5)
  ) u_trailing_ones (
      .in   (~c_sig_reversed),
      .count(c_trailing_ones)
  );

  wire [4:0] c_trailing = !pending ? c_trailing_zeros : c_carry ? 5'd23 : c_trailing_ones;

  wire addend_sticky = !c_zero && ({2'b00, c_trailing} + STICKY_BASE < shift);
  wire [WIN_W-1:0] addend_aligned = {addend_high, addend_sticky};
  wire [SUM_W-1:0] addend_signed = {2'b00, addend_aligned} ^ {SUM_W{subtract}};

  // Biased exponent of window bit 75, the top bit of the sum.
  wire signed [EXP_W-1:0] top_exp = clamp ? c_exp_wide + 10'sd2 : a_exp_wide + b_exp_wide + 10'sd126;

  // STAGE 1 REGISTERS
  reg [PROD_W-1:0] s1_sum;
  reg [PROD_W-1:0] s1_carry;
  reg [SUM_W-1:0] s1_addend;
  reg s1_subtract;
  reg s1_sign;
  reg signed [EXP_W-1:0] s1_top_exp;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;
  reg s1_product_zero;
  reg s1_c_zero;
  reg s1_zero_sign;
  reg [8:0] s1_c_head;  // sign and exponent field of c

  always @(posedge clk) begin
    if (en) begin
      s1_sum <= product_sum;
      s1_carry <= product_carry;
      s1_addend <= addend_signed;
      s1_subtract <= subtract;
      s1_sign <= product_sign;
      s1_top_exp <= top_exp;
      s1_nan <= invalid;
      s1_inf <= product_inf | c_infinite;
      s1_inf_sign <= product_inf ? product_sign : c[31];
      s1_product_zero <= product_zero;
      s1_c_zero <= c_zero;
      s1_zero_sign <= product_sign & c[31];
      s1_c_head <= {c[31], c_sig[SIG_W-1] ? c_exp : 8'd0};
    end
  end

  // MERGE
  // For a subtraction c comes inverted. With the carry-in the sum is the exact
  // difference, and when that is negative its magnitude is the complement of
  // the sum without the carry-in.
  wire [SUM_W-1:0] merge_a = {{(SUM_W - PROD_W - PROD_LSB) {1'b0}}, s1_sum, {PROD_LSB{1'b0}}};
  wire [SUM_W-1:0] merge_b = {{(SUM_W - PROD_W - PROD_LSB) {1'b0}}, s1_carry, {PROD_LSB{1'b0}}};
  wire [SUM_W-1:0] merge_c = s1_addend;
  wire [SUM_W-1:0] merge_sum = merge_a ^ merge_b ^ merge_c;
  wire [SUM_W-2:0] merge_majority = (merge_a[SUM_W-2:0] & merge_b[SUM_W-2:0]) |
                                    (merge_a[SUM_W-2:0] & merge_c[SUM_W-2:0]) |
                                    (merge_b[SUM_W-2:0] & merge_c[SUM_W-2:0]);
  wire [SUM_W-1:0] merge_carry = {merge_majority, 1'b0};

  // CARRY-PROPAGATE ADD
  // One parallel-prefix carry tree gives the sum with and without a carry-in.
  // It is written out so that synthesis does not fall back on a ripple carry.
  wire [SUM_W-1:0] prefix_generate[0:PREFIX_LEVELS];
  wire [SUM_W-1:0] prefix_transmit[0:PREFIX_LEVELS];
  wire [SUM_W-1:0] half_sum = merge_sum ^ merge_carry;

  assign prefix_generate[0] = merge_sum & merge_carry;
  assign prefix_transmit[0] = merge_sum | merge_carry;

  genvar level;
  generate
    for (level = 0; level < PREFIX_LEVELS; level = level + 1) begin : g_prefix
      localparam SPAN = 1 << level;
      assign prefix_generate[level+1] = prefix_generate[level] | (prefix_transmit[level] &
          {prefix_generate[level][SUM_W-1-SPAN:0], {SPAN{1'b0}}});
      assign prefix_transmit[level+1] = prefix_transmit[level] &
          {prefix_transmit[level][SUM_W-1-SPAN:0], {SPAN{1'b1}}};
    end
  endgenerate

  wire [SUM_W-2:0] carry_out = prefix_generate[PREFIX_LEVELS][SUM_W-2:0];
  wire [SUM_W-2:0] carry_out_plus_one = carry_out | prefix_transmit[PREFIX_LEVELS][SUM_W-2:0];
  wire [MAG_W-1:0] total = half_sum[MAG_W-1:0] ^ {carry_out[MAG_W-2:0], 1'b0};
  wire [SUM_W-1:0] total_plus_one = half_sum ^ {carry_out_plus_one, 1'b1};
  wire negative = s1_subtract & total_plus_one[SUM_W-1];
  wire [MAG_W-1:0] magnitude = negative ? ~total : s1_subtract ? total_plus_one[MAG_W-1:0] : total;

  // LEADING-ZERO ANTICIPATION
  // The marked position is the leading digit of the magnitude give or take
  // one, which stage 3 corrects.
  wire [SUM_W-1:0] lza_b = {merge_carry[SUM_W-1:1], s1_subtract};
  wire [SUM_W-1:1] lza_t = merge_sum[SUM_W-1:1] ^ lza_b[SUM_W-1:1];
  wire [SUM_W-1:0] lza_g = merge_sum & lza_b;
  wire [SUM_W-1:0] lza_z = ~(merge_sum | lza_b);
  wire [SUM_W-1:0] lza_t_above = {1'b0, lza_t};
  wire [SUM_W-1:0] lza_g_below = {lza_g[SUM_W-2:0], 1'b0};
  wire [SUM_W-1:0] lza_z_below = {lza_z[SUM_W-2:0], 1'b1};
  wire [SUM_W-1:0] lza_mark = (lza_t_above & ((lza_g & ~lza_z_below) | (lza_z & ~lza_g_below))) |
                              (~lza_t_above & ((lza_z & ~lza_z_below) | (lza_g & ~lza_g_below)));

  // LEADING-ZERO COUNT
  // A tree of pairs, each taking the count of its upper half when that half
  // holds a mark and of its lower half otherwise. The marks are padded to 128
  // bits at the bottom, so an empty vector counts 127 and shifts everything out.
  wire [LZ_SPAN-1:0] count_source = {lza_mark, {(LZ_SPAN - SUM_W) {1'b0}}};

  genvar node;
  generate
    for (level = 1; level <= LZ_W; level = level + 1) begin : g_count
      localparam NODES = LZ_SPAN >> level;
      // The flag of the root is unused, because an empty vector counts all ones.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [NODES-1:0] found;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [NODES*level-1:0] zeros;

      for (node = 0; node < NODES; node = node + 1) begin : g_node
        if (level == 1) begin : g_leaf
          assign found[node] = count_source[2*node+1] | count_source[2*node];
          assign zeros[node] = !count_source[2*node+1];
        end else begin : g_pair
          wire high_found = g_count[level-1].found[2*node+1];
          wire low_found = g_count[level-1].found[2*node];
          wire [level-2:0] high_zeros = g_count[level-1].zeros[(2*node+1)*(level-1)+:level-1];
          wire [level-2:0] low_zeros = g_count[level-1].zeros[2*node*(level-1)+:level-1];

          assign found[node] = high_found | low_found;
          assign zeros[node*level+:level] = high_found ? {1'b0, high_zeros} : {1'b1, low_zeros};
        end
      end
    end
  endgenerate

  wire [LZ_W-1:0] lza_zeros = g_count[LZ_W].zeros;

  // STAGE 2 REGISTERS
  // The count steers every bit of the shifter, so each half of the kept
  // shifter bits has its own copy, and the sticky mask and the exponent one more.
  reg [MAG_W-1:0] s2_magnitude;
  (* keep *) reg [LZ_W-1:0] s2_zeros;
  (* keep *) reg [LZ_W-1:0] s2_zeros_low;
  (* keep *) reg [LZ_W-1:0] s2_zeros_copy;
  reg s2_sign;
  reg signed [EXP_W-1:0] s2_top_exp;
  reg signed [EXP_W-1:0] s2_top_exp_up;
  reg signed [EXP_W-1:0] s2_top_exp_down;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;
  reg s2_product_zero;
  reg s2_c_zero;
  reg s2_zero_sign;
  reg [8:0] s2_c_head;

  always @(posedge clk) begin
    if (en) begin
      s2_magnitude <= magnitude;
      s2_zeros <= lza_zeros;
      s2_zeros_low <= lza_zeros;
      s2_zeros_copy <= lza_zeros;
      s2_sign <= s1_sign ^ negative;
      s2_top_exp <= s1_top_exp;
      s2_top_exp_up <= s1_top_exp + 10'sd1;
      s2_top_exp_down <= s1_top_exp - 10'sd1;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
      s2_product_zero <= s1_product_zero;
      s2_c_zero <= s1_c_zero;
      s2_zero_sign <= s1_zero_sign;
      s2_c_head <= s1_c_head;
    end
  end

  // NORMALIZE
  // A product of at least 2^-48 keeps every nonzero result far above the
  // subnormal range, so the shift needs no limit. Only the bits from the guard
  // bit up leave the shifter. The bits under them are masked and ORed beside
  // it, into the sticky bit of the lowest window.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NORM_W-1:0] shifted_high = {2'b00, s2_magnitude} << s2_zeros;
  wire [NORM_W-1:0] shifted_low = {2'b00, s2_magnitude} << s2_zeros_low;
  wire [NORM_W-1:0] shifted = {shifted_high[NORM_W-1:NORM_W-KEEP_W/2], shifted_low[NORM_W-KEEP_W/2-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KEEP_W-1:0] normalized = shifted[NORM_W-1:NORM_W-KEEP_W];
  wire [ LOW_W-1:0] low_mask;

  generate
    for (bit_index = 0; bit_index < LOW_W; bit_index = bit_index + 1) begin : g_low_mask
      localparam [LZ_W-1:0] LIMIT = LOW_W - bit_index;
      assign low_mask[bit_index] = s2_zeros_copy < LIMIT;
    end
  endgenerate

  wire low_sticky = |(s2_magnitude[LOW_W-1:0] & low_mask);

  // The exponent of each window and its overflow are formed beside the shifter, so that only
  // a select follows it.
  wire signed [EXP_W-1:0] zeros_wide = $signed({{(EXP_W - LZ_W) {1'b0}}, s2_zeros_copy});
  wire signed [EXP_W-1:0] exp_above = s2_top_exp_up - zeros_wide;
  wire signed [EXP_W-1:0] exp_at = s2_top_exp - zeros_wide;
  wire signed [EXP_W-1:0] exp_below = s2_top_exp_down - zeros_wide;
  wire overflow_above = exp_above >= 10'sd255;
  wire overflow_at = exp_at >= 10'sd255;
  wire overflow_below = exp_below >= 10'sd255;

  // WINDOW SELECT
  // The top three bits are one above, at and one below the anticipated
  // leading bit, which is not kept.
  reg [FRAC_W-1:0] round_fraction;
  reg round_guard;
  reg round_sticky;
  reg [7:0] round_exp;
  reg overflow;

  always @(*) begin
    if (normalized[KEEP_W-1]) begin
      round_fraction = normalized[KEEP_W-2:KEEP_W-SIG_W];
      round_guard = normalized[KEEP_W-SIG_W-1];
      round_sticky = (|normalized[KEEP_W-SIG_W-2:0]) | low_sticky;
      round_exp = exp_above[7:0];
      overflow = overflow_above;
    end else if (normalized[KEEP_W-2]) begin
      round_fraction = normalized[KEEP_W-3:KEEP_W-SIG_W-1];
      round_guard = normalized[KEEP_W-SIG_W-2];
      round_sticky = normalized[0] | low_sticky;
      round_exp = exp_at[7:0];
      overflow = overflow_at;
    end else begin
      round_fraction = normalized[KEEP_W-4:KEEP_W-SIG_W-2];
      round_guard = normalized[0];
      round_sticky = low_sticky;
      round_exp = exp_below[7:0];
      overflow = overflow_below;
    end
  end

  // ROUND
  // The increment is a prefix of ANDs written out, because synthesis left to
  // itself chains it bit by bit. A carry out of the fraction moves the largest
  // normal to infinity.
  wire [ROUND_W-1:0] round_value = {round_exp, round_fraction};
  wire [ROUND_W-1:0] ones_below[0:ROUND_LEVELS];

  assign ones_below[0] = {round_value[ROUND_W-2:0], 1'b1};

  generate
    for (level = 0; level < ROUND_LEVELS; level = level + 1) begin : g_ones
      localparam SPAN = 1 << level;
      assign ones_below[level+1] = ones_below[level] &
          {ones_below[level][ROUND_W-1-SPAN:0], {SPAN{1'b1}}};
    end
  endgenerate

  wire increment = round_guard & (round_sticky | round_fraction[0]);
  wire [ROUND_W-1:0] rounded = (increment && (DEFER_ROUND == 0)) ?
      round_value ^ ones_below[ROUND_LEVELS] : round_value;
  wire result_zero = (s2_magnitude == {MAG_W{1'b0}});

  // STAGE 3 REGISTERS
  // With a zero product the result is c itself, which may be subnormal. Its
  // fraction sits untouched at bits 72:50 of the magnitude.
  reg [31:0] s3_y;
  reg s3_up;

  always @(posedge clk) begin
    if (en) begin
      s3_up <= 1'b0;
      if (s2_nan) s3_y <= BW_FP32_QNAN;
      else if (s2_inf) s3_y <= {s2_inf_sign, 8'hFF, 23'd0};
      else if (s2_product_zero && s2_c_zero) s3_y <= {s2_zero_sign, 31'd0};
      else if (s2_product_zero) s3_y <= {s2_c_head, s2_magnitude[WIN_W-2:WIN_W-SIG_W]};
      else if (result_zero) s3_y <= 32'd0;
      else if (overflow) s3_y <= {s2_sign, 8'hFF, 23'd0};
      else begin
        s3_y  <= {s2_sign, rounded};
        s3_up <= increment && (DEFER_ROUND != 0);
      end
    end
  end

  assign y = s3_y;
  assign y_up = s3_up;

endmodule
