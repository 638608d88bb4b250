// FP32 quiet comparison with -0 equal to +0.
module bw_fp32_cmp (
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire        lt,
    output wire        eq,
    output wire        unord
);

  wire a_nan = (&a[30:23]) && (|a[22:0]);
  wire b_nan = (&b[30:23]) && (|b[22:0]);
  wire both_zero = (a[30:0] == 31'd0) && (b[30:0] == 31'd0);
  wire magnitude_lt = a[30:0] < b[30:0];
  wire magnitude_gt = a[30:0] > b[30:0];
  reg  ordered_lt;

  always @(*) begin
    case ({
      a[31], b[31]
    })
      2'b00:   ordered_lt = magnitude_lt;
      2'b01:   ordered_lt = 1'b0;
      2'b10:   ordered_lt = 1'b1;
      default: ordered_lt = magnitude_gt;
    endcase
  end

  assign unord = a_nan | b_nan;
  assign eq = !unord && ((a == b) || both_zero);
  assign lt = !unord && !both_zero && ordered_lt;

endmodule
