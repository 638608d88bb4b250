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

  // PARTIAL PRODUCTS
  wire [     W-1:0] a_wide;
  wire [ROWS*W-1:0] partial;

  genvar i;

  generate
    if (A_SIGNED != 0) begin : g_a_signed
      assign a_wide = {{(W - AW) {a[AW-1]}}, a};
    end else begin : g_a_unsigned
      assign a_wide = {{(W - AW) {1'b0}}, a};
    end

    for (i = 0; i < BW; i = i + 1) begin : g_pp
      if ((B_SIGNED != 0) && (i == BW - 1)) begin : g_negative
        assign partial[i*W+:W] = ~(a_wide << i) & {W{b[i]}};
      end else begin : g_positive
        assign partial[i*W+:W] = (a_wide & {W{b[i]}}) << i;
      end
    end
    if (B_SIGNED != 0) begin : g_increment
      assign partial[BW*W+:W] = {{(W - 1) {1'b0}}, b[BW-1]};
    end
  endgenerate

  // REDUCTION
  bw_csa_tree #(
      .N(ROWS),
      .W(W)
  ) u_tree (
      .rows (partial),
      .sum  (sum),
      .carry(carry)
  );

endmodule
