// Eight sampler channels, each a bilinear blend of one FP16 channel of the four neighbours.
module bw_smp_channels (
    input          clk,
    input          rst_n,
    input  [ 31:0] weight_first,  // top row weights {h01, h00}
    input  [ 31:0] weight_rest,   // bottom row weights {h11, h10}, L_MAC cycles later
    input  [127:0] f00,
    input  [127:0] f01,
    input  [127:0] f10,           // L_MAC cycles after f00
    input  [127:0] f11,           // L_MAC cycles after f01
    output [127:0] sample
);
  localparam CHANNELS = 8;

  genvar g;
  generate
    for (g = 0; g < CHANNELS; g = g + 1) begin : g_channel
      wire [31:0] row0_first;
      wire [31:0] row1_first;
      wire [31:0] row0;
      wire [31:0] row1;
      wire [31:0] total;
      wire [15:0] total_half;
      reg  [15:0] sample_q;

      bw_fp16_mac u_mac00 (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (weight_first[15:0]),
          .b        (f00[16*g+:16]),
          .c        (32'h0000_0000),
          .out_valid(),
          .y        (row0_first)
      );

      bw_fp16_mac u_mac01 (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (weight_first[31:16]),
          .b        (f01[16*g+:16]),
          .c        (32'h0000_0000),
          .out_valid(),
          .y        (row1_first)
      );

      bw_fp16_mac u_mac10 (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (weight_rest[15:0]),
          .b        (f10[16*g+:16]),
          .c        (row0_first),
          .out_valid(),
          .y        (row0)
      );

      bw_fp16_mac u_mac11 (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (weight_rest[31:16]),
          .b        (f11[16*g+:16]),
          .c        (row1_first),
          .out_valid(),
          .y        (row1)
      );

      bw_fp32_add u_rows (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (row0),
          .b        (row1),
          .out_valid(),
          .y        (total)
      );

      bw_fp32_to_fp16 u_half (
          .a(total),
          .y(total_half)
      );

      always @(posedge clk) sample_q <= total_half;
      assign sample[16*g+:16] = sample_q;
    end
  endgenerate

endmodule
