// Upper triangle of R S S^T R^T, each entry rounded once to FP32.
module bw_ggu_cov (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [368:0] world,  // R, Q39 row major
    input  wire [ 47:0] scale,  // FP16 s_x, s_y, s_z
    output reg  [191:0] cov     // s00 s01 s02 s11 s12 s22
);

  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;

  // SQUARED SCALES
  wire [21:0] square [0:2];  // significand squared
  wire [ 5:0] twice  [0:2];  // exponent shift, doubled
  wire [ 2:0] finite;

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_scale
      /* verilator lint_off UNUSEDSIGNAL */
      wire [15:0] h = scale[16*k+:16];  // the sign drops out of the square
      /* verilator lint_on UNUSEDSIGNAL */
      wire [10:0] significand = {(h[14:10] != 5'd0), h[9:0]};
      wire [ 4:0] shift = (h[14:10] == 5'd0) ? 5'd0 : h[14:10] - 5'd1;

      assign square[k] = significand * significand;
      assign twice[k]  = {shift, 1'b0};
      assign finite[k] = (h[14:10] != 5'h1F);
    end
  endgenerate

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

  // R_ik R_jk s_k^2 in units of 2^-126
  wire signed [165:0] term[0:2];

  generate
    for (k = 0; k < 3; k = k + 1) begin : g_term
      wire signed [ 40:0] left = world[41*(3*row_i+k)+:41];
      wire signed [ 40:0] right = world[41*(3*row_j+k)+:41];
      wire signed [ 81:0] pair = left * right;
      wire signed [104:0] scaled = pair * $signed({1'b0, square[k]});

      assign term[k] = {{61{scaled[104]}}, scaled} <<< twice[k];
    end
  endgenerate

  wire signed [165:0] total = term[0] + term[1] + term[2];
  wire [165:0] magnitude = total[165] ? -total : total;
  wire [31:0] entry;

  bw_ggu_round_fp #(
      .W   (166),
      .MANW(23),
      .EXPW(8)
  ) u_round (
      .sign     (total[165]),
      .magnitude(magnitude),
      .lsb_exp  (-16'sd126),
      .y        (entry)
  );

  always @(posedge clk) begin
    if (en && phase >= 4'd3 && phase < 4'd9) cov[32*slot+:32] <= (&finite) ? entry : FP32_QNAN;
  end

endmodule
