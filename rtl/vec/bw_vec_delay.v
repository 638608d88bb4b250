// Fixed delay of a data bus, no reset.
module bw_vec_delay #(
    parameter W = 1,
    parameter N = 1
) (
    input  wire         clk,
    input  wire [W-1:0] d,
    output wire [W-1:0] q
);

  reg [W-1:0] stages[0:N-1];
  integer i;

  always @(posedge clk) begin
    stages[0] <= d;
    for (i = 1; i < N; i = i + 1) stages[i] <= stages[i-1];
  end

  assign q = stages[N-1];

endmodule
