// Quadratic forms and squared norm of the raw quaternion, with the degenerate test.
module bw_ggu_quat (
    input  wire [ 63:0] quat,       // FP16 w, x, y, z
    input  wire [ 31:0] thresh,     // FP32
    output wire [773:0] forms,      // 9 x 86-bit signed, row major
    output wire [ 83:0] norm,       // count of 2^-48
    output wire         degenerate
);

  wire [15:0] w = quat[15:0];
  wire [15:0] x = quat[31:16];
  wire [15:0] y = quat[47:32];
  wire [15:0] z = quat[63:48];
  wire [3:0] finite = {
    (z[14:10] != 5'h1F), (y[14:10] != 5'h1F), (x[14:10] != 5'h1F), (w[14:10] != 5'h1F)
  };

  // Exact product of two FP16 values in units of 2^-48, from the 11-bit significands.
  function signed [85:0] product;
    input [15:0] a;
    input [15:0] b;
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
      product = (a[15] ^ b[15]) ? -magnitude : magnitude;
    end
  endfunction

  // PRODUCTS
  wire signed [85:0] ww = product(w, w);
  wire signed [85:0] xx = product(x, x);
  wire signed [85:0] yy = product(y, y);
  wire signed [85:0] zz = product(z, z);
  wire signed [85:0] xy = product(x, y);
  wire signed [85:0] xz = product(x, z);
  wire signed [85:0] yz = product(y, z);
  wire signed [85:0] wx = product(w, x);
  wire signed [85:0] wy = product(w, y);
  wire signed [85:0] wz = product(w, z);

  assign forms[0*86+:86] = ww + xx - yy - zz;
  assign forms[1*86+:86] = (xy - wz) <<< 1;
  assign forms[2*86+:86] = (xz + wy) <<< 1;
  assign forms[3*86+:86] = (xy + wz) <<< 1;
  assign forms[4*86+:86] = ww - xx + yy - zz;
  assign forms[5*86+:86] = (yz - wx) <<< 1;
  assign forms[6*86+:86] = (xz - wy) <<< 1;
  assign forms[7*86+:86] = (yz + wx) <<< 1;
  assign forms[8*86+:86] = ww - xx - yy + zz;

  assign norm = ww[83:0] + xx[83:0] + yy[83:0] + zz[83:0];

  // DEGENERATE TEST
  wire [31:0] norm_f32;

  bw_ggu_round_fp #(
      .W   (84),
      .MANW(23),
      .EXPW(8)
  ) u_round (
      .sign     (1'b0),
      .magnitude(norm),
      .lsb_exp  (-16'sd48),
      .y        (norm_f32)
  );

  // The norm is never negative or NaN, so its order against the threshold is an
  // unsigned compare unless the threshold is NaN or negative.
  wire thresh_nan = (thresh[30:23] == 8'hFF) && (thresh[22:0] != 23'd0);
  wire below = thresh[31] ? ((norm_f32 == 32'd0) && (thresh[30:0] == 31'd0)) : (norm_f32[30:0] <= thresh[30:0]);

  assign degenerate = ~&finite | (norm == 84'd0) | (!thresh_nan && below);

endmodule
