// Upper triangle of R S S^T R^T, each entry rounded once to FP32.
module bw_ggu_cov (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [431:0] world,  // R, Q44 row major
    input  wire [ 47:0] scale,  // FP16 s_x, s_y, s_z
    output reg  [191:0] cov     // s00 s01 s02 s11 s12 s22
);

  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;

  // SCALES
  wire signed [41:0] s_fix  [0:2];
  wire        [ 2:0] finite;

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_scale
      bw_ggu_f16_fix u_fix (
          .h     (scale[16*k+:16]),
          .value (s_fix[k]),
          .finite(finite[k])
      );
    end
  endgenerate

  // M = R S, one row a cycle
  reg [269:0] m_row[0:2];
  wire [1:0] m_index = phase[1:0];
  wire signed [89:0] m0 = $signed(world[48*(3*m_index+0)+:48]) * s_fix[0];
  wire signed [89:0] m1 = $signed(world[48*(3*m_index+1)+:48]) * s_fix[1];
  wire signed [89:0] m2 = $signed(world[48*(3*m_index+2)+:48]) * s_fix[2];

  always @(posedge clk) begin
    if (en && phase < 4'd3) m_row[m_index] <= {m2, m1, m0};
  end

  // SIGMA ENTRIES
  reg [1:0] row_i;
  reg [1:0] row_j;
  reg [2:0] slot;

  always @(*) begin
    row_i = 2'd0;
    row_j = 2'd0;
    slot  = 3'd0;
    case (phase)
      4'd4: begin
        row_j = 2'd1;
        slot  = 3'd1;
      end
      4'd5: begin
        row_j = 2'd2;
        slot  = 3'd2;
      end
      4'd6: begin
        row_i = 2'd1;
        row_j = 2'd1;
        slot  = 3'd3;
      end
      4'd7: begin
        row_i = 2'd1;
        row_j = 2'd2;
        slot  = 3'd4;
      end
      4'd8: begin
        row_i = 2'd2;
        row_j = 2'd2;
        slot  = 3'd5;
      end
      default: ;
    endcase
  end

  wire [269:0] left = m_row[row_i];
  wire [269:0] right = m_row[row_j];
  wire signed [181:0] total = $signed(
      left[0+:90]
  ) * $signed(
      right[0+:90]
  ) + $signed(
      left[90+:90]
  ) * $signed(
      right[90+:90]
  ) + $signed(
      left[180+:90]
  ) * $signed(
      right[180+:90]
  );
  wire [181:0] magnitude = total[181] ? -total : total;
  wire [31:0] entry;

  bw_ggu_round_fp #(
      .W   (182),
      .MANW(23),
      .EXPW(8)
  ) u_round (
      .sign     (total[181]),
      .magnitude(magnitude),
      .lsb_exp  (-16'sd136),
      .y        (entry)
  );

  always @(posedge clk) begin
    if (en && phase >= 4'd3 && phase < 4'd9) cov[32*slot+:32] <= (&finite) ? entry : FP32_QNAN;
  end

endmodule
