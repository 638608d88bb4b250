// Thirty-two lanes of the shared FP32 fused multiply-add.
/* verilator lint_off PINCONNECTEMPTY */  // the lanes run without valids
module bw_vec_lanes_fma (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] a,
    input  wire [1023:0] b,
    input  wire [1023:0] c,
    output wire [1023:0] y
);

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_lane
      bw_fp32_fma u_fma (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b0),
          .a(a[l*32+:32]),
          .b(b[l*32+:32]),
          .c(c[l*32+:32]),
          .out_valid(),
          .y(y[l*32+:32])
      );
    end
  endgenerate

endmodule
