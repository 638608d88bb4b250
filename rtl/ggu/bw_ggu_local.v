// Normalised rotation B = Q rho in Q39, one entry a cycle.
module bw_ggu_local (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [773:0] forms,     // 9 x 86-bit signed, row major
    input  wire [  6:0] lead,
    input  wire [ 47:0] rho,
    output reg  [368:0] local_rot  // 9 x Q39
);

  wire        [ 3:0] index = (phase < 4'd9) ? phase : 4'd0;
  wire signed [85:0] form = forms[86*index+:86];

  // |form| <= norm < 2^(lead + 1), so the left shift cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [85:0] justified = form <<< (7'd83 - lead);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [49:0] scaled = justified[85:36];
  wire signed [98:0] product = scaled * $signed({1'b0, rho});
  wire        [40:0] entry;

  bw_ggu_rnd_fix #(
      .W    (99),
      .SHIFT(55),
      .OW   (41)
  ) u_round (
      .value(product),
      .y    (entry)
  );

  always @(posedge clk) begin
    if (en && phase < 4'd9) local_rot[41*index+:41] <= entry;
  end

endmodule
