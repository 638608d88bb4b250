// Pipelined minimum tree, ties to the lowest index.
module bw_min_tree #(
    parameter N      = 64,
    parameter DW     = 6,
    parameter STAGES = 2,
    parameter IW     = (N > 1) ? $clog2(N) : 1
) (
    // The clock and enable are unused when STAGES is zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire            clk,
    input  wire            rst_n,
    input  wire            en,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire            in_valid,
    input  wire [N*DW-1:0] in_vals,
    output wire            out_valid,
    output wire [  DW-1:0] out_min,
    output wire [  IW-1:0] out_idx
);

  localparam LEVELS = (N > 1) ? $clog2(N) : 1;
  localparam LEAVES = 1 << LEVELS;
  localparam EW = DW + IW;  // value and index of one node
  localparam TREE_STAGES = (STAGES < LEVELS) ? STAGES : LEVELS;
  localparam EXTRA_STAGES = STAGES - TREE_STAGES;

  // LEAVES
  wire [LEAVES*EW-1:0] leaves;

  genvar leaf;
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf
      localparam [IW-1:0] INDEX = leaf;

      if (leaf < N) begin : g_real
        assign leaves[leaf*EW+:EW] = {in_vals[leaf*DW+:DW], INDEX};
      end else begin : g_pad
        assign leaves[leaf*EW+:EW] = {{DW{1'b1}}, INDEX};
      end
    end
  endgenerate

  // COMPARATOR LEVELS
  genvar level, node;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      localparam WIDTH = LEAVES >> level;
      localparam REGISTERED = (level > 0) && (STAGES > 0)
                              && ((level * TREE_STAGES) / LEVELS > ((level - 1) * TREE_STAGES) / LEVELS);
      wire [WIDTH*EW-1:0] nodes;
      wire                valid;

      if (level == 0) begin : g_root
        assign nodes = leaves;
        assign valid = in_valid;
      end else begin : g_cmp
        wire [WIDTH*EW-1:0] merged;

        for (node = 0; node < WIDTH; node = node + 1) begin : g_node
          wire [EW-1:0] left = g_level[level-1].nodes[(2*node)*EW+:EW];
          wire [EW-1:0] right = g_level[level-1].nodes[(2*node+1)*EW+:EW];
          assign merged[node*EW+:EW] = (right[EW-1:IW] < left[EW-1:IW]) ? right : left;
        end

        if (REGISTERED) begin : g_reg
          reg [WIDTH*EW-1:0] nodes_q;
          reg                valid_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) valid_q <= 1'b0;
            else if (en) valid_q <= g_level[level-1].valid;
          end

          always @(posedge clk) begin
            if (en) nodes_q <= merged;
          end

          assign nodes = nodes_q;
          assign valid = valid_q;
        end else begin : g_comb
          assign nodes = merged;
          assign valid = g_level[level-1].valid;
        end
      end
    end
  endgenerate

  // EXTRA OUTPUT STAGES
  generate
    if (EXTRA_STAGES > 0) begin : g_extra
      reg [EW-1:0] result_q[0:EXTRA_STAGES-1];
      reg [EXTRA_STAGES-1:0] valid_q;
      integer i;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid_q <= {EXTRA_STAGES{1'b0}};
        else if (en) begin
          valid_q[0] <= g_level[LEVELS].valid;
          for (i = 1; i < EXTRA_STAGES; i = i + 1) valid_q[i] <= valid_q[i-1];
        end
      end

      always @(posedge clk) begin
        if (en) begin
          result_q[0] <= g_level[LEVELS].nodes[EW-1:0];
          for (i = 1; i < EXTRA_STAGES; i = i + 1) result_q[i] <= result_q[i-1];
        end
      end

      assign out_valid = valid_q[EXTRA_STAGES-1];
      assign out_min   = result_q[EXTRA_STAGES-1][EW-1:IW];
      assign out_idx   = result_q[EXTRA_STAGES-1][IW-1:0];
    end else begin : g_direct
      assign out_valid = g_level[LEVELS].valid;
      assign out_min   = g_level[LEVELS].nodes[EW-1:IW];
      assign out_idx   = g_level[LEVELS].nodes[IW-1:0];
    end
  endgenerate

endmodule
