// Signed 32-bit integer to FP32 in two stages, or three with SHIFT_STAGE, round to nearest even.
module bw_int32_to_fp32 #(
    parameter SHIFT_STAGE = 0  // 1 gives the normalizing shift a stage of its own
) (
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

  localparam LAT = BW_INT32_TO_FP32_LAT + SHIFT_STAGE;

  reg [LAT-1:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[LAT-1];

  // NORMALIZE
  // A negative operand is normalized as its complement ~a = -a - 1, and the
  // shifted one that completes the negation is added in the next stage. The
  // count of ~a is one too large only where -a is a power of two, and the add
  // then carries into bit 32, which gives that power exactly.
  wire        negative = a[31];
  wire [31:0] complement = a ^ {32{negative}};
  wire [ 5:0] lead_zeros;
  wire [ 4:0] shift = lead_zeros[5] ? 5'd31 : lead_zeros[4:0];

  // With the count stage the leading zeros of ~a are counted on the differences of neighbouring
  // bits, which give the same count, and the complement is formed behind the count register.
  // The sign bit then drives a few loads in front of the count instead of all 32 bits, a
  // fan-out that had left the count registers of the MAC-array drain short of the clock.
  wire [31:0] count_source = (SHIFT_STAGE != 0) ? {1'b0, a[30:0] ^ a[31:1]} : complement;

  bw_lzc #(
      .W(32)
  ) u_lzc (
      .in   (count_source),
      .count(lead_zeros)
  );

  // COUNT REGISTERS
  // Where the operand register drives many lanes, as in the MAC-array drain, the sign fan-out,
  // the count and the count's fan-out into the shifter do not fit one cycle together, so the
  // count is registered there and the shift follows in a stage of its own.
  wire [31:0] norm_complement;
  wire [ 4:0] norm_shift;
  wire        norm_negative;
  wire        norm_zero;

  generate
    if (SHIFT_STAGE != 0) begin : g_count_stage
      reg [31:0] c0_value;
      reg [ 4:0] c0_shift;
      reg        c0_negative;
      reg        c0_zero;

      always @(posedge clk) begin
        if (en) begin
          c0_value <= a;
          c0_shift <= shift;
          c0_negative <= negative;
          c0_zero <= (a == 32'd0);
        end
      end

      assign norm_complement = c0_value ^ {32{c0_negative}};
      assign norm_shift = c0_shift;
      assign norm_negative = c0_negative;
      assign norm_zero = c0_zero;
    end else begin : g_count_direct
      assign norm_complement = complement;
      assign norm_shift = shift;
      assign norm_negative = negative;
      assign norm_zero = (a == 32'd0);
    end
  endgenerate

  // STAGE 1 REGISTERS
  reg [31:0] s1_shifted;
  reg [31:0] s1_negate_one;
  reg [ 7:0] s1_exp;
  reg [ 7:0] s1_exp_up;
  reg        s1_sign;
  reg        s1_zero;

  always @(posedge clk) begin
    if (en) begin
      s1_shifted <= norm_complement << norm_shift;
      s1_negate_one <= {31'd0, norm_negative} << norm_shift;
      s1_exp <= 8'd158 - {3'd0, norm_shift};
      s1_exp_up <= 8'd159 - {3'd0, norm_shift};
      s1_sign <= norm_negative;
      s1_zero <= norm_zero;
    end
  end

  // ADD AND ROUND
  // Half an ulp is added with the magnitude, so the rounded significand is the
  // top of the sum, less one in its last bit on a tie.
  // Bit 31 is the leading one whenever bit 32 is clear.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] half_up = {1'b0, s1_shifted} + {1'b0, s1_negate_one} + 33'h80;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tie = (half_up[7:0] == 8'd0);
  wire [22:0] fraction = {half_up[30:9], half_up[8] & !tie};
  wire [30:0] magnitude = half_up[32] ? {s1_exp_up, 23'd0} : {s1_exp, fraction};

  // STAGE 2 REGISTER
  reg [31:0] s2_y;

  always @(posedge clk) begin
    if (en) s2_y <= s1_zero ? 32'd0 : {s1_sign, magnitude};
  end

  assign y = s2_y;

endmodule
