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
    output wire [ 64:0] p_y,     // passes the result through in the last phase
    output reg  [194:0] partial  // u_i = A_i2 d + t_i
);

  `include "bw_ggu.vh"

  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam [3:0] LAT = BW_GGU_EFMA_LAT;

  // ISSUE PHASES
  // The x and y chains are three dependent steps each, interleaved one phase
  // apart, and the three u_i steps fill the gap after the first pair.
  localparam [3:0] ISSUE_AX = 4'd0;
  localparam [3:0] ISSUE_AY = 4'd1;
  localparam [3:0] ISSUE_U0 = 4'd2;
  localparam [3:0] ISSUE_U1 = 4'd3;
  localparam [3:0] ISSUE_U2 = 4'd4;
  localparam [3:0] ISSUE_TX = LAT;
  localparam [3:0] ISSUE_TY = LAT + 4'd1;
  localparam [3:0] ISSUE_PX = 2 * LAT;
  localparam [3:0] ISSUE_PY = 2 * LAT + 4'd1;

  // A shorter chain would collide with the u_i steps, and a longer one would
  // finish after the stage shifts.
  generate
    if (BW_GGU_EFMA_LAT != 5) begin : g_bad_latency
      bw_ggu_backproj_schedule_needs_latency_5 u_stop ();
    end
  endgenerate

  // OPERANDS IN E48
  // The multiplicand of the multiply-add need not be normalized, so the pixel
  // centre and the depth enter with their significands as they are, and no
  // leading-zero count sits in front of the multiplier.
  wire [7:0] depth_field = depth[30:23];
  wire [64:0] x_centre = {1'b0, -16'sd1, 38'd0, x, 1'b1};
  wire [64:0] y_centre = {1'b0, -16'sd1, 38'd0, y, 1'b1};
  wire [64:0] depth_e = {
    depth[31],
    $signed({8'd0, (depth_field == 8'd0) ? 8'd1 : depth_field}) - 16'sd150,
    24'd0,
    (depth_field != 8'd0),
    depth[22:0]
  };

  // OPERATION SEQUENCE
  // The operands of every step after the first two are loaded in the phase
  // before it issues, a dependent one straight from the result, so only a
  // register or the pixel centre stands in front of the multiplier.
  reg [31:0] next_a;
  reg [64:0] next_b;
  reg [64:0] next_c;
  reg [64:0] p_y_held;
  wire [64:0] result;

  // The selects of the first pair are decoded from the phase of the next
  // enabled cycle, one copy for each operand, so that the phase drives no
  // operand multiplexer. The phase moves only with en, by one, and wraps to 0
  // after BW_GGU_BACKPROJ_LAST.
  wire [3:0] coming = !en ? phase : (phase == BW_GGU_BACKPROJ_LAST) ? 4'd0 : phase + 4'd1;
  (* keep *) reg [2:0] first_pair;
  (* keep *) reg [1:0] second_row;

  always @(posedge clk) begin
    first_pair <= {3{(coming == ISSUE_AX) || (coming == ISSUE_AY)}};
    second_row <= {2{coming == ISSUE_AY}};
  end

  wire [31:0] op_a = first_pair[0] ? FP32_ONE : next_a;
  wire [64:0] op_b = first_pair[1] ? (second_row[0] ? y_centre : x_centre) : next_b;
  wire [64:0] op_c = first_pair[2] ? (second_row[1] ? neg_cy : neg_cx) : next_c;

  always @(posedge clk) begin
    if (en) begin
      case (phase)
        ISSUE_U0 - 4'd1: begin
          next_a <= rot[2*32+:32];
          next_b <= depth_e;
          next_c <= trans[0+:65];
        end
        ISSUE_U1 - 4'd1: begin
          next_a <= rot[5*32+:32];
          next_b <= depth_e;
          next_c <= trans[65+:65];
        end
        ISSUE_U2 - 4'd1: begin
          next_a <= rot[8*32+:32];
          next_b <= depth_e;
          next_c <= trans[130+:65];
        end
        ISSUE_TX - 4'd1: begin
          next_a <= inv_fx;
          next_b <= result;
          next_c <= 65'd0;
        end
        ISSUE_TY - 4'd1: begin
          next_a <= inv_fy;
          next_b <= result;
          next_c <= 65'd0;
        end
        ISSUE_PX - 4'd1, ISSUE_PY - 4'd1: begin
          next_a <= depth;
          next_b <= result;
          next_c <= 65'd0;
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
  always @(posedge clk) begin
    if (en) begin
      case (phase)
        ISSUE_U0 + LAT - 4'd1: partial[0+:65] <= result;
        ISSUE_U1 + LAT - 4'd1: partial[65+:65] <= result;
        ISSUE_U2 + LAT - 4'd1: partial[130+:65] <= result;
        ISSUE_PX + LAT - 4'd1: p_x <= result;
        ISSUE_PY + LAT - 4'd1: p_y_held <= result;
        default: ;
      endcase
    end
  end

  // p_y is written in phase 15, the phase in which the pipeline stage takes it
  assign p_y = (phase == ISSUE_PY + LAT - 4'd1) ? result : p_y_held;

endmodule
