// Population count.
module bw_popcount #(
    parameter W  = 32,
    parameter CW = $clog2(W + 1)
) (
    input  wire [ W-1:0] in,
    output reg  [CW-1:0] count
);

  integer i;

  always @(*) begin
    count = {CW{1'b0}};
    for (i = 0; i < W; i = i + 1) count = count + {{(CW - 1) {1'b0}}, in[i]};
  end

endmodule
