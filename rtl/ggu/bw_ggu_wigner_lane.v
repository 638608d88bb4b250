// One Wigner-D entry a cycle of band 2 or 3, from the term table of its lane.
module bw_ggu_wigner_lane #(
    parameter BAND      = 2,
    parameter LANE      = 0,
    parameter PRODUCTS  = 8,
    parameter CONSTANTS = 3
) (
    input  wire [                    3:0] phase,
    input  wire [                  368:0] r1,     // band 1, Q39, (m, n) order
    input  wire [                 1024:0] prev,   // band l - 1, Q39 or Q38 in 41-bit slots
    output wire                           valid,
    output wire [                    5:0] index,
    output wire [(BAND == 2 ? 39 : 38):0] entry   // Q38 for band 2, Q37 for band 3
);

  localparam DROP = (BAND == 2) ? 37 : 36;  // products down to 41 fraction bits
  localparam OW = (BAND == 2) ? 40 : 39;
  localparam [1:0] LANE_ID = LANE;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [103:0] terms;  // slots above PRODUCTS are empty in this lane
  wire [122:0] coeffs;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_ggu_wigner_rom u_rom (
      .band3 (BAND == 3),
      .lane  (LANE_ID),
      .phase (phase),
      .valid (valid),
      .index (index),
      .terms (terms),
      .coeffs(coeffs)
  );

  // PRODUCTS OF BAND 1 AND BAND L - 1
  reg signed [85:0] group_sum[0:2];
  reg        [12:0] term;
  reg signed [81:0] product;
  integer           t;

  always @(*) begin
    group_sum[0] = 86'sd0;
    group_sum[1] = 86'sd0;
    group_sum[2] = 86'sd0;
    term = 13'd0;
    product = 82'sd0;
    for (t = 0; t < PRODUCTS; t = t + 1) begin
      term = terms[13*t+:13];
      product = $signed(r1[41*term[8:5]+:41]) * $signed(prev[41*term[4:0]+:41]);
      if (term[12]) begin
        if (term[9]) group_sum[term[11:10]] = group_sum[term[11:10]] - {{4{product[81]}}, product};
        else group_sum[term[11:10]] = group_sum[term[11:10]] + {{4{product[81]}}, product};
      end
    end
  end

  // TRUNCATED TERMS, CONSTANTS AND ONE ROUNDING
  reg signed [47:0] truncated;
  reg signed [90:0] total;
  integer           g;

  always @(*) begin
    truncated = 48'sd0;
    total = 91'sd0;
    for (g = 0; g < CONSTANTS; g = g + 1) begin
      truncated = group_sum[g][DROP+:48];
      total = total + truncated * $signed(coeffs[41*g+:41]);
    end
  end

  bw_ggu_rnd_fix #(
      .W    (91),
      .SHIFT(80 - OW + 2),
      .OW   (OW)
  ) u_round (
      .value(total),
      .y    (entry)
  );

endmodule
