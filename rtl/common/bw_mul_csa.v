// Integer product reduced to carry-save form by a tree of 3:2 compressors.
module bw_mul_csa #(
    parameter AW       = 24,
    parameter BW       = 24,
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter W        = AW + BW  // result width, sum + carry taken modulo 2^W
) (
    input  wire [AW-1:0] a,
    input  wire [BW-1:0] b,
    output wire [ W-1:0] sum,
    output wire [ W-1:0] carry
);

  // A signed multiplier adds the two's complement of its top row, so the
  // increment of that row is one more row of the tree.
  localparam ROWS = BW + ((B_SIGNED != 0) ? 1 : 0);

  function integer next_rows;
    input integer rows;
    begin
      next_rows = 2 * (rows / 3) + (rows % 3);
    end
  endfunction

  function integer level_rows;
    input integer level;
    integer l;
    begin
      level_rows = ROWS;
      for (l = 0; l < level; l = l + 1) level_rows = next_rows(level_rows);
    end
  endfunction

  function integer tree_levels;
    input integer rows;
    integer r;
    begin
      tree_levels = 0;
      r = rows;
      while (r > 2) begin
        r = next_rows(r);
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  localparam LEVELS = tree_levels(ROWS);

  // PARTIAL PRODUCTS
  wire [W-1:0] a_wide;
  wire [W-1:0] partial[0:ROWS-1];

  genvar i;
  genvar l;
  genvar g;

  generate
    if (A_SIGNED != 0) begin : g_a_signed
      assign a_wide = {{(W - AW) {a[AW-1]}}, a};
    end else begin : g_a_unsigned
      assign a_wide = {{(W - AW) {1'b0}}, a};
    end

    for (i = 0; i < BW; i = i + 1) begin : g_pp
      if ((B_SIGNED != 0) && (i == BW - 1)) begin : g_negative
        assign partial[i] = ~(a_wide << i) & {W{b[i]}};
      end else begin : g_positive
        assign partial[i] = (a_wide & {W{b[i]}}) << i;
      end
    end
    if (B_SIGNED != 0) begin : g_increment
      assign partial[BW] = {{(W - 1) {1'b0}}, b[BW-1]};
    end

    // 3:2 TREE
    // Level l takes level_rows(l) rows from the level before and leaves
    // level_rows(l + 1) rows at the head of its own array.
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      wire [W-1:0] rows_in [0:ROWS-1];
      wire [W-1:0] rows_out[0:ROWS-1];

      for (g = 0; g < ROWS; g = g + 1) begin : g_take
        if (l == 0) begin : g_first
          assign rows_in[g] = partial[g];
        end else begin : g_next
          assign rows_in[g] = g_level[l-1].rows_out[g];
        end
      end

      for (g = 0; g < level_rows(l) / 3; g = g + 1) begin : g_group
        wire [W-1:0] x = rows_in[3*g];
        wire [W-1:0] y = rows_in[3*g+1];
        wire [W-1:0] z = rows_in[3*g+2];
        wire [W-2:0] majority = (x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0]) | (y[W-2:0] & z[W-2:0]);
        assign rows_out[2*g]   = x ^ y ^ z;
        assign rows_out[2*g+1] = {majority, 1'b0};
      end
      for (g = 0; g < level_rows(l) % 3; g = g + 1) begin : g_pass
        assign rows_out[2*(level_rows(l)/3)+g] = rows_in[3*(level_rows(l)/3)+g];
      end
      for (g = level_rows(l + 1); g < ROWS; g = g + 1) begin : g_idle
        assign rows_out[g] = {W{1'b0}};
      end
    end

    if (LEVELS == 0) begin : g_none
      assign sum   = partial[0];
      assign carry = (ROWS > 1) ? partial[ROWS-1] : {W{1'b0}};
    end else begin : g_pair
      assign sum   = g_level[LEVELS-1].rows_out[0];
      assign carry = g_level[LEVELS-1].rows_out[1];
    end
  endgenerate

endmodule
