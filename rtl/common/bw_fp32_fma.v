// FP32 fused multiply-add in four stages, a * b + c rounded once to nearest even.
module bw_fp32_fma (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    input  wire [31:0] c,
    output wire        out_valid,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  // The sum is formed in a window of 77 bits plus a sign bit. The product sits
  // at bits 50:3 and the addend is shifted right from bits 76:53. Addend bits
  // that fall below bit 1 are folded into bit 0 as a sticky bit, which keeps a
  // borrow through the window exact.
  localparam SIG_W = 24;
  localparam PROD_W = 48;
  localparam WIN_W = 77;
  localparam SUM_W = WIN_W + 2;  // two's complement sum with a carry bit
  localparam MAG_W = WIN_W + 1;
  localparam PROD_LSB = 3;
  localparam [6:0] ALIGN_MAX = 7'd77;
  localparam signed [11:0] ALIGN_LIMIT = 12'sd77;
  localparam [6:0] STICKY_BASE = 7'd52;  // addend bits under this shift step fall below bit 1
  localparam ROWS = SIG_W;
  localparam COMPRESSORS = ROWS - 2;
  localparam TREE_ROWS = ROWS + 2 * COMPRESSORS;
  localparam EXP_W = 12;
  localparam LZ_W = 7;
  localparam PREFIX_LEVELS = 7;  // spans of 1 to 64 cover the 79-bit sum
  localparam NORM_W = 104;  // shifter output, magnitude bit 78 lands on bit NORM_TOP at no shift
  localparam NORM_TOP = 102;
  localparam [LZ_W-1:0] NORM_BASE = NORM_TOP - (SUM_W - 1);
  localparam KEEP_W = 28;  // shifter bits kept past stage 3, NORM_TOP+1 down to NORM_TOP-26
  localparam SLICE_W = 10;  // magnitude bits per copy of the subtract flag
  localparam SLICES = (MAG_W + SLICE_W - 1) / SLICE_W;

  reg [3:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= 4'd0;
    else if (en) valid_pipe <= {valid_pipe[2:0], in_valid};
  end

  assign out_valid = valid_pipe[3];

  // OPERAND CLASSES
  wire a_max_exp = &a[30:23];
  wire b_max_exp = &b[30:23];
  wire c_max_exp = &c[30:23];
  wire a_nan = a_max_exp && (|a[22:0]);
  wire b_nan = b_max_exp && (|b[22:0]);
  wire c_nan = c_max_exp && (|c[22:0]);
  wire a_inf = a_max_exp && !(|a[22:0]);
  wire b_inf = b_max_exp && !(|b[22:0]);
  wire c_inf = c_max_exp && !(|c[22:0]);
  wire a_zero = (a[30:0] == 31'd0);
  wire b_zero = (b[30:0] == 31'd0);
  wire c_zero = (c[30:0] == 31'd0);
  wire product_sign = a[31] ^ b[31];
  wire subtract = product_sign ^ c[31];
  wire product_inf = a_inf | b_inf;
  wire product_zero = a_zero | b_zero;
  wire invalid = a_nan | b_nan | c_nan | (a_inf & b_zero) | (b_inf & a_zero) |
                 (product_inf & c_inf & subtract);

  wire [SIG_W-1:0] a_sig = {a[30:23] != 8'd0, a[22:0]};
  wire [SIG_W-1:0] b_sig = {b[30:23] != 8'd0, b[22:0]};
  wire [SIG_W-1:0] c_sig = {c[30:23] != 8'd0, c[22:0]};
  wire [7:0] a_exp = (a[30:23] == 8'd0) ? 8'd1 : a[30:23];
  wire [7:0] b_exp = (b[30:23] == 8'd0) ? 8'd1 : b[30:23];
  wire [7:0] c_exp = (c[30:23] == 8'd0) ? 8'd1 : c[30:23];

  // PRODUCT TREE
  // Rows are consumed three at a time in the order they appear, so each
  // compressor takes the oldest rows left and the tree is seven levels deep.
  // Every row stays below 2^48 because the two last rows add up to the exact
  // product, so no carry is dropped at bit 47.
  wire [PROD_W-1:0] tree[0:TREE_ROWS-1];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_partial
      assign tree[row] = a_sig[row] ? ({{(PROD_W - SIG_W) {1'b0}}, b_sig} << row) : {PROD_W{1'b0}};
    end

    for (row = 0; row < COMPRESSORS; row = row + 1) begin : g_compress
      wire [PROD_W-1:0] in0 = tree[3*row];
      wire [PROD_W-1:0] in1 = tree[3*row+1];
      wire [PROD_W-1:0] in2 = tree[3*row+2];
      wire [PROD_W-2:0] majority = (in0[PROD_W-2:0] & in1[PROD_W-2:0]) |
                                   (in0[PROD_W-2:0] & in2[PROD_W-2:0]) |
                                   (in1[PROD_W-2:0] & in2[PROD_W-2:0]);

      assign tree[ROWS+2*row]   = in0 ^ in1 ^ in2;
      assign tree[ROWS+2*row+1] = {majority, 1'b0};
    end
  endgenerate

  // ADDEND ALIGNMENT
  // distance is how far the addend moves right from the top of the window. At
  // or below zero the addend is clamped to the top, where the whole product
  // lies more than two bits under its last bit and only acts as a sticky
  // bit. A zero product clamps too, so that the addend passes through exact.
  wire signed [EXP_W-1:0] a_exp_wide = {4'd0, a_exp};
  wire signed [EXP_W-1:0] b_exp_wide = {4'd0, b_exp};
  wire signed [EXP_W-1:0] c_exp_wide = {4'd0, c_exp};
  wire [EXP_W-1:0] distance_sum;
  wire [EXP_W-1:0] distance_carry;
  wire signed [EXP_W-1:0] distance;

  // The difference of exponents is a 3:2 tree and a prefix add, written out because synthesis
  // built it as a chain of full adders ahead of the shift decode. ~c + 1 - 100 enters as
  // ~c - 99.
  bw_csa_tree #(
      .N(4),
      .W(EXP_W)
  ) u_distance_tree (
      .rows ({a_exp_wide, b_exp_wide, ~c_exp_wide, -12'sd99}),
      .sum  (distance_sum),
      .carry(distance_carry)
  );

  bw_prefix_add #(
      .W(EXP_W)
  ) u_distance_add (
      .a  (distance_sum),
      .b  (distance_carry),
      .sum(distance)
  );

  wire clamp = product_zero | ((distance <= 12'sd0) & !c_zero);
  wire [6:0] shift = (clamp || distance <= 12'sd0) ? 7'd0 :
                     (distance >= ALIGN_LIMIT) ? ALIGN_MAX : distance[6:0];
  wire [WIN_W-2:0] addend_high = {c_sig, {(WIN_W - 1 - SIG_W) {1'b0}}} >> shift;
  wire [4:0] c_trailing;
  wire [SIG_W-1:0] c_sig_reversed;

  // The sticky bit is taken from the trailing zeros of the addend, beside the
  // shifter rather than behind it. A subtracted addend is inverted here, which
  // keeps the fan-out of the sign out of stage 2.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < SIG_W; bit_index = bit_index + 1) begin : g_reverse
      assign c_sig_reversed[bit_index] = c_sig[SIG_W-1-bit_index];
    end
  endgenerate

  bw_lzc #(
      .W (SIG_W),
      .CW(5)
  ) u_trailing (
      .in   (c_sig_reversed),
      .count(c_trailing)
  );

  wire addend_sticky = !c_zero && ({2'b00, c_trailing} + STICKY_BASE < shift);
  wire [WIN_W-1:0] addend_aligned = {addend_high, addend_sticky};
  wire [SUM_W-1:0] addend_signed = {2'b00, addend_aligned} ^ {SUM_W{subtract}};

  // Biased exponent of magnitude bit 78 moved to the shifter's top bit.
  wire signed [EXP_W-1:0] top_exp = clamp ? c_exp_wide + 12'sd26 : a_exp_wide + b_exp_wide - 12'sd74;

  // STAGE 1 REGISTERS
  reg [PROD_W-1:0] s1_sum;
  reg [PROD_W-1:0] s1_carry;
  reg [SUM_W-1:0] s1_addend;
  (* keep *) reg s1_subtract;
  (* keep *) reg [SLICES-1:0] s1_subtract_slice;
  reg s1_sign;
  reg signed [EXP_W-1:0] s1_top_exp;
  reg s1_nan;
  reg s1_inf;
  reg s1_inf_sign;
  reg s1_zero_sign;

  always @(posedge clk) begin
    if (en) begin
      s1_sum <= tree[TREE_ROWS-2];
      s1_carry <= tree[TREE_ROWS-1];
      s1_addend <= addend_signed;
      s1_subtract <= subtract;
      s1_subtract_slice <= {SLICES{subtract}};
      s1_sign <= product_sign;
      s1_top_exp <= top_exp;
      s1_nan <= invalid;
      s1_inf <= product_inf | c_inf;
      s1_inf_sign <= product_inf ? product_sign : c[31];
      s1_zero_sign <= product_zero & c_zero & product_sign & c[31];
    end
  end

  // MERGE
  // For a subtraction the addend comes inverted. With the carry-in the sum is
  // the exact difference, and when that is negative its magnitude is the
  // complement of the sum without the carry-in.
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
  // It is written out because synthesis, left to plan a plain sum here, chose
  // a ripple carry that missed the clock by its own timing report.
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
  wire [MAG_W-1:0] magnitude;

  // MAGNITUDE SELECT
  // Each slice of the select has its own copy of the subtract flag, kept apart
  // in synthesis. One flag for all 78 bits and the anticipation had missed the
  // clock in units that place many of these operators.
  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      localparam LOW = slice * SLICE_W;
      localparam HIGH = (LOW + SLICE_W > MAG_W) ? MAG_W - 1 : LOW + SLICE_W - 1;
      wire slice_subtract = s1_subtract_slice[slice];
      wire slice_negative = slice_subtract & total_plus_one[SUM_W-1];

      assign magnitude[HIGH:LOW] = slice_negative ? ~total[HIGH:LOW] :
          slice_subtract ? total_plus_one[HIGH:LOW] : total[HIGH:LOW];
    end
  endgenerate

  // LEADING-ZERO ANTICIPATION
  // The marked position is the leading digit of the magnitude give or take
  // one, which stage 4 corrects.
  wire [SUM_W-1:0] lza_b = {merge_carry[SUM_W-1:1], s1_subtract};
  wire [SUM_W-1:1] lza_t = merge_sum[SUM_W-1:1] ^ lza_b[SUM_W-1:1];
  wire [SUM_W-1:0] lza_g = merge_sum & lza_b;
  wire [SUM_W-1:0] lza_z = ~(merge_sum | lza_b);
  wire [SUM_W-1:0] lza_t_above = {1'b0, lza_t};
  wire [SUM_W-1:0] lza_g_below = {lza_g[SUM_W-2:0], 1'b0};
  wire [SUM_W-1:0] lza_z_below = {lza_z[SUM_W-2:0], 1'b1};
  wire [SUM_W-1:0] lza_mark = (lza_t_above & ((lza_g & ~lza_z_below) | (lza_z & ~lza_g_below))) |
                              (~lza_t_above & ((lza_z & ~lza_z_below) | (lza_g & ~lza_g_below)));
  wire [LZ_W-1:0] lza_zeros;

  // LEADING-ZERO COUNT
  // The count is a tree of two-way selects, written out because synthesis
  // built the plain count as a chain that missed the clock inside large units.
  // The marked word is padded below with a one, so the count stops at 79.
  wire [(1<<LZ_W)-1:0] count_in = {lza_mark, 1'b1, {((1 << LZ_W) - SUM_W - 1) {1'b0}}};

  genvar count_level;
  genvar node;
  generate
    for (count_level = 1; count_level < LZ_W; count_level = count_level + 1) begin : g_count
      localparam GROUPS = 1 << (LZ_W - count_level);
      // The lowest group holds the pad bit, so the top level reads no found flag of it.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GROUPS-1:0] found;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [GROUPS*count_level-1:0] zeros;

      for (node = 0; node < GROUPS; node = node + 1) begin : g_group
        if (count_level == 1) begin : g_pair
          assign found[node] = count_in[2*node+1] | count_in[2*node];
          assign zeros[node] = !count_in[2*node+1];
        end else begin : g_node
          wire high_found = g_count[count_level-1].found[2*node+1];
          wire [count_level-2:0] high_zeros =
              g_count[count_level-1].zeros[(2*node+1)*(count_level-1)+:count_level-1];
          wire [count_level-2:0] low_zeros =
              g_count[count_level-1].zeros[(2*node)*(count_level-1)+:count_level-1];

          assign found[node] = high_found | g_count[count_level-1].found[2*node];
          assign zeros[node*count_level+:count_level] =
              high_found ? {1'b0, high_zeros} : {1'b1, low_zeros};
        end
      end
    end
  endgenerate

  assign lza_zeros = g_count[LZ_W-1].found[1] ? {1'b0, g_count[LZ_W-1].zeros[2*(LZ_W-1)-1:LZ_W-1]} :
      {1'b1, g_count[LZ_W-1].zeros[LZ_W-2:0]};

  // STAGE 2 REGISTERS
  reg [MAG_W-1:0] s2_magnitude;
  reg [LZ_W-1:0] s2_zeros;
  reg s2_sign;
  reg signed [EXP_W-1:0] s2_top_exp;
  reg s2_nan;
  reg s2_inf;
  reg s2_inf_sign;
  reg s2_zero_sign;

  always @(posedge clk) begin
    if (en) begin
      s2_magnitude <= magnitude;
      s2_zeros <= lza_zeros;
      s2_sign <= s1_sign ^ negative;
      s2_top_exp <= s1_top_exp;
      s2_nan <= s1_nan;
      s2_inf <= s1_inf;
      s2_inf_sign <= s1_inf_sign;
      s2_zero_sign <= s1_zero_sign;
    end
  end

  // NORMALIZE
  // The left shift stops where the exponent of the top bit reaches 1, so a
  // subnormal result leaves this stage already aligned. A sum whose top bit
  // lies below that point is far under half the smallest subnormal and only
  // sets the sticky bit.
  wire [LZ_W:0] lza_shift = {1'b0, s2_zeros} + {1'b0, NORM_BASE};
  wire signed [EXP_W-1:0] room = s2_top_exp - 12'sd1;
  wire tiny = room < 12'sd0;
  wire limited = $signed({{(EXP_W - LZ_W - 1) {1'b0}}, lza_shift}) > room;
  wire [LZ_W-1:0] norm_shift = tiny ? {LZ_W{1'b0}} : limited ? room[LZ_W-1:0] : lza_shift[LZ_W-1:0];
  wire [NORM_W-1:0] normalized = {{(NORM_W - MAG_W) {1'b0}}, s2_magnitude} << norm_shift;
  wire signed [EXP_W-1:0] norm_exp = s2_top_exp - $signed({{(EXP_W - LZ_W) {1'b0}}, norm_shift});

  // STAGE 3 REGISTERS
  reg [KEEP_W-1:0] s3_bits;
  reg s3_sticky;
  reg s3_tiny;
  reg s3_zero;
  reg signed [EXP_W-1:0] s3_exp;
  reg s3_sign;
  reg s3_nan;
  reg s3_inf;
  reg s3_inf_sign;
  reg s3_zero_sign;

  always @(posedge clk) begin
    if (en) begin
      s3_bits <= normalized[NORM_TOP+1:NORM_TOP+2-KEEP_W];
      s3_sticky <= |normalized[NORM_TOP+1-KEEP_W:0];
      s3_tiny <= tiny;
      s3_zero <= s2_magnitude == {MAG_W{1'b0}};
      s3_exp <= norm_exp;
      s3_sign <= s2_sign;
      s3_nan <= s2_nan;
      s3_inf <= s2_inf;
      s3_inf_sign <= s2_inf_sign;
      s3_zero_sign <= s2_zero_sign;
    end
  end

  // WINDOW SELECT
  // Bits 27, 26 and 25 of s3_bits are one above, at and one below the top
  // bit. The lower window is taken only while the exponent stays normal.
  reg [SIG_W-1:0] round_sig;
  reg round_guard;
  reg round_sticky;
  reg signed [EXP_W-1:0] round_exp;

  always @(*) begin
    if (s3_tiny) begin
      round_sig = {SIG_W{1'b0}};
      round_guard = 1'b0;
      round_sticky = 1'b1;
      round_exp = 12'sd0;
    end else if (s3_bits[27]) begin
      round_sig = s3_bits[27:4];
      round_guard = s3_bits[3];
      round_sticky = (|s3_bits[2:0]) | s3_sticky;
      round_exp = s3_exp + 12'sd1;
    end else if (s3_bits[26] || s3_exp == 12'sd1) begin
      round_sig = s3_bits[26:3];
      round_guard = s3_bits[2];
      round_sticky = (|s3_bits[1:0]) | s3_sticky;
      round_exp = s3_exp;
    end else begin
      round_sig = s3_bits[25:2];
      round_guard = s3_bits[1];
      round_sticky = s3_bits[0] | s3_sticky;
      round_exp = s3_exp - 12'sd1;
    end
  end

  // ROUND
  // A carry out of the fraction moves a subnormal to the smallest normal and
  // the largest normal to infinity.
  wire [7:0] exp_field = round_sig[SIG_W-1] ? round_exp[7:0] : 8'd0;
  wire increment = round_guard & (round_sticky | round_sig[0]);
  wire [30:0] rounded = {exp_field, round_sig[SIG_W-2:0]} + {30'd0, increment};
  wire overflow = round_exp >= 12'sd255;

  // STAGE 4 REGISTER
  reg [31:0] s4_y;

  always @(posedge clk) begin
    if (en) begin
      if (s3_nan) s4_y <= BW_FP32_QNAN;
      else if (s3_inf) s4_y <= {s3_inf_sign, 8'hFF, 23'd0};
      else if (s3_zero) s4_y <= {s3_zero_sign, 31'd0};
      else if (overflow) s4_y <= {s3_sign, 8'hFF, 23'd0};
      else s4_y <= {s3_sign, rounded};
    end
  end

  assign y = s4_y;

endmodule
