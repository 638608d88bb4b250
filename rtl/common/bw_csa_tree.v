// Sum of several rows reduced to carry-save form by a tree of 3:2 compressors.
module bw_csa_tree #(
    parameter N = 3,  // rows
    parameter W = 32  // width, sum + carry taken modulo 2^W
) (
    input  wire [N*W-1:0] rows,
    output wire [  W-1:0] sum,
    output wire [  W-1:0] carry
);

  function integer next_rows;
    input integer count;
    begin
      next_rows = 2 * (count / 3) + (count % 3);
    end
  endfunction

  function integer level_rows;
    input integer level;
    integer l;
    begin
      level_rows = N;
      for (l = 0; l < level; l = l + 1) level_rows = next_rows(level_rows);
    end
  endfunction

  function integer tree_levels;
    input integer count;
    integer r;
    begin
      tree_levels = 0;
      r = count;
      while (r > 2) begin
        r = next_rows(r);
        tree_levels = tree_levels + 1;
      end
    end
  endfunction

  localparam LEVELS = tree_levels(N);

  genvar l;
  genvar g;

  // 3:2 TREE
  // Level l takes level_rows(l) rows from the level before and leaves
  // level_rows(l + 1) rows at the head of its own array.
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      wire [W-1:0] rows_in [0:N-1];
      wire [W-1:0] rows_out[0:N-1];

      for (g = 0; g < N; g = g + 1) begin : g_take
        if (l == 0) begin : g_first
          assign rows_in[g] = rows[g*W+:W];
        end else begin : g_next
          assign rows_in[g] = g_level[l-1].rows_out[g];
        end
      end

      for (g = 0; g < level_rows(l) / 3; g = g + 1) begin : g_group
        wire [W-1:0] x = rows_in[3*g];
        wire [W-1:0] y = rows_in[3*g+1];
        wire [W-1:0] z = rows_in[3*g+2];
        wire [W-2:0] majority = (x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0]) |
            (y[W-2:0] & z[W-2:0]);
        assign rows_out[2*g]   = x ^ y ^ z;
        assign rows_out[2*g+1] = {majority, 1'b0};
      end
      for (g = 0; g < level_rows(l) % 3; g = g + 1) begin : g_pass
        assign rows_out[2*(level_rows(l)/3)+g] = rows_in[3*(level_rows(l)/3)+g];
      end
      for (g = level_rows(l + 1); g < N; g = g + 1) begin : g_idle
        assign rows_out[g] = {W{1'b0}};
      end
    end

    if (LEVELS > 0) begin : g_pair
      assign sum   = g_level[LEVELS-1].rows_out[0];
      assign carry = g_level[LEVELS-1].rows_out[1];
    end else if (N == 2) begin : g_two
      assign sum   = rows[W-1:0];
      assign carry = rows[2*W-1:W];
    end else begin : g_one
      assign sum   = rows[W-1:0];
      assign carry = {W{1'b0}};
    end
  endgenerate

endmodule
