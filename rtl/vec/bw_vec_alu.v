// Thirty-two FP32 lanes of add, multiply, exponential and reciprocal, one reciprocal square root.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_vec_alu (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] a,
    input  wire [1023:0] b,
    output wire [1023:0] sum,
    output wire [1023:0] product,
    output wire [1023:0] exponential,
    output wire [1023:0] reciprocal,
    output wire [  31:0] root
);

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_lane
      bw_fp32_add u_add (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b1),
          .a(a[l*32+:32]),
          .b(b[l*32+:32]),
          .out_valid(),
          .y(sum[l*32+:32])
      );
      bw_fp32_mul u_mul (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b1),
          .a(a[l*32+:32]),
          .b(b[l*32+:32]),
          .out_valid(),
          .y(product[l*32+:32])
      );
      bw_fp32_exp u_exp (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b1),
          .a(a[l*32+:32]),
          .out_valid(),
          .y(exponential[l*32+:32])
      );
      bw_fp32_recip u_recip (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b1),
          .a(a[l*32+:32]),
          .out_valid(),
          .y(reciprocal[l*32+:32])
      );
    end
  endgenerate

  bw_fp32_rsqrt u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a[31:0]),
      .out_valid(),
      .y(root)
  );

endmodule
