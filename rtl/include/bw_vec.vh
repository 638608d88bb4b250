// Vector unit fields: NORM, ACTIVATION and REDUCE bits and the beat encoding of the pipeline.
// Every module includes the whole file and reads only some of its fields. bw_fp.vh comes first.
// verilator lint_off UNUSEDPARAM

// INSTRUCTION
localparam BW_VEC_N_MODE = 102;
localparam BW_VEC_N_CW = 103;  // 3 bits
localparam BW_VEC_N_PIX = 106;  // 12 bits
localparam BW_VEC_N_RSVD = 118;  // 10 bits
localparam BW_VEC_A_FUNC = 102;  // 3 bits
localparam BW_VEC_A_F32 = 105;
localparam BW_VEC_A_NEG = 106;
localparam BW_VEC_A_CW = 107;  // 4 bits
localparam BW_VEC_A_PIX = 111;  // 12 bits
localparam BW_VEC_A_RSVD = 123;  // 5 bits
localparam BW_VEC_R_FUNC = 102;  // 3 bits
localparam BW_VEC_R_AXIS = 105;
localparam BW_VEC_R_CW = 106;  // 4 bits
localparam BW_VEC_R_PIX = 110;  // 12 bits
localparam BW_VEC_R_RSVD = 122;  // 6 bits

localparam [31:0] BW_VEC_GELU_SCALE = 32'h3FD9_DB23;  // 1.702
localparam [31:0] BW_VEC_ONE = 32'h3F80_0000;
localparam [31:0] BW_VEC_NEG_INF = 32'hFF80_0000;
localparam [31:0] BW_VEC_NEG_ZERO = 32'h8000_0000;

// STEP CONFIGURATION CARRIED BY EVERY BEAT
localparam BW_VEC_C_SRC = 0;  // 3 bits
localparam BW_VEC_C_M1 = 3;  // 3 bits
localparam BW_VEC_C_A1 = 6;  // 3 bits
localparam BW_VEC_C_KEEP = 9;  // keep the first add's result, else the input
localparam BW_VEC_C_E = 10;  // 2 bits
localparam BW_VEC_C_ZWIN = 12;
localparam BW_VEC_C_A2 = 13;
localparam BW_VEC_C_R = 14;  // 2 bits
localparam BW_VEC_C_M2 = 16;  // 2 bits
localparam BW_VEC_C_ZNONE = 18;
localparam BW_VEC_C_ZZERO = 19;
localparam BW_VEC_C_M3 = 20;  // 2 bits
localparam BW_VEC_C_A3 = 22;
localparam BW_VEC_C_RELU = 23;
localparam BW_VEC_C_DST = 24;  // 4 bits
localparam BW_VEC_C_TSB = 28;  // tree result goes to sb instead of sa
localparam BW_VEC_C_SHORT = 29;  // no chain stage in use, the beat takes the short path
localparam BW_VEC_CFG_W = 30;

// BEAT TAG
localparam BW_VEC_JW = 5;  // accumulator and scalar slot
localparam BW_VEC_T_J = BW_VEC_CFG_W;
localparam BW_VEC_T_S = BW_VEC_T_J + BW_VEC_JW;  // 5 bits, word
localparam BW_VEC_T_P = BW_VEC_T_S + 5;  // 13 bits, pixel, the first of a pair
localparam BW_VEC_T_MASK = BW_VEC_T_P + 13;  // 32 bits
localparam BW_VEC_T_FIRST = BW_VEC_T_MASK + 32;
localparam BW_VEC_T_LAST = BW_VEC_T_FIRST + 1;
localparam BW_VEC_T_FLUSH = BW_VEC_T_FIRST + 2;
localparam BW_VEC_T_WOK = BW_VEC_T_FIRST + 3;  // 2 bits, one per written word
localparam BW_VEC_T_WADDR = BW_VEC_T_WOK + 2;  // 13 bits
localparam BW_VEC_T_PAIR = BW_VEC_T_WADDR + 13;  // the upper half holds the next pixel
localparam BW_VEC_T_ZERO = BW_VEC_T_PAIR + 1;  // read outside its range
localparam BW_VEC_T_ZEROB = BW_VEC_T_PAIR + 2;  // read of the upper half outside its range
localparam BW_VEC_T_H = BW_VEC_T_PAIR + 3;  // 2 bits, parameter quarter
localparam BW_VEC_T_WFAULT = BW_VEC_T_H + 2;  // write outside its range
localparam BW_VEC_TAG_W = BW_VEC_T_WFAULT + 1;

