// Thirty-two lanes of the pipelined FP32 multiplier.
module bw_vec_lanes_mul (
    input  wire          clk,
    input  wire [1023:0] a,
    input  wire [1023:0] b,
    output wire [1023:0] y
);

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_lane
      bw_vec_mul u_mul (
          .clk(clk),
          .a  (a[l*32+:32]),
          .b  (b[l*32+:32]),
          .y  (y[l*32+:32])
      );
    end
  endgenerate

endmodule
