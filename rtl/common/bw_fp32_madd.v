// FP32 multiply-add with the product rounded before the sum.
module bw_fp32_madd (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    input  wire [31:0] c,
    output wire        out_valid,
    output wire [31:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  wire           product_valid;
  wire    [31:0] product;
  reg     [31:0] c_delay       [0:BW_FP32_MUL_LAT-1];

  integer        i;

  // ADDEND DELAY
  always @(posedge clk) begin
    if (en) begin
      c_delay[0] <= c;
      for (i = 1; i < BW_FP32_MUL_LAT; i = i + 1) c_delay[i] <= c_delay[i-1];
    end
  end

  bw_fp32_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .out_valid(product_valid),
      .y        (product)
  );

  bw_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (product_valid),
      .a        (product),
      .b        (c_delay[BW_FP32_MUL_LAT-1]),
      .out_valid(out_valid),
      .y        (y)
  );

endmodule
