// Carry-propagate add of two words through a parallel-prefix carry tree.
module bw_prefix_add #(
    parameter W = 48  // width, the sum taken modulo 2^W
) (
    input  wire [W-1:0] a,
    input  wire [W-1:0] b,
    output wire [W-1:0] sum
);

  localparam LEVELS = $clog2(W);

  // The tree is written out because synthesis, left to plan a plain sum of a
  // carry-save pair inside a large unit, chose carry chains that met its own
  // layout estimate and missed the clock by its timing report.
  wire [W-1:0] prefix_generate[  0:LEVELS];
  wire [W-1:0] prefix_transmit[0:LEVELS-1];

  assign prefix_generate[0] = a & b;
  assign prefix_transmit[0] = a | b;

  // CARRY TREE
  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam SPAN = 1 << level;
      assign prefix_generate[level+1] = prefix_generate[level] | (prefix_transmit[level] &
          {prefix_generate[level][W-1-SPAN:0], {SPAN{1'b0}}});
      if (level < LEVELS - 1) begin : g_transmit
        assign prefix_transmit[level+1] = prefix_transmit[level] &
            {prefix_transmit[level][W-1-SPAN:0], {SPAN{1'b1}}};
      end
    end
  endgenerate

  // SUM
  assign sum = a ^ b ^ {prefix_generate[LEVELS][W-2:0], 1'b0};

endmodule
