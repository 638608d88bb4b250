// Rotation of SH bands 1 to 3, one row of D and three colours a cycle, each over seven cycles.
module bw_ggu_shrot #(
    parameter HAS_SH23 = 1
) (
    input wire clk,
    input wire rst_n,
    input wire en,
    input wire [3:0] phase,  // rows issue in phases 0 to 14
    input wire [1:0] degree,
    input wire [719:0] sh_in,  // FP16 coefficients 3 to 47, j = 3 k + colour, held to phase 14
    input wire [368:0] d1,  // Q39, (m, n) order, held to phase 14
    input wire [999:0] d2,  // Q38
    input wire [1910:0] d3,  // Q37
    output wire [719:0] sh_out,  // coefficients 3 to 47, complete LATENCY - 1 cycles after phase 15
    output wire [1439:0] sh_wide  // the same sums in FP32, rounded to odd
);

  localparam [15:0] FP16_QNAN = 16'h7E00;
  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam [3:0] LATENCY = 4'd6;  // operands, products, sum, sign, leading zeros, alignment

  // ROW OF A PHASE
  function [4:0] row_of;  // {band, m + 3}
    input [3:0] p;
    reg [1:0] band;
    reg [2:0] m_plus;
    begin
      if (p < 4'd3) begin
        band   = 2'd1;
        m_plus = p[2:0] + 3'd2;
      end else if (p < 4'd8) begin
        band   = 2'd2;
        m_plus = p[2:0] - 3'd2;
      end else begin
        band   = 2'd3;
        m_plus = p[2:0];
      end
      row_of = {band, m_plus};
    end
  endfunction

  wire [4:0] issue_row = row_of(phase);
  wire [1:0] band = issue_row[4:3];
  wire [2:0] m_plus = issue_row[2:0];  // m + 3

  // OPERANDS
  // Rows of D^2 and D^3 are widened to Q39 so that one datapath serves all bands.
  reg [40:0] d_row[0:6];
  reg [6:0] d_flip;
  integer n;
  integer entry;

  always @(*) begin
    entry = 0;
    for (n = 0; n < 7; n = n + 1) begin
      d_row[n]  = 41'd0;
      d_flip[n] = 1'b0;
      case (band)
        2'd1: begin
          entry = ({29'd0, m_plus} - 2) * 3 + n;
          if (n < 3) begin
            d_row[n]  = d1[41*entry+:41];
            d_flip[n] = (({29'd0, m_plus} + n) & 1) != 0;
          end
        end
        2'd2: begin
          entry = ({29'd0, m_plus} - 1) * 5 + n;
          if (n < 5) begin
            d_row[n]  = {d2[40*entry+:40], 1'b0};
            d_flip[n] = (({29'd0, m_plus} + n) & 1) == 0;
          end
        end
        default: begin
          entry = {29'd0, m_plus} * 7 + n;
          if (n < 7) begin
            d_row[n]  = {d3[39*entry+:39], 2'b00};
            d_flip[n] = (({29'd0, m_plus} + n) & 1) != 0;
          end
        end
      endcase
    end
  end

  // Coefficient j of term n in band l is 3 (l^2 + n) + colour, so it depends on the band alone.
  wire [15:0] coefficient[0:6][0:2];

  genvar t;
  genvar colour;
  genvar part;
  generate
    for (t = 0; t < 7; t = t + 1) begin : g_pick
      for (colour = 0; colour < 3; colour = colour + 1) begin : g_colour
        localparam integer J1 = 3 * (1 + t) + colour;
        localparam integer J2 = 3 * (4 + t) + colour;
        localparam integer J3 = 3 * (9 + t) + colour;
        wire [15:0] h1 = (t < 3) ? sh_in[16*(J1-3)+:16] : 16'd0;
        wire [15:0] h2 = (t < 5) ? sh_in[16*(J2-3)+:16] : 16'd0;
        wire [15:0] h3 = sh_in[16*(J3-3)+:16];

        assign coefficient[t][colour] = (band == 2'd1) ? h1 : (band == 2'd2) ? h2 : h3;
      end
    end
  endgenerate

  // The sign, significand and exponent shift of each coefficient are taken apart
  // here, so that the next cycle holds the product alone.
  // Each factor has a second copy for the low half of op_d, so that neither
  // copy fans out to the whole product.
  reg        [40:0] op_d         [0:6];
  reg signed [11:0] op_factor    [0:6] [0:2];
  (* keep *)reg signed [11:0] op_factor_low[0:6] [0:2];
  reg        [ 4:0] op_shift     [0:6] [0:2];
  reg        [ 6:0] op_finite    [0:2];
  integer           k;
  integer           c;

  always @(posedge clk) begin
    if (en) begin
      for (k = 0; k < 7; k = k + 1) begin
        op_d[k] <= d_row[k];
        for (c = 0; c < 3; c = c + 1) begin
          op_factor[k][c] <= (coefficient[k][c][15] ^ d_flip[k]) ? -$signed(
              {1'b0, |coefficient[k][c][14:10], coefficient[k][c][9:0]}
          ) : $signed(
              {1'b0, |coefficient[k][c][14:10], coefficient[k][c][9:0]}
          );
          op_factor_low[k][c] <= (coefficient[k][c][15] ^ d_flip[k]) ? -$signed(
              {1'b0, |coefficient[k][c][14:10], coefficient[k][c][9:0]}
          ) : $signed(
              {1'b0, |coefficient[k][c][14:10], coefficient[k][c][9:0]}
          );
          op_shift[k][c] <= (coefficient[k][c][14:10] == 5'd0) ? 5'd0 : coefficient[k][c][14:10] - 5'd1;
          op_finite[c][k] <= (coefficient[k][c][14:10] != 5'h1F);
        end
      end
    end
  end

  // THREE COLOURS
  wire [47:0] results;
  wire [95:0] wide_results;

  generate
    for (colour = 0; colour < 3; colour = colour + 1) begin : g_sum
      reg     [52:0] product                   [0:6];
      (* keep *)reg     [14:0] shift                     [0:6];  // three copies, one per slice of the shifter
      reg     [ 6:0] finite;
      reg     [83:0] low_sum;  // terms 0 to 3
      reg     [83:0] high_sum;  // terms 4 to 6
      reg     [ 3:0] finite_all;
      reg            negative;
      reg     [83:0] magnitude;
      reg     [83:0] low;
      reg     [83:0] high;
      integer        u;

      // The significand product is exact, and the exponent only shifts it.
      for (t = 0; t < 7; t = t + 1) begin : g_term
        always @(posedge clk) begin
          if (en) begin
            product[t] <= ($signed(
                op_d[t][40:20]
            ) * op_factor[t][colour] <<< 20) + $signed(
                {1'b0, op_d[t][19:0]}
            ) * op_factor_low[t][colour];
            shift[t] <= {3{op_shift[t][colour]}};
          end
        end
      end

      always @(posedge clk) begin
        if (en) finite <= op_finite[colour];
      end

      // Each copy of a shift drives its own slice of the shifter.
      wire [83:0] shifted[0:6];

      for (t = 0; t < 7; t = t + 1) begin : g_shift
        for (part = 0; part < 3; part = part + 1) begin : g_slice
          localparam LOW = 28 * part;
          /* verilator lint_off UNUSEDSIGNAL */
          wire [83:0] slice = {{31{product[t][52]}}, product[t]} << shift[t][5*part+:5];
          /* verilator lint_on UNUSEDSIGNAL */
          assign shifted[t][LOW+:28] = slice[LOW+:28];
        end
      end

      always @(*) begin
        low  = 84'd0;
        high = 84'd0;
        for (u = 0; u < 4; u = u + 1) low = low + shifted[u];
        for (u = 4; u < 7; u = u + 1) high = high + shifted[u];
      end

      // The sum and its negation are formed side by side, and the sign picks one.
      wire        [83:0] total = low_sum + high_sum;
      wire        [83:0] negated = ~low_sum + ~high_sum + 84'd2;

      // ROUNDING
      wire        [ 6:0] zeros;
      reg         [ 6:0] lead_zeros;
      reg         [83:0] aligned_magnitude;
      reg                aligned_negative;
      reg                round_negative;
      reg                round_zero;
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [23:0] wide_kept;  // the leading one is implied
      wire               wide_guard;
      wire               wide_sticky;
      wire signed [17:0] wide_exp;  // -63 to 19
      /* verilator lint_on UNUSEDSIGNAL */
      reg         [22:0] odd_kept;
      reg                odd_inexact;
      reg         [ 7:0] odd_exp;

      bw_lzc #(
          .W(84)
      ) u_lzc (
          .in   (magnitude),
          .count(zeros)
      );

      // The sum is cut to FP32 and rounded to odd, so the tile scheduler can mix
      // it and still round once to the FP16 that the record holds. The FP16
      // result is rounded from that value, which gives the same bits as a
      // rounding of the exact sum because FP32 keeps 13 more bits. A nonzero sum
      // is at least 2^-63 and below 2^20, so it is always a normal FP32 number.
      bw_ggu_align #(
          .W   (84),
          .MANW(23),
          .EXPW(8)
      ) u_wide_align (
          .magnitude (aligned_magnitude),
          .lsb_exp   (-16'sd63),
          .zeros     (lead_zeros),
          .kept      (wide_kept),
          .guard     (wide_guard),
          .sticky    (wide_sticky),
          .target_exp(wide_exp)
      );

      always @(posedge clk) begin
        if (en) begin
          low_sum           <= low;
          high_sum          <= high;
          finite_all[0]     <= &finite;
          negative          <= total[83];
          magnitude         <= total[83] ? negated : total;
          finite_all[1]     <= finite_all[0];
          lead_zeros        <= zeros;
          aligned_magnitude <= magnitude;
          aligned_negative  <= negative;
          finite_all[2]     <= finite_all[1];
          round_negative    <= aligned_negative;
          round_zero        <= ~|aligned_magnitude;
          odd_kept          <= wide_kept[22:0];
          odd_inexact       <= wide_guard | wide_sticky;
          odd_exp           <= wide_exp[7:0] + 8'd127;
          finite_all[3]     <= finite_all[2];
        end
      end

      wire [31:0] wide_value = round_zero ? 32'd0 :
          {round_negative, odd_exp, odd_kept[22:1], odd_kept[0] | odd_inexact};
      wire [15:0] value;

      bw_fp32_to_fp16 u_narrow (
          .a(wide_value),
          .y(value)
      );

      assign results[16*colour+:16] = finite_all[3] ? value : FP16_QNAN;
      assign wide_results[32*colour+:32] = finite_all[3] ? wide_value : FP32_QNAN;
    end
  endgenerate

  // RESULTS
  // The row is decoded a cycle ahead of its write.
  reg [719:0] rotated;
  reg [1439:0] rotated_wide;
  wire [3:0] next = phase - LATENCY + 4'd1;
  wire [4:0] next_row = row_of(next);
  wire [1:0] next_band = next_row[4:3];
  wire [  5:0] next_k = {2'b00, next_band} * {2'b00, next_band} + {3'd0, next_row[2:0]} - 6'd3 +
      {4'd0, next_band} - 6'd1;  // l^2 + l + m, less one for band 0
  reg write;
  reg [5:0] write_k;
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write   <= 1'b0;
      write_k <= 6'd0;
    end else if (en) begin
      write   <= (next != 4'd15);
      write_k <= next_k;
    end
  end

  always @(posedge clk) begin
    if (en && write) begin
      for (r = 0; r < 3; r = r + 1) begin
        rotated[16*(3*write_k+r)+:16]      <= results[16*r+:16];
        rotated_wide[32*(3*write_k+r)+:32] <= wide_results[32*r+:32];
      end
    end
  end

  // DEGREE MASK
  genvar j;
  generate
    for (j = 3; j < 48; j = j + 1) begin : g_mask
      localparam [1:0] BAND_J = (j < 12) ? 2'd1 : (j < 27) ? 2'd2 : 2'd3;
      wire keep = (degree >= BAND_J) && (HAS_SH23 != 0 || j < 12);
      assign sh_out[16*(j-3)+:16]  = keep ? rotated[16*(j-3)+:16] : 16'd0;
      assign sh_wide[32*(j-3)+:32] = keep ? rotated_wide[32*(j-3)+:32] : 32'd0;
    end
  endgenerate

endmodule
