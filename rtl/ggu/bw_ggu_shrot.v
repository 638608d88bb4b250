// Rotation of SH bands 1 to 3, one row of D and three colours a cycle.
module bw_ggu_shrot #(
    parameter HAS_SH23 = 1
) (
    input  wire          clk,
    input  wire          en,
    input  wire [   3:0] phase,
    input  wire [   1:0] degree,
    input  wire [ 767:0] sh_in,   // FP16, j = 3 k + colour
    input  wire [ 368:0] d1,      // Q39, (m, n) order
    input  wire [ 999:0] d2,      // Q38
    input  wire [1910:0] d3,      // Q37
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
  // Rows of D^2 and D^3 are widened to Q39 so that one datapath serves all bands.
  reg [40:0] d_row[0:6];
  reg [6:0] d_flip;
  integer n;
  integer entry;
  integer band_value;
  integer m_value;

  always @(*) begin
    band_value = {30'd0, band};
    m_value = {{27{m[4]}}, m};
    entry = 0;
    for (n = 0; n < 7; n = n + 1) begin
      d_row[n]  = 41'd0;
      d_flip[n] = 1'b0;
      if (n < side) begin
        entry = (m_value + band_value) * side + n;
        case (band)
          2'd1: d_row[n] = d1[41*entry+:41];
          2'd2: d_row[n] = {d2[40*entry+:40], 1'b0};
          default: d_row[n] = {d3[39*entry+:39], 2'b00};
        endcase
        d_flip[n] = ((m_value + n - band_value) & 1) != 0;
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
      wire signed [83:0] term   [0:6];
      wire        [ 6:0] finite;
      genvar t;
      for (t = 0; t < 7; t = t + 1) begin : g_term
        wire [6:0] index = row_first + 7'd3 * t + colour;
        wire [15:0] h = (t < side) ? sh_in[16*index+:16] : 16'd0;
        wire [4:0] field = h[14:10];
        wire [10:0] significand = {(field != 5'd0), h[9:0]};
        wire [4:0] shift = (field == 5'd0) ? 5'd0 : field - 5'd1;

        // The significand product is exact, and the exponent only shifts it.
        wire signed [52:0] product = $signed(d_row[t]) * $signed({1'b0, significand});
        wire signed [52:0] signed_product = (h[15] ^ d_flip[t]) ? -product : product;

        assign term[t]   = {{31{signed_product[52]}}, signed_product} <<< shift;
        assign finite[t] = (field != 5'h1F);
      end

      wire signed [83:0] total = term[0] + term[1] + term[2] + term[3] + term[4] + term[5] + term[6];
      wire [83:0] magnitude = total[83] ? -total : total;
      wire [15:0] value;

      bw_ggu_round_fp #(
          .W   (84),
          .MANW(10),
          .EXPW(5)
      ) u_round (
          .sign     (total[83]),
          .magnitude(magnitude),
          .lsb_exp  (-16'sd63),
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
