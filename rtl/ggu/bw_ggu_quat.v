// Component products and squared norm of the raw quaternion, with the degenerate test.
module bw_ggu_quat (
    input wire clk,
    input wire en,
    input wire [63:0] quat,  // FP16 w, x, y, z, held for the stage
    input wire [31:0] thresh,  // FP32
    output wire [859:0] products,   // ww xx yy zz xy xz yz wx wy wz, magnitudes, from the second cycle
    output wire [5:0] signs,  // of xy xz yz wx wy wz
    output reg [83:0] squared,  // count of 2^-48, from the third cycle
    output wire degenerate  // from the sixth cycle
);

  wire [15:0] w = quat[15:0];
  wire [15:0] x = quat[31:16];
  wire [15:0] y = quat[47:32];
  wire [15:0] z = quat[63:48];
  wire [3:0] finite = {
    (z[14:10] != 5'h1F), (y[14:10] != 5'h1F), (x[14:10] != 5'h1F), (w[14:10] != 5'h1F)
  };

  // Exact magnitude of the product of two FP16 values in units of 2^-48, from the 11-bit significands.
  function [85:0] product;
    input [14:0] a;
    input [14:0] b;
    reg [10:0] sig_a;
    reg [10:0] sig_b;
    reg [21:0] sig_product;
    reg [ 5:0] shift;
    reg [85:0] magnitude;
    begin
      sig_a = {(a[14:10] != 5'd0), a[9:0]};
      sig_b = {(b[14:10] != 5'd0), b[9:0]};
      shift = ((a[14:10] == 5'd0) ? 6'd0 : {1'b0, a[14:10]} - 6'd1) + ((b[14:10] == 5'd0) ? 6'd0 : {1'b0, b[14:10]} - 6'd1);
      sig_product = sig_a * sig_b;
      magnitude = {64'd0, sig_product} << shift;
      product = magnitude;
    end
  endfunction

  // PRODUCTS
  // Magnitudes and signs are kept apart, so that no product is negated here.
  reg [85:0] ww;
  reg [85:0] xx;
  reg [85:0] yy;
  reg [85:0] zz;
  reg [85:0] xy;
  reg [85:0] xz;
  reg [85:0] yz;
  reg [85:0] wx;
  reg [85:0] wy;
  reg [85:0] wz;
  reg [ 5:0] negative;  // xy xz yz wx wy wz

  always @(posedge clk) begin
    if (en) begin
      ww <= product(w[14:0], w[14:0]);
      xx <= product(x[14:0], x[14:0]);
      yy <= product(y[14:0], y[14:0]);
      zz <= product(z[14:0], z[14:0]);
      xy <= product(x[14:0], y[14:0]);
      xz <= product(x[14:0], z[14:0]);
      yz <= product(y[14:0], z[14:0]);
      wx <= product(w[14:0], x[14:0]);
      wy <= product(w[14:0], y[14:0]);
      wz <= product(w[14:0], z[14:0]);
      negative <= {
        w[15] ^ z[15], w[15] ^ y[15], w[15] ^ x[15], y[15] ^ z[15], x[15] ^ z[15], x[15] ^ y[15]
      };
    end
  end

  assign products = {wz, wy, wx, yz, xz, xy, zz, yy, xx, ww};
  assign signs = negative;

  wire [83:0] norm;
  assign norm = ww[83:0] + xx[83:0] + yy[83:0] + zz[83:0];

  always @(posedge clk) begin
    if (en) squared <= norm;
  end

  // DEGENERATE TEST
  // The norm holds for the rest of the stage, so its rounding is spread over registers that settle in turn.
  wire        [ 6:0] zeros;
  reg         [ 6:0] lead_zeros;
  wire        [23:0] kept;
  wire               guard;
  wire               sticky;
  wire signed [17:0] target_exp;
  reg         [23:0] round_kept;
  reg                round_guard;
  reg                round_sticky;
  reg signed  [17:0] round_exp;
  reg                round_zero;
  wire        [31:0] rounded;
  reg         [31:0] norm_f32;

  bw_lzc #(
      .W(84)
  ) u_lzc (
      .in   (squared),
      .count(zeros)
  );

  bw_ggu_align #(
      .W   (84),
      .MANW(23),
      .EXPW(8)
  ) u_align (
      .magnitude (squared),
      .lsb_exp   (-16'sd48),
      .zeros     (lead_zeros),
      .kept      (kept),
      .guard     (guard),
      .sticky    (sticky),
      .target_exp(target_exp)
  );

  bw_ggu_pack #(
      .MANW(23),
      .EXPW(8)
  ) u_pack (
      .sign      (1'b0),
      .zero      (round_zero),
      .kept      (round_kept),
      .guard     (round_guard),
      .sticky    (round_sticky),
      .target_exp(round_exp),
      .y         (rounded)
  );

  always @(posedge clk) begin
    if (en) begin
      lead_zeros   <= zeros;
      round_kept   <= kept;
      round_guard  <= guard;
      round_sticky <= sticky;
      round_exp    <= target_exp;
      round_zero   <= ~|squared;
      norm_f32     <= rounded;
    end
  end

  // The norm is never negative or NaN, so its order against the threshold is an
  // unsigned compare unless the threshold is NaN or negative.
  wire thresh_nan = (thresh[30:23] == 8'hFF) && (thresh[22:0] != 23'd0);
  wire below = thresh[31] ? ((norm_f32 == 32'd0) && (thresh[30:0] == 31'd0)) : (norm_f32[30:0] <= thresh[30:0]);

  assign degenerate = ~&finite | (norm_f32 == 32'd0) | (!thresh_nan && below);

endmodule
