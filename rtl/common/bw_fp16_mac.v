// FP16 multiply with FP32 accumulate: exact product, one rounding.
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

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  // OPERAND CLASSES
  wire a_max_exp = &a[14:10];
  wire b_max_exp = &b[14:10];
  wire a_nan = a_max_exp && (|a[9:0]);
  wire b_nan = b_max_exp && (|b[9:0]);
  wire a_inf = a_max_exp && !(|a[9:0]);
  wire b_inf = b_max_exp && !(|b[9:0]);
  wire a_zero = (a[14:0] == 15'd0);
  wire b_zero = (b[14:0] == 15'd0);
  wire sign = a[15] ^ b[15];

  // EXACT PRODUCT IN FP32
  wire [10:0] a_sig = {a[14:10] != 5'd0, a[9:0]};
  wire [10:0] b_sig = {b[14:10] != 5'd0, b[9:0]};
  wire [4:0] a_exp = (a[14:10] == 5'd0) ? 5'd1 : a[14:10];
  wire [4:0] b_exp = (b[14:10] == 5'd0) ? 5'd1 : b[14:10];
  wire [21:0] product = a_sig * b_sig;
  wire [4:0] lead_zeros;
  // The leading one is implied in FP32.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [21:0] norm_sig = product << lead_zeros;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [7:0] product_exp = {3'd0, a_exp} + {3'd0, b_exp} + 8'd98 - {3'd0, lead_zeros};
  reg [31:0] product_fp32;

  bw_lzc #(
      .W(22)
  ) u_lzc (
      .in   (product),
      .count(lead_zeros)
  );

  always @(*) begin
    if (a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero)) product_fp32 = BW_FP32_QNAN;
    else if (a_inf || b_inf) product_fp32 = {sign, 8'hFF, 23'd0};
    else if (a_zero || b_zero) product_fp32 = {sign, 31'd0};
    else product_fp32 = {sign, product_exp, norm_sig[20:0], 2'b00};
  end

  // STAGE 1 REGISTERS
  reg        s1_valid;
  reg [31:0] s1_product;
  reg [31:0] s1_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else if (en) s1_valid <= in_valid;
  end

  always @(posedge clk) begin
    if (en) begin
      s1_product <= product_fp32;
      s1_c <= c;
    end
  end

  bw_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (s1_valid),
      .a        (s1_product),
      .b        (s1_c),
      .out_valid(out_valid),
      .y        (y)
  );

endmodule
