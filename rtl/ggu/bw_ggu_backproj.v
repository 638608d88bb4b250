// Back-projection of the pixel centre and the first extrinsic step, in E48.
module bw_ggu_backproj (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [  8:0] x,
    input  wire [  8:0] y,
    input  wire [ 31:0] depth,
    input  wire [ 31:0] inv_fx,
    input  wire [ 31:0] inv_fy,
    input  wire [ 64:0] neg_cx,  // E48
    input  wire [ 64:0] neg_cy,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [287:0] rot,     // FP32 row major, column 2 used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [194:0] trans,   // 3 x E48
    output reg  [ 64:0] p_x,
    output reg  [ 64:0] p_y,
    output reg  [194:0] partial  // u_i = A_i2 d + t_i
);

  localparam [31:0] FP32_ONE = 32'h3F80_0000;

  // OPERANDS IN E48
  wire [64:0] x_centre;
  wire [64:0] y_centre;
  wire [64:0] depth_e;
  wire [ 7:0] depth_field = depth[30:23];

  bw_ggu_to_e u_x (
      .sign   (1'b0),
      .man    ({14'd0, x, 1'b1}),
      .lsb_exp(-16'sd1),
      .y      (x_centre)
  );

  bw_ggu_to_e u_y (
      .sign   (1'b0),
      .man    ({14'd0, y, 1'b1}),
      .lsb_exp(-16'sd1),
      .y      (y_centre)
  );

  bw_ggu_to_e u_depth (
      .sign   (depth[31]),
      .man    ({(depth_field != 8'd0), depth[22:0]}),
      .lsb_exp($signed({8'd0, (depth_field == 8'd0) ? 8'd1 : depth_field}) - 16'sd150),
      .y      (depth_e)
  );

  // OPERATION SEQUENCE
  reg  [31:0] op_a;
  reg  [64:0] op_b;
  reg  [64:0] op_c;
  reg  [64:0] a_x;
  reg  [64:0] a_y;
  reg  [64:0] t_x;
  reg  [64:0] t_y;
  wire [64:0] result;

  always @(*) begin
    op_a = FP32_ONE;
    op_b = x_centre;
    op_c = neg_cx;
    case (phase)
      4'd1: begin
        op_b = y_centre;
        op_c = neg_cy;
      end
      4'd2: begin
        op_a = inv_fx;
        op_b = a_x;
        op_c = 65'd0;
      end
      4'd3: begin
        op_a = inv_fy;
        op_b = a_y;
        op_c = 65'd0;
      end
      4'd4: begin
        op_a = depth;
        op_b = t_x;
        op_c = 65'd0;
      end
      4'd5: begin
        op_a = depth;
        op_b = t_y;
        op_c = 65'd0;
      end
      4'd6: begin
        op_a = rot[2*32+:32];
        op_b = depth_e;
        op_c = trans[0+:65];
      end
      4'd7: begin
        op_a = rot[5*32+:32];
        op_b = depth_e;
        op_c = trans[65+:65];
      end
      4'd8: begin
        op_a = rot[8*32+:32];
        op_b = depth_e;
        op_c = trans[130+:65];
      end
      default: ;
    endcase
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
      case (phase)
        4'd0: a_x <= result;
        4'd1: a_y <= result;
        4'd2: t_x <= result;
        4'd3: t_y <= result;
        4'd4: p_x <= result;
        4'd5: p_y <= result;
        4'd6: partial[0+:65] <= result;
        4'd7: partial[65+:65] <= result;
        4'd8: partial[130+:65] <= result;
        default: ;
      endcase
    end
  end

endmodule
