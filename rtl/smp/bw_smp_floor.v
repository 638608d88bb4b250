// FP32 floor to a 17-bit signed integer, with a flag for magnitudes of 2^15 and above.
module bw_smp_floor (
    input  [31:0] value,
    output [16:0] result,
    output        far
);
  wire sign = value[31];
  wire [7:0] exponent = value[30:23];
  wire [23:0] mantissa = {1'b1, value[22:0]};
  wire is_zero = value[30:0] == 31'd0;
  wire below_one = exponent < 8'd127;

  // Exponents 127 to 141 hold magnitudes from 1 to just under 2^15.
  assign far = exponent >= 8'd142;

  wire [4:0] shift = exponent[4:0] - 5'd31;  // exponent - 127
  wire [4:0] drop = 5'd23 - shift;
  // verilator lint_off UNUSEDSIGNAL
  wire [23:0] whole = mantissa >> drop;  // below 2^15 when not far
  // verilator lint_on UNUSEDSIGNAL
  wire [23:0] frac_mask = (24'd1 << drop) - 24'd1;
  wire has_frac = (mantissa & frac_mask) != 24'd0;
  wire [16:0] magnitude = {1'b0, whole[15:0]} + {16'd0, sign & has_frac};

  assign result = below_one ? ((sign & ~is_zero) ? 17'h1FFFF : 17'h00000) :
      sign ? (~magnitude + 17'd1) : magnitude;

endmodule
