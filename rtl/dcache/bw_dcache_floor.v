// FP32 floor to a saturated 12-bit signed integer.
module bw_dcache_floor (
    input  [31:0] value,
    output [11:0] result
);
  localparam [11:0] SAT_HIGH = 12'h7FF;
  localparam [11:0] SAT_LOW = 12'h800;

  wire sign = value[31];
  wire [7:0] exponent = value[30:23];
  wire [23:0] mantissa = {1'b1, value[22:0]};
  wire is_nan = (exponent == 8'hFF) & (value[22:0] != 23'd0);
  wire is_zero = value[30:0] == 31'd0;
  wire below_one = exponent < 8'd127;
  wire too_big = exponent >= 8'd138;

  wire [3:0] shift = exponent[3:0] - 4'd15;  // exponent - 127 for 127 to 137
  wire [4:0] drop = 5'd23 - {1'b0, shift};
  // verilator lint_off UNUSEDSIGNAL
  wire [23:0] whole = mantissa >> drop;  // below 2^11 here
  // verilator lint_on UNUSEDSIGNAL
  wire [23:0] frac_mask = (24'd1 << drop) - 24'd1;
  wire has_frac = (mantissa & frac_mask) != 24'd0;
  wire [11:0] magnitude = whole[11:0] + {11'd0, sign & has_frac};

  reg [11:0] floor_value;
  always @(*) begin
    if (is_nan) floor_value = SAT_LOW;
    else if (too_big) floor_value = sign ? SAT_LOW : SAT_HIGH;
    else if (below_one) floor_value = (sign & ~is_zero) ? 12'hFFF : 12'h000;
    else floor_value = sign ? (~magnitude + 12'd1) : magnitude;
  end

  assign result = floor_value;

endmodule
