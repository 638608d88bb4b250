// Upper triangle of R S S^T R^T, one entry a cycle over ten cycles each, rounded once to FP32.
module bw_ggu_cov #(
    parameter SHARED = 1  // R_ik R_jk taken from pairs, else formed here
) (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [368:0] world,  // R, Q39 row major
    input  wire [ 47:0] scale,  // FP16 s_x, s_y, s_z
    input  wire [245:0] pairs,  // R_ik R_jk of the entry of phase - 3, by k
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [191:0] cov     // s00 s01 s02 s11 s12 s22, s22 passes through in phase 15
);

  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam [3:0] ENTRIES = 4'd6;
  localparam [3:0] LATENCY = 4'd10;  // operands, two products, shift, sum, sign, leading zeros, alignment

  // SQUARED SCALES
  // The scales hold for the whole stage, so these registers settle in phase 0,
  // well before the first product needs them.
  localparam COPIES = 4;  // one per 21 columns of the pair
  localparam SHIFT_COPIES = 12;  // one per 14 columns of the shifter

  // Each copy of a squared significand drives a quarter of its product, and
  // each copy of a shift a twelfth of its shifter, so that no one register
  // fans out to a whole row.
  (* keep *) reg [22*COPIES-1:0] square[0:2];  // significand squared
  (* keep *) reg [6*SHIFT_COPIES-1:0] twice[0:2];  // exponent shift, doubled
  reg [2:0] finite;

  genvar k;
  genvar c;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_scale
      /* verilator lint_off UNUSEDSIGNAL */
      wire [15:0] h = scale[16*k+:16];  // the sign drops out of the square
      /* verilator lint_on UNUSEDSIGNAL */
      wire [10:0] significand = {(h[14:10] != 5'd0), h[9:0]};
      wire [ 4:0] shift = (h[14:10] == 5'd0) ? 5'd0 : h[14:10] - 5'd1;
      wire [21:0] squared = significand * significand;

      always @(posedge clk) begin
        if (en) begin
          square[k] <= {COPIES{squared}};
          twice[k]  <= {SHIFT_COPIES{shift, 1'b0}};
          finite[k] <= (h[14:10] != 5'h1F);
        end
      end
    end
  endgenerate

  // ROWS OF THIS PHASE
  /* verilator lint_off UNUSEDSIGNAL */
  reg [1:0] row_i;
  reg [1:0] row_j;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (phase)
      4'd1: {row_i, row_j} = {2'd0, 2'd1};
      4'd2: {row_i, row_j} = {2'd0, 2'd2};
      4'd3: {row_i, row_j} = {2'd1, 2'd1};
      4'd4: {row_i, row_j} = {2'd1, 2'd2};
      4'd5: {row_i, row_j} = {2'd2, 2'd2};
      default: {row_i, row_j} = {2'd0, 2'd0};
    endcase
  end

  // R_ik R_jk s_k^2 in units of 2^-126
  wire [165:0] shifted[0:2];

  generate
    for (k = 0; k < 3; k = k + 1) begin : g_term
      wire [ 81:0] pair;
      wire [104:0] scaled;

      if (SHARED != 0) begin : g_shared
        assign pair = pairs[82*k+:82];
      end else begin : g_own
        reg [40:0] left;
        reg [40:0] right;

        always @(posedge clk) begin
          if (en) begin
            left  <= world[41*(3*row_i+k)+:41];
            right <= world[41*(3*row_j+k)+:41];
          end
        end

        bw_ggu_mul #(
            .AW(41),
            .BW(41),
            .AP(21),
            .BP(14)
        ) u_pair (
            .clk(clk),
            .en (en),
            .a  (left),
            .b  (right),
            .y  (pair)
        );
      end

      wire [23*COPIES-1:0] square_signed;

      for (c = 0; c < COPIES; c = c + 1) begin : g_copy
        assign square_signed[23*c+:23] = {1'b0, square[k][22*c+:22]};
      end

      bw_ggu_mul #(
          .AW     (82),
          .BW     (23),
          .AP     (21),
          .BP     (12),
          .BCOPIES(COPIES)
      ) u_scaled (
          .clk(clk),
          .en (en),
          .a  (pair),
          .b  (square_signed),
          .y  (scaled)
      );

      // Each copy of the shift drives its own slice of the shifter.
      for (c = 0; c < SHIFT_COPIES; c = c + 1) begin : g_slice
        localparam LOW = (166 * c) / SHIFT_COPIES;
        localparam HIGH = (166 * (c + 1)) / SHIFT_COPIES;
        /* verilator lint_off UNUSEDSIGNAL */
        wire [165:0] slice = {{61{scaled[104]}}, scaled} << twice[k][6*c+:6];
        /* verilator lint_on UNUSEDSIGNAL */
        assign shifted[k][HIGH-1:LOW] = slice[HIGH-1:LOW];
      end
    end
  endgenerate

  // SUM AND SIGN
  // The shifted terms are reduced to carry-save form and registered, so that
  // the shift and the carry-propagate add are stages of their own.
  reg [165:0] partial_sum;
  reg [165:0] partial_carry;
  reg [165:0] total;
  reg         negative;
  reg [165:0] magnitude;

  always @(posedge clk) begin
    if (en) begin
      partial_sum <= shifted[0] ^ shifted[1] ^ shifted[2];
      partial_carry <= {
        (shifted[0][164:0] & shifted[1][164:0]) | (shifted[0][164:0] & shifted[2][164:0]) |
            (shifted[1][164:0] & shifted[2][164:0]),
        1'b0
      };
      total <= partial_sum + partial_carry;
      negative <= total[165];
      magnitude <= total[165] ? -total : total;
    end
  end

  // ROUNDING
  wire        [  7:0] zeros;
  reg         [  7:0] lead_zeros;
  reg         [165:0] aligned_magnitude;
  reg                 aligned_negative;
  wire        [ 23:0] kept;
  wire                guard;
  wire                sticky;
  wire signed [ 17:0] target_exp;
  reg         [ 23:0] round_kept;
  reg                 round_guard;
  reg                 round_sticky;
  reg signed  [ 17:0] round_exp;
  reg                 round_negative;
  reg                 round_zero;

  bw_lzc #(
      .W(166)
  ) u_lzc (
      .in   (magnitude),
      .count(zeros)
  );

  bw_ggu_align #(
      .W   (166),
      .MANW(23),
      .EXPW(8)
  ) u_align (
      .magnitude (aligned_magnitude),
      .lsb_exp   (-16'sd126),
      .zeros     (lead_zeros),
      .kept      (kept),
      .guard     (guard),
      .sticky    (sticky),
      .target_exp(target_exp)
  );

  always @(posedge clk) begin
    if (en) begin
      lead_zeros        <= zeros;
      aligned_magnitude <= magnitude;
      aligned_negative  <= negative;
      round_kept        <= kept;
      round_guard       <= guard;
      round_sticky      <= sticky;
      round_exp         <= target_exp;
      round_negative    <= aligned_negative;
      round_zero        <= ~|aligned_magnitude;
    end
  end

  wire [31:0] entry;

  bw_ggu_pack #(
      .MANW(23),
      .EXPW(8)
  ) u_pack (
      .sign      (round_negative),
      .zero      (round_zero),
      .kept      (round_kept),
      .guard     (round_guard),
      .sticky    (round_sticky),
      .target_exp(round_exp),
      .y         (entry)
  );

  // The last entry is written at the stage shift, so it is also passed
  // straight to the output in that phase.
  wire [  3:0] done = phase - LATENCY;
  wire [ 31:0] value = (&finite) ? entry : FP32_QNAN;
  reg  [191:0] held;

  always @(posedge clk) begin
    if (en && phase >= LATENCY && done < ENTRIES) begin
      held[32*done+:32] <= value;
    end
  end

  assign cov = {(phase == 4'd15) ? value : held[191:160], held[159:0]};

endmodule
