// Beat configuration of each step: the chain stages it uses, its source and its destination.
module bw_vec_step (
    step,
    func,
    cfg
);

  `include "bw_fp.vh"
  `include "bw_vec.vh"

  input wire [4:0] step;
  input wire [3:0] func;
  output wire [BW_VEC_CFG_W-1:0] cfg;

  reg [2:0] c_src;
  reg [2:0] c_m1;
  reg [2:0] c_a1;
  reg c_keep;
  reg [1:0] c_e;
  reg c_zwin;
  reg c_a2;
  reg [1:0] c_r;
  reg [1:0] c_m2;
  reg c_znone;
  reg c_zzero;
  reg [1:0] c_m3;
  reg c_a3;
  reg c_relu;
  reg [3:0] c_dst;
  reg c_tsb;

  wire is_max = (func == BW_VEC_F_MAX_C) || (func == BW_VEC_F_MAX_P);
  wire is_mean = (func == BW_VEC_F_MEAN_C) || (func == BW_VEC_F_MEAN_P);

  always @(*) begin
    c_src = BW_VEC_SRC_RA;
    c_m1 = BW_VEC_M1_BYP;
    c_a1 = BW_VEC_A1_BYP;
    c_keep = 1'b0;
    c_e = BW_VEC_E_BYP;
    c_zwin = 1'b0;
    c_a2 = 1'b0;
    c_r = BW_VEC_R_BYP;
    c_m2 = BW_VEC_M2_BYP;
    c_znone = 1'b0;
    c_zzero = 1'b0;
    c_m3 = BW_VEC_M3_BYP;
    c_a3 = 1'b0;
    c_relu = 1'b0;
    c_dst = BW_VEC_DST_ACC;
    c_tsb = 1'b0;
    case (step)
      BW_VEC_P_ELEM: begin
        c_dst = BW_VEC_DST_WR;
        case (func)
          BW_VEC_F_RELU: c_relu = 1'b1;
          BW_VEC_F_SIGMOID: begin
            c_e  = BW_VEC_E_NEG;
            c_a2 = 1'b1;
            c_r  = BW_VEC_R_RECIP;
          end
          BW_VEC_F_GELU: begin
            c_m1 = BW_VEC_M1_GELU;
            c_e  = BW_VEC_E_NEG;
            c_a2 = 1'b1;
            c_r  = BW_VEC_R_RECIP;
            c_m2 = BW_VEC_M2_KEEP;
          end
          default: begin
            c_m3 = BW_VEC_M3_GAMMA;
            c_a3 = 1'b1;
          end
        endcase
      end
      BW_VEC_P_PARAM: begin
        c_src = BW_VEC_SRC_RB;
        c_dst = BW_VEC_DST_PARAM;
      end
      BW_VEC_P_LN2: begin
        c_src = BW_VEC_SRC_SA;
        c_m1  = BW_VEC_M1_INVC;
        c_dst = BW_VEC_DST_SA;
      end
      BW_VEC_P_LN3: begin
        c_a1   = BW_VEC_A1_SUBA;
        c_keep = 1'b1;
        c_m3   = BW_VEC_M3_FUSE;
        c_tsb  = 1'b1;
      end
      BW_VEC_P_LN4: begin
        c_src = BW_VEC_SRC_SB;
        c_m1  = BW_VEC_M1_INVC;
        c_a1  = BW_VEC_A1_EPS;
        c_r   = BW_VEC_R_RSQRT;
        c_dst = BW_VEC_DST_SB;
      end
      BW_VEC_P_LN5: begin
        c_a1  = BW_VEC_A1_SUBA;
        c_m2  = BW_VEC_M2_SB;
        c_m3  = BW_VEC_M3_GAMMA;
        c_a3  = 1'b1;
        c_dst = BW_VEC_DST_WR;
      end
      BW_VEC_P_SM1: c_dst = BW_VEC_DST_MAX;
      BW_VEC_P_SM2: begin
        c_a1   = BW_VEC_A1_SUBA;
        c_e    = BW_VEC_E_POS;
        c_zwin = 1'b1;
        c_tsb  = 1'b1;
      end
      BW_VEC_P_SM3: begin
        c_src = BW_VEC_SRC_SB;
        c_r   = BW_VEC_R_RECIP;
        c_dst = BW_VEC_DST_SB;
      end
      BW_VEC_P_SM4: begin
        c_a1 = BW_VEC_A1_SUBA;
        c_e = BW_VEC_E_POS;
        c_zwin = 1'b1;
        c_m2 = BW_VEC_M2_SB;
        c_znone = 1'b1;
        c_dst = BW_VEC_DST_WR;
      end
      BW_VEC_P_RC1, BW_VEC_P_RP1: c_dst = is_max ? BW_VEC_DST_MAX : BW_VEC_DST_ACC;
      BW_VEC_P_RC2: begin
        c_src = BW_VEC_SRC_SA;
        c_m1  = is_mean ? BW_VEC_M1_INVC : BW_VEC_M1_BYP;
        c_dst = BW_VEC_DST_OUTPIX;
      end
      BW_VEC_P_RP2: begin
        c_src = BW_VEC_SRC_ACC;
        c_m1  = is_mean ? BW_VEC_M1_INVN : BW_VEC_M1_BYP;
        c_dst = BW_VEC_DST_WR2;
      end
      BW_VEC_P_EX1: begin
        c_m1 = BW_VEC_M1_STEP;
        c_a1 = BW_VEC_A1_BASE;
        c_r  = BW_VEC_R_RECIP;
        c_m3 = BW_VEC_M3_FUSE;
      end
      BW_VEC_P_EX2: begin
        c_src = BW_VEC_SRC_SA;
        c_dst = BW_VEC_DST_OUTPIX;
      end
      BW_VEC_P_ST2: begin
        c_src = BW_VEC_SRC_ACC;
        c_m1  = BW_VEC_M1_INVN;
        c_dst = BW_VEC_DST_VREG;
      end
      BW_VEC_P_ST3: begin
        c_a1   = BW_VEC_A1_SUBV;
        c_keep = 1'b1;
        c_m3   = BW_VEC_M3_FUSE;
      end
      BW_VEC_P_ST4: begin
        c_src = BW_VEC_SRC_SA;
        c_m1  = BW_VEC_M1_INVN;
        c_m3  = BW_VEC_M3_INVC;
        c_dst = BW_VEC_DST_ST0;
      end
      BW_VEC_P_ST5: c_src = BW_VEC_SRC_RB;
      BW_VEC_P_ST6: begin
        c_src = BW_VEC_SRC_SA;
        c_m1  = BW_VEC_M1_INVN;
        c_dst = BW_VEC_DST_ST1;
      end
      BW_VEC_P_ST7: begin
        c_src  = BW_VEC_SRC_RB;
        c_a1   = BW_VEC_A1_SUBA;
        c_keep = 1'b1;
        c_m3   = BW_VEC_M3_FUSE;
        c_tsb  = 1'b1;
      end
      BW_VEC_P_ST8: begin
        c_src = BW_VEC_SRC_SB;
        c_m1 = BW_VEC_M1_INVN;
        c_keep = 1'b1;
        c_r = BW_VEC_R_RSQRT;
        c_m2 = BW_VEC_M2_KEEP;
        c_zzero = 1'b1;
        c_dst = BW_VEC_DST_ST2;
      end
      default: ;
    endcase
  end

  wire c_short = (c_m1 == BW_VEC_M1_BYP) && (c_a1 == BW_VEC_A1_BYP) && (c_e == BW_VEC_E_BYP) &&
      !c_zwin && !c_a2 && (c_r == BW_VEC_R_BYP) && (c_m2 == BW_VEC_M2_BYP) && !c_znone &&
      !c_zzero && (c_m3 == BW_VEC_M3_BYP) && !c_a3 && (c_dst != BW_VEC_DST_ACC) &&
      (c_dst != BW_VEC_DST_MAX);

  assign cfg = {
    c_short,
    c_tsb,
    c_dst,
    c_relu,
    c_a3,
    c_m3,
    c_zzero,
    c_znone,
    c_m2,
    c_r,
    c_a2,
    c_zwin,
    c_e,
    c_keep,
    c_a1,
    c_m1,
    c_src
  };

endmodule
