// One Wigner-D entry a cycle of band 2 or 3, each over eight cycles, from the term table of its lane.
module bw_ggu_wigner_lane #(
    parameter BAND      = 2,
    parameter LANE      = 0,
    parameter PRODUCTS  = 8,
    parameter CONSTANTS = 3
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           en,
    input  wire [                    3:0] phase,  // entries issue in phases 0 to 14
    input  wire [                  368:0] r1,     // band 1, Q39, (m, n) order
    input  wire [                 1024:0] prev,   // band l - 1, Q39 or Q38 in 41-bit slots
    output wire                           valid,  // entry of phase - LATENCY
    output wire [                    5:0] index,
    output wire [(BAND == 2 ? 39 : 38):0] entry   // Q38 for band 2, Q37 for band 3
);

  `include "bw_ggu_wigner.vh"

  localparam DROP = (BAND == 2) ? 37 : 36;  // products down to 41 fraction bits
  localparam OW = (BAND == 2) ? 40 : 39;
  localparam [1:0] LANE_ID = LANE;
  localparam [3:0] LATENCY = BW_GGU_WIGNER_LAT;

  // TERM TABLE AT EACH STEP
  // The table is read again one cycle ahead of each step, at the phase its
  // entry issued in, so that no control travels down the pipeline beside the data.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [103:0] issue_terms;  // slots above PRODUCTS are empty in this lane
  wire [103:0] sum_terms;
  wire [122:0] scale_coeffs;
  wire         issue_valid;
  wire         sum_valid;
  wire         scale_valid;
  wire         done_valid;
  wire [  5:0] issue_index;
  wire [  5:0] sum_index;
  wire [  5:0] scale_index;
  wire [  5:0] done_index;
  wire [103:0] scale_terms;
  wire [103:0] done_terms;
  wire [122:0] issue_coeffs;
  wire [122:0] sum_coeffs;
  wire [122:0] done_coeffs;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_ggu_wigner_rom u_issue_rom (
      .band3 (BAND == 3),
      .lane  (LANE_ID),
      .phase (phase + 4'd1),
      .valid (issue_valid),
      .index (issue_index),
      .terms (issue_terms),
      .coeffs(issue_coeffs)
  );

  bw_ggu_wigner_rom u_sum_rom (
      .band3 (BAND == 3),
      .lane  (LANE_ID),
      .phase (phase - 4'd2),
      .valid (sum_valid),
      .index (sum_index),
      .terms (sum_terms),
      .coeffs(sum_coeffs)
  );

  bw_ggu_wigner_rom u_scale_rom (
      .band3 (BAND == 3),
      .lane  (LANE_ID),
      .phase (phase - 4'd3),
      .valid (scale_valid),
      .index (scale_index),
      .terms (scale_terms),
      .coeffs(scale_coeffs)
  );

  bw_ggu_wigner_rom u_done_rom (
      .band3 (BAND == 3),
      .lane  (LANE_ID),
      .phase (phase - LATENCY + 4'd1),
      .valid (done_valid),
      .index (done_index),
      .terms (done_terms),
      .coeffs(done_coeffs)
  );

  reg     [ 10*PRODUCTS-1:0] operands;  // {negate, band 1 entry, band l - 1 entry} of each product
  reg     [  3*PRODUCTS-1:0] members;  // one bit per group of each product
  reg     [41*CONSTANTS-1:0] constants;
  reg                        write;
  reg     [             5:0] write_index;
  integer                    f;

  always @(posedge clk) begin
    if (en) begin
      for (f = 0; f < PRODUCTS; f = f + 1) begin
        operands[10*f+:10] <= issue_terms[13*f+:10];
        members[3*f+:3] <= {3{sum_terms[13*f+12]}} & (3'b001 << sum_terms[13*f+10+:2]);
      end
      constants <= scale_coeffs[41*CONSTANTS-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write       <= 1'b0;
      write_index <= 6'd0;
    end else if (en) begin
      write       <= done_valid;
      write_index <= done_index;
    end
  end

  assign valid = write;
  assign index = write_index;

  // PRODUCTS OF BAND 1 AND BAND L - 1
  wire [82:0] product[0:PRODUCTS-1];

  genvar t;
  generate
    for (t = 0; t < PRODUCTS; t = t + 1) begin : g_product
      wire [ 9:0] term = operands[10*t+:10];
      reg  [41:0] left;
      reg  [40:0] right;

      // The sign of the term goes on its band 1 factor, one bit wider so that -2
      // negates exactly, and the group sums below need no negation.
      wire [41:0] factor = {r1[41*term[8:5]+40], r1[41*term[8:5]+:41]};

      always @(posedge clk) begin
        if (en) begin
          left  <= term[9] ? -factor : factor;
          right <= prev[41*term[4:0]+:41];
        end
      end

      bw_ggu_mul #(
          .AW(42),
          .BW(41),
          .AP(21),
          .BP(14)
      ) u_mul (
          .clk(clk),
          .en (en),
          .a  (left),
          .b  (right),
          .y  (product[t])
      );
    end
  endgenerate

  // GROUP SUMS, TRUNCATED
  reg     [85:0] group_sum[0:2];
  integer        g_sum;
  integer        s;

  always @(*) begin
    for (g_sum = 0; g_sum < 3; g_sum = g_sum + 1) begin
      group_sum[g_sum] = 86'd0;
      for (s = 0; s < PRODUCTS; s = s + 1) begin
        group_sum[g_sum] = group_sum[g_sum] +
            ({{3{product[s][82]}}, product[s]} & {86{members[3*s+g_sum]}});
      end
    end
  end

  // CONSTANTS AND ONE ROUNDING
  // Each truncated sum meets its constant in two products of its upper and lower
  // 24 bits, which the total adds back together.
  wire [64:0] scaled_high[0:CONSTANTS-1];
  wire [65:0] scaled_low [0:CONSTANTS-1];

  genvar g;
  generate
    for (g = 0; g < CONSTANTS; g = g + 1) begin : g_scale
      reg [47:0] truncated;

      always @(posedge clk) begin
        if (en) truncated <= group_sum[g][DROP+:48];
      end

      bw_ggu_mul #(
          .AW(41),
          .BW(24),
          .AP(21),
          .BP(12)
      ) u_high (
          .clk(clk),
          .en (en),
          .a  (constants[41*g+:41]),
          .b  (truncated[47:24]),
          .y  (scaled_high[g])
      );

      bw_ggu_mul #(
          .AW(41),
          .BW(25),
          .AP(21),
          .BP(13)
      ) u_low (
          .clk(clk),
          .en (en),
          .a  (constants[41*g+:41]),
          .b  ({1'b0, truncated[23:0]}),
          .y  (scaled_low[g])
      );
    end
  endgenerate

  reg     [90:0] total;
  reg     [90:0] sum;
  integer        c;

  always @(*) begin
    sum = 91'd0;
    for (c = 0; c < CONSTANTS; c = c + 1) begin
      sum = sum + {{2{scaled_high[c][64]}}, scaled_high[c], 24'd0} + {{25{scaled_low[c][65]}}, scaled_low[c]};
    end
  end

  always @(posedge clk) begin
    if (en) total <= sum;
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
