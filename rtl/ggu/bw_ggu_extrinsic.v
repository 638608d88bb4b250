// Remaining extrinsic steps in E48 and the single rounding to FP32.
module bw_ggu_extrinsic (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [ 64:0] p_x,
    input  wire [ 64:0] p_y,
    input  wire [194:0] partial,
    input  wire [287:0] rot,
    input  wire         nan_out,  // a camera value or the depth is not finite
    output wire [ 95:0] position
);

  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;

  // OPERATION SEQUENCE
  reg  [ 31:0] op_a;
  reg  [ 64:0] op_b;
  reg  [ 64:0] op_c;
  reg  [194:0] v;
  reg  [194:0] w;
  wire [ 64:0] result;
  wire [  1:0] row = (phase >= 4'd3) ? phase[1:0] - 2'd3 : phase[1:0];

  always @(*) begin
    op_a = 32'd0;
    op_b = 65'd0;
    op_c = 65'd0;
    if (phase < 4'd3) begin
      op_a = rot[(3*row+1)*32+:32];
      op_b = p_y;
      op_c = partial[65*row+:65];
    end else begin
      op_a = rot[(3*row)*32+:32];
      op_b = p_x;
      op_c = v[65*row+:65];
    end
  end

  bw_ggu_efma u_fma (
      .a     (op_a),
      .b_sign(op_b[64]),
      .b_exp (op_b[63:48]),
      .b_man (op_b[47:0]),
      .c_sign(op_c[64]),
      .c_exp (op_c[63:48]),
      .c_man (op_c[47:0]),
      .y_sign(result[64]),
      .y_exp (result[63:48]),
      .y_man (result[47:0])
  );

  always @(posedge clk) begin
    if (en) begin
      if (phase < 4'd3) v[65*row+:65] <= result;
      else if (phase < 4'd6) w[65*row+:65] <= result;
    end
  end

  // ROUND TO FP32
  genvar i;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_round
      wire [31:0] rounded;

      bw_ggu_round_fp #(
          .W   (48),
          .MANW(23),
          .EXPW(8)
      ) u_round (
          .sign     (w[65*i+64]),
          .magnitude(w[65*i+:48]),
          .lsb_exp  (w[65*i+48+:16]),
          .y        (rounded)
      );

      assign position[32*i+:32] = nan_out ? FP32_QNAN : rounded;
    end
  endgenerate

endmodule
