// Exact FP16 to FP32 widening.
module bw_fp16_to_fp32 (
    input  wire [15:0] a,
    output reg  [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  wire [3:0] lead_zeros;
  wire [9:0] norm_frac = a[9:0] << (lead_zeros + 4'd1);

  bw_lzc #(
      .W (10),
      .CW(4)
  ) u_lzc (
      .in   (a[9:0]),
      .count(lead_zeros)
  );

  always @(*) begin
    if (&a[14:10]) y = (|a[9:0]) ? BW_FP32_QNAN : {a[15], 8'hFF, 23'd0};
    else if (a[14:10] != 5'd0) y = {a[15], {3'd0, a[14:10]} + 8'd112, a[9:0], 13'd0};
    else if (a[9:0] != 10'd0) y = {a[15], 8'd112 - {4'd0, lead_zeros}, norm_frac, 13'd0};
    else y = {a[15], 31'd0};
  end

endmodule
