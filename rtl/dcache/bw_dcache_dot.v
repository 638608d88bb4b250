// Dot product of 32 FP16 pairs: exact products, then a five-level FP32 pairwise tree.
module bw_dcache_dot (
    input          clk,
    input          rst_n,
    input          en,
    input          in_valid,
    input  [511:0] a,
    input  [511:0] b,
    output         out_valid,
    output [ 31:0] y
);
  `include "bw_fp.vh"

  localparam LANES = 32;
  localparam LEVELS = 5;

  // EXACT PRODUCTS
  wire [LANES*32-1:0] level_value[0:LEVELS];
  wire product_valid;

  genvar lane;
  genvar level;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_product
      bw_fp16_mac u_mac (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (en),
          .in_valid (in_valid),
          .a        (a[16*lane+:16]),
          .b        (b[16*lane+:16]),
          .c        (32'h0000_0000),
          .out_valid(),
          .y        (level_value[0][32*lane+:32])
      );
    end

    // PAIRWISE TREE
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (lane = 0; lane < (LANES >> level); lane = lane + 1) begin : g_sum
        bw_fp32_add u_add (
            .clk      (clk),
            .rst_n    (rst_n),
            .en       (en),
            .in_valid (1'b1),
            .a        (level_value[level-1][64*lane+:32]),
            .b        (level_value[level-1][64*lane+32+:32]),
            .out_valid(),
            .y        (level_value[level][32*lane+:32])
        );
      end
      if ((LANES >> level) < LANES) begin : g_pad
        assign level_value[level][LANES*32-1:(LANES>>level)*32] = {(LANES - (LANES >> level)) * 32{1'b0}};
      end
    end
  endgenerate

  // VALID ALIGNMENT
  reg [BW_FP16_MAC_LAT-1:0] product_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) product_pipe <= {BW_FP16_MAC_LAT{1'b0}};
    else if (en) product_pipe <= {product_pipe[BW_FP16_MAC_LAT-2:0], in_valid};
  end
  assign product_valid = product_pipe[BW_FP16_MAC_LAT-1];

  localparam TREE_LAT = LEVELS * BW_FP32_ADD_LAT;
  reg [TREE_LAT-1:0] valid_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {TREE_LAT{1'b0}};
    else if (en) valid_pipe <= {valid_pipe[TREE_LAT-2:0], product_valid};
  end

  assign out_valid = valid_pipe[TREE_LAT-1];
  assign y = level_value[LEVELS][31:0];

endmodule
