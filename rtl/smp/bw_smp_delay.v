// Fixed-length shift register for aligning operands with pipeline stages.
module bw_smp_delay #(
    parameter W = 32,
    parameter N = 1
) (
    // verilator lint_off UNUSEDSIGNAL
    input          clk,  // unused when N is 0
    // verilator lint_on UNUSEDSIGNAL
    input  [W-1:0] in,
    output [W-1:0] out
);
  generate
    if (N == 0) begin : g_wire
      assign out = in;
    end else begin : g_shift
      reg [W-1:0] stage[0:N-1];
      integer i;
      always @(posedge clk) begin
        stage[0] <= in;
        for (i = 1; i < N; i = i + 1) stage[i] <= stage[i-1];
      end
      assign out = stage[N-1];
    end
  endgenerate
endmodule
