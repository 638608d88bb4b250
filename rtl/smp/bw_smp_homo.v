// Plane homography, tap position and bilinear weights, one tap per cycle.
module bw_smp_homo #(
    parameter TAG_W = 24
) (
    input              clk,
    input              rst_n,
    input  [   1151:0] homo_m,
    input  [    383:0] homo_b,
    input  [     31:0] invd_base,
    input  [     31:0] invd_step,
    input              in_valid,
    input  [     15:0] in_x,
    input  [     15:0] in_y,
    input  [      7:0] in_k,
    input  [      1:0] in_view,
    input  [TAG_W-1:0] in_tag,
    output             out_valid,
    output [TAG_W-1:0] out_tag,
    output [     16:0] out_x0,
    output [     16:0] out_y0,
    output             out_zero,
    output [     63:0] out_weights
);
  `include "bw_fp.vh"

  localparam L_MUL = BW_FP32_MUL_LAT;
  localparam L_ADD = BW_FP32_ADD_LAT;
  localparam L_FMA = BW_FP32_FMA_LAT;
  localparam L_RECIP = BW_FP32_RECIP_LAT;
  localparam L_CONV = BW_INT32_TO_FP32_LAT;

  // STAGE TIMES
  localparam T_S = L_CONV;  // tap coordinates in FP32
  localparam T_P = T_S + L_MUL;  // first product of a row
  localparam T_E = T_P + L_FMA + L_ADD;
  localparam T_Q0 = (T_E > T_S + L_FMA) ? T_E : T_S + L_FMA;
  localparam T_R = T_Q0 + L_FMA + L_RECIP;
  localparam T_U = T_R + L_MUL;
  localparam T_F = T_U + 1 + L_CONV;  // floor, then its conversion back to FP32
  localparam T_G = T_F + 2 * L_ADD;
  localparam T_OUT = T_G + L_MUL + 1;

  localparam [31:0] FP_ONE = 32'h3F80_0000;

  // INPUT OPERANDS
  // The view is delayed with the coordinate conversions. The matrices are job
  // fields and hold still while a job runs.
  wire [ 1:0] view;
  wire        start_valid;
  wire [31:0] x_fp;
  wire [31:0] y_fp;
  wire [31:0] k_fp;

  bw_smp_delay #(
      .W(3),
      .N(L_CONV)
  ) u_view_delay (
      .clk(clk),
      .in ({in_valid, in_view}),
      .out({start_valid, view})
  );

  wire [287:0] matrix = homo_m[288*view+:288];
  wire [ 95:0] offset = homo_b[96*view+:96];

  bw_int32_to_fp32 u_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (in_valid),
      .a        ({16'd0, in_x}),
      .out_valid(),
      .y        (x_fp)
  );

  bw_int32_to_fp32 u_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (in_valid),
      .a        ({16'd0, in_y}),
      .out_valid(),
      .y        (y_fp)
  );

  bw_int32_to_fp32 u_k (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (in_valid),
      .a        ({24'd0, in_k}),
      .out_valid(),
      .y        (k_fp)
  );

  // INVERSE DEPTH
  wire [31:0] inv_raw;
  wire [31:0] inv_aligned;
  bw_fp32_fma u_inv (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (start_valid),
      .a        (k_fp),
      .b        (invd_step),
      .c        (invd_base),
      .out_valid(),
      .y        (inv_raw)
  );

  bw_smp_delay #(
      .W(32),
      .N(T_Q0 - T_S - L_FMA)
  ) u_inv_delay (
      .clk(clk),
      .in (inv_raw),
      .out(inv_aligned)
  );

  // PROJECTED ROWS
  // Y and the second column wait for the first product, which the second product is fused into.
  wire [31:0] y_aligned;

  bw_smp_delay #(
      .W(32),
      .N(L_MUL)
  ) u_y_delay (
      .clk(clk),
      .in (y_fp),
      .out(y_aligned)
  );

  wire [95:0] q_value;
  genvar row;
  generate
    for (row = 0; row < 3; row = row + 1) begin : g_row
      wire [31:0] prod_x;
      wire [31:0] m1_aligned;
      wire [31:0] sum_xy;
      wire [31:0] m2_aligned;
      wire [31:0] e_raw;
      wire [31:0] e_aligned;
      wire [31:0] b_aligned;

      bw_fp32_mul u_mul_x (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (start_valid),
          .a        (matrix[96*row+:32]),
          .b        (x_fp),
          .out_valid(),
          .y        (prod_x)
      );

      bw_smp_delay #(
          .W(32),
          .N(L_MUL)
      ) u_m1_delay (
          .clk(clk),
          .in (matrix[96*row+32+:32]),
          .out(m1_aligned)
      );

      bw_fp32_fma u_fma_y (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (m1_aligned),
          .b        (y_aligned),
          .c        (prod_x),
          .out_valid(),
          .y        (sum_xy)
      );

      bw_smp_delay #(
          .W(32),
          .N(L_MUL + L_FMA)
      ) u_m2_delay (
          .clk(clk),
          .in (matrix[96*row+64+:32]),
          .out(m2_aligned)
      );

      bw_fp32_add u_add_m2 (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (sum_xy),
          .b        (m2_aligned),
          .out_valid(),
          .y        (e_raw)
      );

      bw_smp_delay #(
          .W(32),
          .N(T_Q0 - T_E)
      ) u_e_delay (
          .clk(clk),
          .in (e_raw),
          .out(e_aligned)
      );

      bw_smp_delay #(
          .W(32),
          .N(T_Q0 - T_S)
      ) u_b_delay (
          .clk(clk),
          .in (offset[32*row+:32]),
          .out(b_aligned)
      );

      bw_fp32_fma u_q (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (inv_aligned),
          .b        (b_aligned),
          .c        (e_aligned),
          .out_valid(),
          .y        (q_value[32*row+:32])
      );
    end
  endgenerate

  // PERSPECTIVE DIVIDE
  wire [31:0] depth_recip;
  wire [63:0] q_aligned;
  wire [31:0] q2 = q_value[95:64];
  wire q2_positive = ~q2[31] & (q2[30:0] != 31'd0) & ~((q2[30:23] == 8'hFF) & (q2[22:0] != 23'd0));
  wire front_aligned;

  bw_fp32_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (q2),
      .out_valid(),
      .y        (depth_recip)
  );

  bw_smp_delay #(
      .W(65),
      .N(L_RECIP)
  ) u_q_delay (
      .clk(clk),
      .in ({q2_positive, q_value[63:0]}),
      .out({front_aligned, q_aligned})
  );

  wire [31:0] pos_u;
  wire [31:0] pos_w;
  wire front_u;

  bw_fp32_mul u_mul_u (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (q_aligned[31:0]),
      .b        (depth_recip),
      .out_valid(),
      .y        (pos_u)
  );

  bw_fp32_mul u_mul_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (q_aligned[63:32]),
      .b        (depth_recip),
      .out_valid(),
      .y        (pos_w)
  );

  bw_smp_delay #(
      .W(1),
      .N(L_MUL)
  ) u_front_delay (
      .clk(clk),
      .in (front_aligned),
      .out(front_u)
  );

  // TAP AND FRACTIONS
  wire [16:0] floor_u;
  wire [16:0] floor_w;
  wire far_u;
  wire far_w;
  wire nan_u = (pos_u[30:23] == 8'hFF) & (pos_u[22:0] != 23'd0);
  wire nan_w = (pos_w[30:23] == 8'hFF) & (pos_w[22:0] != 23'd0);

  bw_smp_floor u_floor_u (
      .value (pos_u),
      .result(floor_u),
      .far   (far_u)
  );

  bw_smp_floor u_floor_w (
      .value (pos_w),
      .result(floor_w),
      .far   (far_w)
  );

  wire [31:0] floor_u_fp;
  wire [31:0] floor_w_fp;

  reg [31:0] pos_u_q;
  reg [31:0] pos_w_q;
  reg [16:0] floor_u_q;
  reg [16:0] floor_w_q;
  reg zero_q;

  always @(posedge clk) begin
    pos_u_q <= pos_u;
    pos_w_q <= pos_w;
    floor_u_q <= floor_u;
    floor_w_q <= floor_w;
    zero_q <= ~front_u | nan_u | nan_w | far_u | far_w;
  end

  bw_int32_to_fp32 u_floor_u_fp (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        ({{15{floor_u_q[16]}}, floor_u_q}),
      .out_valid(),
      .y        (floor_u_fp)
  );

  bw_int32_to_fp32 u_floor_w_fp (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        ({{15{floor_w_q[16]}}, floor_w_q}),
      .out_valid(),
      .y        (floor_w_fp)
  );

  wire [31:0] tap_u;
  wire [31:0] tap_w;
  wire [16:0] tap_x0;
  wire [16:0] tap_y0;
  wire tap_zero;
  wire [31:0] neg_floor_u = {~floor_u_fp[31], floor_u_fp[30:0]};
  wire [31:0] neg_floor_w = {~floor_w_fp[31], floor_w_fp[30:0]};

  bw_smp_delay #(
      .W(32 + 32 + 17 + 17 + 1),
      .N(L_CONV)
  ) u_floor_delay (
      .clk(clk),
      .in ({pos_u_q, pos_w_q, floor_u_q, floor_w_q, zero_q}),
      .out({tap_u, tap_w, tap_x0, tap_y0, tap_zero})
  );

  wire [31:0] frac_u;
  wire [31:0] frac_w;

  bw_fp32_add u_frac_u (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (tap_u),
      .b        (neg_floor_u),
      .out_valid(),
      .y        (frac_u)
  );

  bw_fp32_add u_frac_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (tap_w),
      .b        (neg_floor_w),
      .out_valid(),
      .y        (frac_w)
  );

  wire [31:0] comp_u;
  wire [31:0] comp_w;

  bw_fp32_add u_comp_u (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (FP_ONE),
      .b        ({~frac_u[31], frac_u[30:0]}),
      .out_valid(),
      .y        (comp_u)
  );

  bw_fp32_add u_comp_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (FP_ONE),
      .b        ({~frac_w[31], frac_w[30:0]}),
      .out_valid(),
      .y        (comp_w)
  );

  wire [31:0] frac_u_aligned;
  wire [31:0] frac_w_aligned;

  bw_smp_delay #(
      .W(64),
      .N(L_ADD)
  ) u_frac_delay (
      .clk(clk),
      .in ({frac_w, frac_u}),
      .out({frac_w_aligned, frac_u_aligned})
  );

  // WEIGHTS
  // A tap with no neighbour on the map leaves with +0 weights. Its weights can be infinite or NaN
  // for a far or non-finite position, and times a zero neighbour they would give NaN.
  wire weight_zero;

  bw_smp_delay #(
      .W(1),
      .N(T_OUT - T_F - 1)
  ) u_zero_delay (
      .clk(clk),
      .in (tap_zero),
      .out(weight_zero)
  );

  wire [127:0] weight_fp32;
  wire [31:0] weight_a[0:3];
  wire [31:0] weight_b[0:3];
  assign weight_a[0] = comp_u;
  assign weight_b[0] = comp_w;
  assign weight_a[1] = frac_u_aligned;
  assign weight_b[1] = comp_w;
  assign weight_a[2] = comp_u;
  assign weight_b[2] = frac_w_aligned;
  assign weight_a[3] = frac_u_aligned;
  assign weight_b[3] = frac_w_aligned;

  reg [63:0] weight_half;
  genvar corner;
  generate
    for (corner = 0; corner < 4; corner = corner + 1) begin : g_weight
      wire [15:0] half;
      bw_fp32_mul u_mul (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (1'b1),
          .a        (weight_a[corner]),
          .b        (weight_b[corner]),
          .out_valid(),
          .y        (weight_fp32[32*corner+:32])
      );
      bw_fp32_to_fp16 u_half (
          .a(weight_fp32[32*corner+:32]),
          .y(half)
      );
      always @(posedge clk) weight_half[16*corner+:16] <= weight_zero ? 16'd0 : half;
    end
  endgenerate

  // TAP ALIGNMENT
  wire [33:0] tap_aligned;
  reg zero_out;

  bw_smp_delay #(
      .W(34),
      .N(T_OUT - T_F)
  ) u_tap_delay (
      .clk(clk),
      .in ({tap_y0, tap_x0}),
      .out(tap_aligned)
  );

  always @(posedge clk) zero_out <= weight_zero;

  // TAG AND VALID
  reg [T_OUT-1:0] valid_pipe;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {T_OUT{1'b0}};
    else valid_pipe <= {valid_pipe[T_OUT-2:0], in_valid};
  end

  bw_smp_delay #(
      .W(TAG_W),
      .N(T_OUT)
  ) u_tag_delay (
      .clk(clk),
      .in (in_tag),
      .out(out_tag)
  );

  assign out_valid = valid_pipe[T_OUT-1];
  assign out_x0 = tap_aligned[16:0];
  assign out_y0 = tap_aligned[33:17];
  assign out_zero = zero_out;
  assign out_weights = weight_half;

endmodule
