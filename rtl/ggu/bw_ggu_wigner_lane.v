// One Wigner-D entry of band 2 or 3 from its recurrence terms.
module bw_ggu_wigner_lane (
    input  wire          band3,
    input  wire [   5:0] index,
    input  wire [ 431:0] r1,     // band 1, Q44, (m, n) order
    input  wire [1199:0] prev,   // band l - 1, Q44, (m, n) order
    output wire [  47:0] entry
);

  localparam TERMS = 8;

  wire [103:0] terms;
  wire [143:0] coeffs;

  bw_ggu_wigner_rom u_rom (
      .band3 (band3),
      .index (index),
      .terms (terms),
      .coeffs(coeffs)
  );

  // PRODUCTS OF BAND 1 AND BAND L - 1
  reg signed [98:0] group_sum[0:2];
  reg        [12:0] term;
  reg signed [98:0] product;
  integer           t;

  always @(*) begin
    group_sum[0] = 99'sd0;
    group_sum[1] = 99'sd0;
    group_sum[2] = 99'sd0;
    term = 13'd0;
    product = 99'sd0;
    for (t = 0; t < TERMS; t = t + 1) begin
      term = terms[13*t+:13];
      product = $signed(r1[48*term[8:5]+:48]) * $signed(prev[48*term[4:0]+:48]);
      if (term[12]) begin
        if (term[9]) group_sum[term[11:10]] = group_sum[term[11:10]] - product;
        else group_sum[term[11:10]] = group_sum[term[11:10]] + product;
      end
    end
  end

  // COEFFICIENTS AND ONE ROUNDING
  wire signed [148:0] total = group_sum[0] * $signed(
      coeffs[0+:48]
  ) + group_sum[1] * $signed(
      coeffs[48+:48]
  ) + group_sum[2] * $signed(
      coeffs[96+:48]
  );

  bw_ggu_rnd44 #(
      .W    (149),
      .SHIFT(88)
  ) u_round (
      .value(total),
      .y    (entry)
  );

endmodule