// SOURCES
localparam [2:0] BW_VEC_SRC_RA = 3'd0;
localparam [2:0] BW_VEC_SRC_RB = 3'd1;
localparam [2:0] BW_VEC_SRC_ACC = 3'd2;
localparam [2:0] BW_VEC_SRC_SA = 3'd3;
localparam [2:0] BW_VEC_SRC_SB = 3'd4;

// STAGE OPERATIONS
localparam [2:0] BW_VEC_M1_BYP = 3'd0;
localparam [2:0] BW_VEC_M1_GELU = 3'd1;
localparam [2:0] BW_VEC_M1_INVC = 3'd2;
localparam [2:0] BW_VEC_M1_INVN = 3'd3;
localparam [2:0] BW_VEC_M1_STEP = 3'd4;  // hypothesis index times the step
localparam [2:0] BW_VEC_A1_BYP = 3'd0;
localparam [2:0] BW_VEC_A1_SUBA = 3'd1;
localparam [2:0] BW_VEC_A1_BASE = 3'd2;
localparam [2:0] BW_VEC_A1_EPS = 3'd3;
localparam [2:0] BW_VEC_A1_SUBV = 3'd4;
localparam [1:0] BW_VEC_E_BYP = 2'd0;
localparam [1:0] BW_VEC_E_POS = 2'd1;
localparam [1:0] BW_VEC_E_NEG = 2'd2;
localparam [1:0] BW_VEC_R_BYP = 2'd0;
localparam [1:0] BW_VEC_R_RECIP = 2'd1;
localparam [1:0] BW_VEC_R_RSQRT = 2'd2;
localparam [1:0] BW_VEC_M2_BYP = 2'd0;
localparam [1:0] BW_VEC_M2_KEEP = 2'd1;
localparam [1:0] BW_VEC_M2_SB = 2'd2;
localparam [1:0] BW_VEC_M3_BYP = 2'd0;
localparam [1:0] BW_VEC_M3_GAMMA = 2'd1;
localparam [1:0] BW_VEC_M3_INVC = 2'd2;
localparam [1:0] BW_VEC_M3_FUSE = 2'd3;  // the kept value, fused into the accumulator

// DESTINATIONS OF A BEAT
localparam [3:0] BW_VEC_DST_NONE = 4'd0;
localparam [3:0] BW_VEC_DST_WR = 4'd1;
localparam [3:0] BW_VEC_DST_WR2 = 4'd2;  // 32 FP32 lanes as two words
localparam [3:0] BW_VEC_DST_ACC = 4'd3;
localparam [3:0] BW_VEC_DST_MAX = 4'd4;
localparam [3:0] BW_VEC_DST_SA = 4'd5;
localparam [3:0] BW_VEC_DST_SB = 4'd6;
localparam [3:0] BW_VEC_DST_OUTPIX = 4'd7;
localparam [3:0] BW_VEC_DST_VREG = 4'd8;
localparam [3:0] BW_VEC_DST_PARAM = 4'd9;
localparam [3:0] BW_VEC_DST_ST0 = 4'd10;
localparam [3:0] BW_VEC_DST_ST1 = 4'd11;  // also sa
localparam [3:0] BW_VEC_DST_ST2 = 4'd12;

// FUNCTIONS OF AN OPERATION
localparam [3:0] BW_VEC_F_RELU = 4'd0;
localparam [3:0] BW_VEC_F_SIGMOID = 4'd1;
localparam [3:0] BW_VEC_F_GELU = 4'd2;
localparam [3:0] BW_VEC_F_BN = 4'd3;
localparam [3:0] BW_VEC_F_LN = 4'd4;
localparam [3:0] BW_VEC_F_SOFTMAX = 4'd5;
localparam [3:0] BW_VEC_F_SUM_C = 4'd6;
localparam [3:0] BW_VEC_F_MAX_C = 4'd7;
localparam [3:0] BW_VEC_F_MEAN_C = 4'd8;
localparam [3:0] BW_VEC_F_SUM_P = 4'd9;
localparam [3:0] BW_VEC_F_MAX_P = 4'd10;
localparam [3:0] BW_VEC_F_MEAN_P = 4'd11;
localparam [3:0] BW_VEC_F_EXPECT = 4'd12;
localparam [3:0] BW_VEC_F_STATS = 4'd13;

