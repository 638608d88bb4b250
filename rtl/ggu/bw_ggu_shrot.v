// Rotation of SH bands 1 to 3, one row of D and three colours a cycle.
module bw_ggu_shrot #(
    parameter HAS_SH23 = 1
) (
    input  wire          clk,
    input  wire          en,
    input  wire [   3:0] phase,
    input  wire [   1:0] degree,
    input  wire [ 767:0] sh_in,   // FP16, j = 3 k + colour
    input  wire [ 431:0] d1,      // Q44 (m, n) order
    input  wire [1199:0] d2,
    input  wire [2351:0] d3,
    output wire [ 767:0] sh_out
);

  localparam [15:0] FP16_QNAN = 16'h7E00;

  // ROW OF THIS CYCLE
  reg [1:0] band;
  reg signed [4:0] m;

  always @(*) begin
    if (phase < 4'd3) begin
      band = 2'd1;
      m    = $signed({1'b0, phase}) - 5'sd1;
    end else if (phase < 4'd8) begin
      band = 2'd2;
      m    = $signed({1'b0, phase}) - 5'sd5;
    end else begin
      band = 2'd3;
      m    = $signed({1'b0, phase}) - 5'sd11;
    end
  end

  wire [3:0] side = {1'b0, band, 1'b1};  // 2l + 1
  wire [3:0] base = {2'b00, band} * {2'b00, band} + {2'b00, band};  // l^2 + l
  wire [6:0] row_first = 7'd3 * ({3'd0, base} - {5'd0, band});  // coefficient j of n = -l
  wire [6:0] row_out = 7'd3 * ({3'd0, base} + {{2{m[4]}}, m});
  reg [47:0] d_row[0:6];
  integer n;
  integer entry;
  integer band_value;
  integer m_value;

  always @(*) begin
    band_value = {30'd0, band};
    m_value = {{27{m[4]}}, m};
    entry = 0;
    for (n = 0; n < 7; n = n + 1) begin
      d_row[n] = 48'd0;
      if (n < side) begin
        entry = (m_value + band_value) * side + n;
        case (band)
          2'd1: d_row[n] = d1[48*entry+:48];
          2'd2: d_row[n] = d2[48*entry+:48];
          default: d_row[n] = d3[48*entry+:48];
        endcase
        if (((m_value + n - band_value) & 1) != 0) d_row[n] = -d_row[n];
      end
    end
  end

  // THREE COLOURS
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [767:0] rotated;  // band 0 slots are copied, not rotated
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 47:0] results;

  genvar colour;
  generate
    for (colour = 0; colour < 3; colour = colour + 1) begin : g_colour
      wire signed [41:0] coeff  [0:6];
      wire        [ 6:0] finite;
      genvar t;
      for (t = 0; t < 7; t = t + 1) begin : g_term
        wire [6:0] index = row_first + 7'd3 * t + colour;

        bw_ggu_f16_fix u_fix (
            .h     ((t < side) ? sh_in[16*index+:16] : 16'd0),
            .value (coeff[t]),
            .finite(finite[t])
        );
      end

      wire signed [92:0] total = $signed(
          d_row[0]
      ) * coeff[0] + $signed(
          d_row[1]
      ) * coeff[1] + $signed(
          d_row[2]
      ) * coeff[2] + $signed(
          d_row[3]
      ) * coeff[3] + $signed(
          d_row[4]
      ) * coeff[4] + $signed(
          d_row[5]
      ) * coeff[5] + $signed(
          d_row[6]
      ) * coeff[6];
      wire [92:0] magnitude = total[92] ? -total : total;
      wire [15:0] value;

      bw_ggu_round_fp #(
          .W   (93),
          .MANW(10),
          .EXPW(5)
      ) u_round (
          .sign     (total[92]),
          .magnitude(magnitude),
          .lsb_exp  (-16'sd68),
          .y        (value)
      );

      assign results[16*colour+:16] = (&finite) ? value : FP16_QNAN;
    end
  endgenerate

  integer c;

  always @(posedge clk) begin
    if (en && phase < 4'd15) begin
      for (c = 0; c < 3; c = c + 1) rotated[16*({25'd0, row_out}+c)+:16] <= results[16*c+:16];
    end
  end

  // BAND 0 AND DEGREE MASK
  genvar j;
  generate
    for (j = 0; j < 48; j = j + 1) begin : g_mask
      localparam [1:0] BAND_J = (j < 3) ? 2'd0 : (j < 12) ? 2'd1 : (j < 27) ? 2'd2 : 2'd3;
      if (j < 3) begin : g_dc
        assign sh_out[16*j+:16] = sh_in[16*j+:16];
      end else begin : g_rotated
        wire keep = (degree >= BAND_J) && (HAS_SH23 != 0 || j < 12);
        assign sh_out[16*j+:16] = keep ? rotated[16*j+:16] : 16'd0;
      end
    end
  endgenerate

endmodule
