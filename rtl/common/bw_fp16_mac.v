// FP16 multiply with FP32 accumulate, rounded to FP32 in its own last stage.
module bw_fp16_mac (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [15:0] a,
    input  wire [15:0] b,
    input  wire [31:0] c,
    output wire        out_valid,
    output wire [31:0] y
);

  /* verilator lint_off UNUSEDSIGNAL */
  wire y_up;  // always clear when the rounding is made here
  /* verilator lint_on UNUSEDSIGNAL */

  bw_fp16_mac_core #(
      .DEFER_ROUND(0)
  ) u_core (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(in_valid),
      .a(a),
      .b(b),
      .c(c),
      .c_up(1'b0),
      .out_valid(out_valid),
      .y(y),
      .y_up(y_up)
  );

endmodule