// STEPS OF A CONTEXT
localparam [4:0] BW_VEC_P_ELEM = 5'd0;
localparam [4:0] BW_VEC_P_PARAM = 5'd1;
localparam [4:0] BW_VEC_P_LN1 = 5'd2;
localparam [4:0] BW_VEC_P_LN2 = 5'd3;
localparam [4:0] BW_VEC_P_LN3 = 5'd4;
localparam [4:0] BW_VEC_P_LN4 = 5'd5;
localparam [4:0] BW_VEC_P_LN5 = 5'd6;
localparam [4:0] BW_VEC_P_SM1 = 5'd7;
localparam [4:0] BW_VEC_P_SM2 = 5'd8;
localparam [4:0] BW_VEC_P_SM3 = 5'd9;
localparam [4:0] BW_VEC_P_SM4 = 5'd10;
localparam [4:0] BW_VEC_P_RC1 = 5'd11;
localparam [4:0] BW_VEC_P_RC2 = 5'd12;
localparam [4:0] BW_VEC_P_RP1 = 5'd13;
localparam [4:0] BW_VEC_P_RP2 = 5'd14;
localparam [4:0] BW_VEC_P_EX1 = 5'd15;
localparam [4:0] BW_VEC_P_EX2 = 5'd16;
localparam [4:0] BW_VEC_P_ST1 = 5'd17;
localparam [4:0] BW_VEC_P_ST2 = 5'd18;
localparam [4:0] BW_VEC_P_ST3 = 5'd19;
localparam [4:0] BW_VEC_P_ST4 = 5'd20;
localparam [4:0] BW_VEC_P_ST5 = 5'd21;
localparam [4:0] BW_VEC_P_ST6 = 5'd22;
localparam [4:0] BW_VEC_P_ST7 = 5'd23;
localparam [4:0] BW_VEC_P_ST8 = 5'd24;
localparam [4:0] BW_VEC_P_ST9 = 5'd25;
localparam [4:0] BW_VEC_P_END = 5'd26;

localparam BW_VEC_ADD_LAT = BW_FP32_ADD_LAT;
localparam BW_VEC_LANES_ADD_LAT = BW_VEC_ADD_LAT + 1;  // operands registered at the lanes' inputs
localparam BW_VEC_FMA_LAT = BW_FP32_FMA_LAT + 1;  // operands registered at the lanes' inputs
localparam BW_VEC_MUL_LAT = BW_FP32_MUL_LAT;
localparam BW_VEC_ROOT_LAT = (BW_FP32_RECIP_LAT > BW_FP32_RSQRT_LAT) ? BW_FP32_RECIP_LAT :
    BW_FP32_RSQRT_LAT;  // reciprocal and root stage
localparam BW_VEC_GROUP = 4;  // accumulator slots of a context, each a pixel or a pixel pair
localparam BW_VEC_CONTEXTS = 8;
localparam BW_VEC_SLOTS = BW_VEC_GROUP * BW_VEC_CONTEXTS;
localparam BW_VEC_ACC_SPACING = BW_VEC_FMA_LAT + 2;  // accumulator RAM read a cycle ahead
localparam BW_VEC_EXP_LAT = BW_FP32_EXP_LAT;
localparam BW_VEC_CHAIN_LAT = 2 * BW_VEC_FMA_LAT + BW_VEC_EXP_LAT + BW_VEC_LANES_ADD_LAT +
    BW_VEC_ROOT_LAT + BW_VEC_MUL_LAT + 1;
localparam BW_VEC_WQ_DEPTH = 64;  // entries of one or two words
localparam BW_VEC_CQ_DEPTH = 32;  // entries of one or two commits
// verilator lint_on UNUSEDPARAM
