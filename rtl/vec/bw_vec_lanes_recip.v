// Sixteen lanes of the shared FP32 reciprocal, half of the chain's stage.
/* verilator lint_off PINCONNECTEMPTY */  // the lanes run without valids
module bw_vec_lanes_recip (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [511:0] a,
    output wire [511:0] y
);

  genvar l;
  generate
    for (l = 0; l < 16; l = l + 1) begin : g_lane
      bw_fp32_recip u_recip (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b0),
          .a(a[l*32+:32]),
          .out_valid(),
          .y(y[l*32+:32])
      );
    end
  endgenerate

endmodule
