// Thirty-two lanes of the shared FP32 adder behind a register of both operands.
/* verilator lint_off PINCONNECTEMPTY */  // the lanes run without valids
module bw_vec_lanes_add (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [1023:0] a,
    input  wire [1023:0] b,
    output wire [1023:0] y
);

  // The operands are registered here, ahead of the exponent compare, so that no port of the lanes
  // feeds the adder's first stage. Laid out alone, that stage missed the input budget.
  reg [1023:0] a_q;
  reg [1023:0] b_q;

  always @(posedge clk) begin
    a_q <= a;
    b_q <= b;
  end

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_lane
      bw_fp32_add u_add (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b0),
          .a(a_q[l*32+:32]),
          .b(b_q[l*32+:32]),
          .out_valid(),
          .y(y[l*32+:32])
      );
    end
  endgenerate

endmodule
