// Remaining extrinsic steps in E48 and the single rounding to FP32.
module bw_ggu_extrinsic (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [ 64:0] p_x,
    input  wire [ 64:0] p_y,
    input  wire [194:0] partial,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [287:0] rot,      // FP32 row major, columns 0 and 1 used here
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         nan_out,  // a camera value or the depth is not finite
    output wire [ 95:0] position  // held from the cycle after BW_GGU_EXTRINSIC_LAST
);

  `include "bw_ggu.vh"

  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam [3:0] LAT = BW_GGU_EFMA_LAT;

  // ISSUE PHASES
  // v_i = A_i1 p_y + u_i in phases 0 to 2, then w_i = A_i0 p_x + v_i as soon
  // as v_0 is back.
  localparam [3:0] ISSUE_V = 4'd0;
  localparam [3:0] ISSUE_W = LAT;
  localparam [3:0] DONE_V = ISSUE_V + LAT - 4'd1;
  localparam [3:0] DONE_W = ISSUE_W + LAT - 4'd1;

  // OPERATION SEQUENCE
  // As in the back-projection, the operands of every step after the first
  // are loaded in the phase before it issues, v_i straight from the result.
  reg  [ 31:0] next_a;
  reg  [ 64:0] next_b;
  reg  [ 64:0] next_c;
  reg  [194:0] w;
  wire [ 64:0] result;

  // The select of the first step is decoded from the phase of the next
  // enabled cycle, one copy for each operand, so that the phase drives no
  // operand multiplexer. The phase moves only with en, by one, and wraps to 0
  // after BW_GGU_EXTRINSIC_LAST.
  wire [  3:0] coming = !en ? phase : (phase == BW_GGU_EXTRINSIC_LAST) ? 4'd0 : phase + 4'd1;
  (* keep *)reg  [  2:0] first;

  always @(posedge clk) begin
    first <= {3{coming == ISSUE_V}};
  end

  wire [31:0] op_a = first[0] ? rot[1*32+:32] : next_a;
  wire [64:0] op_b = first[1] ? p_y : next_b;
  wire [64:0] op_c = first[2] ? partial[0+:65] : next_c;

  always @(posedge clk) begin
    if (en) begin
      case (phase)
        ISSUE_V: begin
          next_a <= rot[4*32+:32];
          next_b <= p_y;
          next_c <= partial[65+:65];
        end
        ISSUE_V + 4'd1: begin
          next_a <= rot[7*32+:32];
          next_b <= p_y;
          next_c <= partial[130+:65];
        end
        DONE_V: begin
          next_a <= rot[0*32+:32];
          next_b <= p_x;
          next_c <= result;
        end
        DONE_V + 4'd1: begin
          next_a <= rot[3*32+:32];
          next_b <= p_x;
          next_c <= result;
        end
        DONE_V + 4'd2: begin
          next_a <= rot[6*32+:32];
          next_b <= p_x;
          next_c <= result;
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

  always @(posedge clk) begin
    if (en) begin
      case (phase)
        DONE_W: w[0+:65] <= result;
        DONE_W + 4'd1: w[65+:65] <= result;
        DONE_W + 4'd2: w[130+:65] <= result;
        default: ;
      endcase
    end
  end

  // ROUND TO FP32
  // The rounding takes two phases after the last w: the alignment to the FP32
  // grid, then the increment, which is held for the consumer.
  localparam [3:0] ALIGN = BW_GGU_EXTRINSIC_LAST - 4'd1;

  genvar i;
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_round
      wire [31:0] value;
      reg  [31:0] rounded_held;

      bw_ggu_e48_round u_round (
          .clk  (clk),
          .load (en && phase == ALIGN),
          .w    (w[65*i+:65]),
          .value(value)
      );

      always @(posedge clk) begin
        if (en && phase == BW_GGU_EXTRINSIC_LAST) rounded_held <= value;
      end

      assign position[32*i+:32] = nan_out ? FP32_QNAN : rounded_held;
    end
  endgenerate

endmodule
