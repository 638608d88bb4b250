// Position chain of a Gaussian pipeline on one extended multiply-add shared by stages 1 and 2.
module bw_ggu_position (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [  8:0] in_x,     // x of the Gaussian that enters at the shift
    input  wire [  8:0] y,        // stage 1
    input  wire [ 31:0] depth,    // stage 1
    input  wire [ 31:0] inv_fx,
    input  wire [ 31:0] inv_fy,
    input  wire [ 64:0] neg_cx,   // E48
    input  wire [ 64:0] neg_cy,
    input  wire [287:0] rot,      // FP32 row major
    input  wire [194:0] trans,    // 3 x E48
    input  wire         nan_out,  // stage 2
    output wire [ 95:0] position  // stage 2, valid in phase 15
);

  `include "bw_ggu.vh"

  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;

  // ISSUE SLOTS
  // Stage 1 runs the back-projection of its Gaussian (x and y chains one
  // phase apart, then u_i = A_i2 d + t_i) and stage 2 the extrinsic steps of
  // the Gaussian before it (v_i = A_i1 p_y + u_i, w_i = A_i0 p_x + v_i). The
  // u_i come back in phases 0 to 2 of the next stage, and p_x and p_y in
  // phases 14 and 15. Phase 15 is free.
  localparam integer SLOT_AX = 0;
  localparam integer SLOT_AY = 1;
  localparam integer SLOT_V0 = 2;
  localparam integer SLOT_V1 = 3;
  localparam integer SLOT_V2 = 4;
  localparam integer SLOT_TX = 5;
  localparam integer SLOT_TY = 6;
  localparam integer SLOT_W0 = 7;
  localparam integer SLOT_W1 = 8;
  localparam integer SLOT_W2 = 9;
  localparam integer SLOT_PX = 10;
  localparam integer SLOT_PY = 11;
  localparam integer SLOT_U0 = 12;
  localparam integer SLOT_U1 = 13;
  localparam integer SLOT_U2 = 14;

  localparam [3:0] ALIGN = 4'd14;

  // Each slot reads the result of a step five phases earlier, in the phase
  // before it issues.
  generate
    if (BW_GGU_EFMA_LAT != 5) begin : g_bad_latency
      bw_ggu_position_schedule_needs_latency_5 u_stop ();
    end
  endgenerate

  // LOAD SELECT
  // The operand registers load in the phase before their slot. The slot is
  // decoded a phase ahead into a one-hot register, so the phase input drives
  // no operand select directly. The phase advances only with en.
  reg [15:0] load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load <= 16'd0;
    end else if (en) begin
      load <= 16'd1 << (phase + 4'd2);
    end
  end

  // OPERANDS IN E48
  wire [7:0] depth_field = depth[30:23];
  wire [64:0] x_centre = {1'b0, -16'sd1, 38'd0, in_x, 1'b1};
  wire [64:0] y_centre = {1'b0, -16'sd1, 38'd0, y, 1'b1};
  wire [64:0] depth_e = {
    depth[31],
    $signed({8'd0, (depth_field == 8'd0) ? 8'd1 : depth_field}) - 16'sd150,
    24'd0,
    (depth_field != 8'd0),
    depth[22:0]
  };

  reg [31:0] op_a;
  reg [64:0] op_b;
  reg [64:0] op_c;
  reg [64:0] p_x;
  reg [64:0] p_y;
  reg [194:0] u;
  reg [194:0] w;
  wire [64:0] result;

  always @(posedge clk) begin
    if (en) begin
      case (1'b1)
        load[SLOT_AX]: begin
          op_a <= FP32_ONE;
          op_b <= x_centre;
          op_c <= neg_cx;
        end
        load[SLOT_AY]: begin
          op_a <= FP32_ONE;
          op_b <= y_centre;
          op_c <= neg_cy;
        end
        load[SLOT_V0]: begin
          op_a <= rot[1*32+:32];
          op_b <= p_y;
          op_c <= u[0+:65];
        end
        load[SLOT_V1]: begin
          op_a <= rot[4*32+:32];
          op_b <= p_y;
          op_c <= u[65+:65];
        end
        load[SLOT_V2]: begin
          op_a <= rot[7*32+:32];
          op_b <= p_y;
          op_c <= u[130+:65];
        end
        load[SLOT_TX]: begin
          op_a <= inv_fx;
          op_b <= result;
          op_c <= 65'd0;
        end
        load[SLOT_TY]: begin
          op_a <= inv_fy;
          op_b <= result;
          op_c <= 65'd0;
        end
        load[SLOT_W0]: begin
          op_a <= rot[0*32+:32];
          op_b <= p_x;
          op_c <= result;
        end
        load[SLOT_W1]: begin
          op_a <= rot[3*32+:32];
          op_b <= p_x;
          op_c <= result;
        end
        load[SLOT_W2]: begin
          op_a <= rot[6*32+:32];
          op_b <= p_x;
          op_c <= result;
        end
        load[SLOT_PX], load[SLOT_PY]: begin
          op_a <= depth;
          op_b <= result;
          op_c <= 65'd0;
        end
        load[SLOT_U0]: begin
          op_a <= rot[2*32+:32];
          op_b <= depth_e;
          op_c <= trans[0+:65];
        end
        load[SLOT_U1]: begin
          op_a <= rot[5*32+:32];
          op_b <= depth_e;
          op_c <= trans[65+:65];
        end
        load[SLOT_U2]: begin
          op_a <= rot[8*32+:32];
          op_b <= depth_e;
          op_c <= trans[130+:65];
        end
        default: ;
      endcase
    end
  end

  bw_ggu_efma u_fma (
      .clk   (clk),
      .en    (en),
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

  // RESULTS
  // A slot's result is taken four phases after it issues, in the load phase
  // of the slot five phases on.
  always @(posedge clk) begin
    if (en) begin
      case (1'b1)
        load[(SLOT_U0+5)%16]: u[0+:65] <= result;
        load[(SLOT_U1+5)%16]: u[65+:65] <= result;
        load[(SLOT_U2+5)%16]: u[130+:65] <= result;
        load[SLOT_W0+5]: w[0+:65] <= result;
        load[SLOT_W1+5]: w[65+:65] <= result;
        load[SLOT_W2+5]: w[130+:65] <= result;
        load[(SLOT_PX+5)%16]: p_x <= result;
        load[(SLOT_PY+5)%16]: p_y <= result;
        default: ;
      endcase
    end
  end

  // ROUND TO FP32
  // The alignment is registered in phase 14, and the increment in phase 15
  // feeds the stage register directly.
  genvar i;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_round
      wire [31:0] value;

      bw_ggu_e48_round u_round (
          .clk  (clk),
          .load (en && phase == ALIGN),
          .w    (w[65*i+:65]),
          .value(value)
      );

      assign position[32*i+:32] = nan_out ? FP32_QNAN : value;
    end
  endgenerate

endmodule
