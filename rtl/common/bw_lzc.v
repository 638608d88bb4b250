// Leading-zero count of an unsigned vector.
module bw_lzc #(
    parameter W  = 32,
    parameter CW = $clog2(W + 1)
) (
    input  wire [ W-1:0] in,
    output reg  [CW-1:0] count
);

  integer i;
  reg     found;

  always @(*) begin
    count = {CW{1'b0}};
    found = 1'b0;
    for (i = W - 1; i >= 0; i = i - 1) begin
      if (in[i]) found = 1'b1;
      else if (!found) count = count + 1'b1;
    end
  end

endmodule
