// One Wigner-D entry a cycle of band 2 or 3 from the shared products, each over seven cycles.
module bw_ggu_wigner_lane #(
    parameter BAND      = 2,
    parameter LANE      = 0,
    parameter CONSTANTS = 3,
    parameter SLOTS     = 11,
    parameter USES      = {(3 * SLOTS) {1'b1}}  // product slots each group sum can take
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           en,
    input  wire [                    3:0] phase,     // entries issue in phases 0 to 14
    input  wire [           82*SLOTS-1:0] products,  // Q78 or Q77, three cycles after issue
    output wire                           valid,     // entry of phase - LATENCY
    output wire [                    5:0] index,
    output wire [(BAND == 2 ? 39 : 38):0] entry      // Q38 for band 2, Q37 for band 3
);

  `include "bw_ggu_wigner.vh"

  localparam DROP = (BAND == 2) ? 37 : 36;  // products down to 41 fraction bits
  localparam OW = (BAND == 2) ? 40 : 39;
  localparam [1:0] LANE_ID = LANE;
  localparam [3:0] LATENCY = BW_GGU_WIGNER_LAT;

  // ENTRY TABLE AT EACH STEP
  // The table is read again at each step, at the phase its entry issued in, so
  // that no control travels down the pipeline beside the data.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [4*SLOTS-1:0] sum_members;
  wire [      122:0] sum_coeffs;
  wire [4*SLOTS-1:0] scale_members;
  wire [      122:0] scale_coeffs;
  wire [4*SLOTS-1:0] done_members;
  wire [      122:0] done_coeffs;
  wire               sum_valid;
  wire               scale_valid;
  wire               done_valid;
  wire [        5:0] sum_index;
  wire [        5:0] scale_index;
  wire [        5:0] done_index;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_ggu_wigner_rom u_sum_rom (
      .band3  (BAND == 3),
      .lane   (LANE_ID),
      .phase  (phase - 4'd2),
      .valid  (sum_valid),
      .index  (sum_index),
      .members(sum_members),
      .coeffs (sum_coeffs)
  );

  bw_ggu_wigner_rom u_scale_rom (
      .band3  (BAND == 3),
      .lane   (LANE_ID),
      .phase  (phase - 4'd3),
      .valid  (scale_valid),
      .index  (scale_index),
      .members(scale_members),
      .coeffs (scale_coeffs)
  );

  bw_ggu_wigner_rom u_done_rom (
      .band3  (BAND == 3),
      .lane   (LANE_ID),
      .phase  (phase - LATENCY + 4'd1),
      .valid  (done_valid),
      .index  (done_index),
      .members(done_members),
      .coeffs (done_coeffs)
  );

  // The selects and negations each gate a whole product, so they are held in
  // two copies, one for each half of the product bits.
  localparam COPIES = 2;

  (* keep *)reg     [     3*SLOTS-1:0] selects     [0:COPIES-1];  // one bit per group of each product slot
  (* keep *)reg     [       SLOTS-1:0] negates     [0:COPIES-1];
  reg     [41*CONSTANTS-1:0] constants;
  reg                        write;
  reg     [             5:0] write_index;
  integer                    f;
  integer                    h;

  always @(posedge clk) begin
    if (en) begin
      for (f = 0; f < SLOTS; f = f + 1) begin
        for (h = 0; h < COPIES; h = h + 1) begin
          selects[h][3*f+:3] <= {3{sum_members[4*f+3]}} & (3'b001 << sum_members[4*f+1+:2]);
          negates[h][f]      <= sum_members[4*f];
        end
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

  // GROUP SUMS, TRUNCATED
  // A negated product enters as its complement plus one, so that no product is
  // negated on its own. Slots a group never takes are left out of its adder.
  reg     [85:0] group_sum [0:2];
  reg     [85:0] addend;
  reg     [85:0] take;
  reg     [85:0] flip;
  integer        g_sum;
  integer        s;
  integer        bit_index;

  always @(*) begin
    for (g_sum = 0; g_sum < 3; g_sum = g_sum + 1) begin
      group_sum[g_sum] = 86'd0;
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (USES[SLOTS*g_sum+s]) begin
          for (bit_index = 0; bit_index < 86; bit_index = bit_index + 1) begin
            take[bit_index] = selects[(bit_index*COPIES)/86][3*s+g_sum];
            flip[bit_index] = negates[(bit_index*COPIES)/86][s];
          end
          addend = {{4{products[82*s+81]}}, products[82*s+:82]} ^ flip;
          group_sum[g_sum] = group_sum[g_sum] + (addend & take) + {85'd0, take[0] & flip[0]};
        end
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
      // One copy of the truncated sum for each piece of the constant.
      (* keep *) reg [47:0] truncated[0:1];

      always @(posedge clk) begin
        if (en) begin
          truncated[0] <= group_sum[g][DROP+:48];
          truncated[1] <= group_sum[g][DROP+:48];
        end
      end

      bw_ggu_mul #(
          .AW     (41),
          .BW     (24),
          .AP     (21),
          .BP     (12),
          .BCOPIES(2)
      ) u_high (
          .clk(clk),
          .en (en),
          .a  (constants[41*g+:41]),
          .b  ({truncated[1][47:24], truncated[0][47:24]}),
          .y  (scaled_high[g])
      );

      bw_ggu_mul #(
          .AW     (41),
          .BW     (25),
          .AP     (21),
          .BP     (13),
          .BCOPIES(2)
      ) u_low (
          .clk(clk),
          .en (en),
          .a  (constants[41*g+:41]),
          .b  ({1'b0, truncated[1][23:0], 1'b0, truncated[0][23:0]}),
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
