// Thirty-two lanes of the shared FP32 fused multiply-add behind a register of the operands.
/* verilator lint_off PINCONNECTEMPTY */  // the lanes run without valids
module bw_vec_lanes_fma (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] a,
    input  wire [1023:0] b,
    input  wire [1023:0] c,
    output wire [1023:0] y
);

  // The operands are registered here, so that the addend alignment of the first stage starts at a
  // register. Laid out alone under the port budgets, the path from c missed the clock by 36 ps.
  reg [1023:0] a_q;
  reg [1023:0] b_q;
  reg [1023:0] c_q;

  always @(posedge clk) begin
    a_q <= a;
    b_q <= b;
    c_q <= c;
  end

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_lane
      bw_fp32_fma u_fma (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b0),
          .a(a_q[l*32+:32]),
          .b(b_q[l*32+:32]),
          .c(c_q[l*32+:32]),
          .out_valid(),
          .y(y[l*32+:32])
      );
    end
  endgenerate

endmodule
