// Quadratic forms and squared norm of the raw quaternion, with the degenerate test.
module bw_ggu_quat (
    input  wire [ 63:0] quat,       // FP16 w, x, y, z
    input  wire [ 31:0] thresh,     // FP32
    output wire [773:0] forms,      // 9 x 86-bit signed, row major
    output wire [ 83:0] norm,       // count of 2^-48
    output wire         degenerate
);

  wire signed [41:0] w;
  wire signed [41:0] x;
  wire signed [41:0] y;
  wire signed [41:0] z;
  wire [3:0] finite;

  bw_ggu_f16_fix u_w (
      .h     (quat[15:0]),
      .value (w),
      .finite(finite[0])
  );

  bw_ggu_f16_fix u_x (
      .h     (quat[31:16]),
      .value (x),
      .finite(finite[1])
  );

  bw_ggu_f16_fix u_y (
      .h     (quat[47:32]),
      .value (y),
      .finite(finite[2])
  );

  bw_ggu_f16_fix u_z (
      .h     (quat[63:48]),
      .value (z),
      .finite(finite[3])
  );

  // PRODUCTS
  wire signed [85:0] ww = w * w;
  wire signed [85:0] xx = x * x;
  wire signed [85:0] yy = y * y;
  wire signed [85:0] zz = z * z;
  wire signed [85:0] xy = x * y;
  wire signed [85:0] xz = x * z;
  wire signed [85:0] yz = y * z;
  wire signed [85:0] wx = w * x;
  wire signed [85:0] wy = w * y;
  wire signed [85:0] wz = w * z;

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

  assign degenerate = ~&finite | (!thresh_nan && below);

endmodule
