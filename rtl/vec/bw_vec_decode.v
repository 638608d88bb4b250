// Instruction fields of NORM, ACTIVATION and REDUCE as the vector unit runs them.
module bw_vec_decode (
    input  wire [255:0] desc,
    output wire         illegal,
    output wire [  3:0] func,
    output wire [  4:0] cw,       // words per pixel
    output wire [ 12:0] pixels,
    output wire         fmt32,
    output wire         seqf,
    output wire         neg,      // softmax of the negated scores
    output wire [  2:0] dwords    // probe depth words of the tile statistics
);

  `include "bw_defs.vh"
  `include "bw_fp.vh"
  `include "bw_vec.vh"

  /* verilator lint_off UNUSEDSIGNAL */
  wire [BW_DESC_W-1:0] d = desc;  // the ranges are taken by the unit itself
  /* verilator lint_on UNUSEDSIGNAL */

  // FIELDS
  wire [5:0] d_opc = d[BW_I_OPC+:BW_OPC_W];
  wire d_norm = (d_opc == BW_OPC_NORM);
  wire d_act = (d_opc == BW_OPC_ACT);
  wire d_red = (d_opc == BW_OPC_REDUCE);
  wire d_seqf = d[BW_I_SEQF];
  wire [6:0] d_npix = d[BW_I_NPIX+:BW_NPIX_W];
  wire [2:0] a_func = d[BW_VEC_A_FUNC+:3];
  wire [2:0] r_func = d[BW_VEC_R_FUNC+:3];
  wire r_axis = d[BW_VEC_R_AXIS];
  wire [11:0] r_pix = d[BW_VEC_R_PIX+:12];
  wire [3:0] r_cw = d[BW_VEC_R_CW+:4];
  wire norm_bad = (d[BW_VEC_N_RSVD+:10] != 10'd0) || d_seqf;
  wire act_bad = (a_func > 3'd3) || (d[BW_VEC_A_RSVD+:5] != 5'd0) || d_seqf;
  wire red_bad = (r_func > 3'd4) || (d[BW_VEC_R_RSVD+:6] != 6'd0) ||
      (d_seqf && (r_func != 3'd3)) || ((r_func >= 3'd3) && (d_npix == 7'd0)) ||
      ((r_func == 3'd2) && r_axis && (r_pix > 12'd255)) || ((r_func != 3'd3) && r_cw[3]);

  assign illegal = d_norm ? norm_bad : (d_act ? act_bad : (d_red ? red_bad : 1'b1));
  assign seqf = d_seqf && d_red;
  assign neg = d_act && (a_func == 3'd3) && d[BW_VEC_A_NEG];
  assign dwords = d_npix[6:4] + {2'd0, (d_npix[3:0] != 4'd0)};

  // FUNCTION AND SIZES
  reg [3:0] d_func;
  reg [4:0] d_cw;
  reg [12:0] d_pixels;
  reg d_fmt32;

  assign func = d_func;
  assign cw = d_cw;
  assign pixels = d_pixels;
  assign fmt32 = d_fmt32;

  always @(*) begin
    d_func = BW_VEC_F_RELU;
    d_fmt32 = 1'b0;
    d_cw = 5'd1;
    d_pixels = 13'd1;
    if (d_norm) begin
      d_func = d[BW_VEC_N_MODE] ? BW_VEC_F_BN : BW_VEC_F_LN;
      d_cw = {2'd0, d[BW_VEC_N_CW+:3]} + 5'd1;
      d_pixels = {1'b0, d[BW_VEC_N_PIX+:12]} + 13'd1;
    end else if (d_act) begin
      case (a_func)
        3'd0: d_func = BW_VEC_F_RELU;
        3'd1: d_func = BW_VEC_F_GELU;
        3'd2: d_func = BW_VEC_F_SIGMOID;
        default: d_func = BW_VEC_F_SOFTMAX;
      endcase
      d_fmt32 = d[BW_VEC_A_F32] || (a_func == 3'd3);
      d_cw = {1'b0, d[BW_VEC_A_CW+:4]} + 5'd1;
      d_pixels = {1'b0, d[BW_VEC_A_PIX+:12]} + 13'd1;
    end else begin
      case ({
        r_func, r_axis
      })
        4'b000_0: d_func = BW_VEC_F_SUM_C;
        4'b001_0: d_func = BW_VEC_F_MAX_C;
        4'b010_0: d_func = BW_VEC_F_MEAN_C;
        4'b000_1: d_func = BW_VEC_F_SUM_P;
        4'b001_1: d_func = BW_VEC_F_MAX_P;
        4'b010_1: d_func = BW_VEC_F_MEAN_P;
        default:  d_func = (r_func == 3'd3) ? BW_VEC_F_EXPECT : BW_VEC_F_STATS;
      endcase
      d_fmt32 = (r_func == 3'd3);
      d_cw = {1'b0, r_cw} + 5'd1;
      d_pixels = (r_func >= 3'd3) ? {6'd0, d_npix} : {1'b0, r_pix} + 13'd1;
    end
  end

endmodule
