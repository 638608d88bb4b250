// Vector unit fields: NORM, ACTIVATION and REDUCE bits and the micro-program encoding.
// Every module includes the whole file and reads only some of its fields.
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

// MICRO-INSTRUCTION KINDS
localparam [3:0] BW_VEC_K_RD = 4'd0;
localparam [3:0] BW_VEC_K_ALU = 4'd1;
localparam [3:0] BW_VEC_K_ACC = 4'd2;
localparam [3:0] BW_VEC_K_MAXACC = 4'd3;
localparam [3:0] BW_VEC_K_TREE = 4'd4;
localparam [3:0] BW_VEC_K_TREEMAX = 4'd5;
localparam [3:0] BW_VEC_K_WR = 4'd6;
localparam [3:0] BW_VEC_K_OUTPIX = 4'd7;
localparam [3:0] BW_VEC_K_COMMIT = 4'd8;
localparam [3:0] BW_VEC_K_WRSTATS = 4'd9;
localparam [3:0] BW_VEC_K_LOOPS = 4'd10;
localparam [3:0] BW_VEC_K_LOOPP = 4'd11;
localparam [3:0] BW_VEC_K_INIT = 4'd12;
localparam [3:0] BW_VEC_K_ZNONE = 4'd13;  // softmax with no score in window
localparam [3:0] BW_VEC_K_ZZERO = 4'd14;  // deviation of a zero variance
localparam [3:0] BW_VEC_K_END = 4'd15;

// ALU OPERATIONS
localparam [2:0] BW_VEC_OP_ADD = 3'd0;
localparam [2:0] BW_VEC_OP_SUB = 3'd1;
localparam [2:0] BW_VEC_OP_MUL = 3'd2;
localparam [2:0] BW_VEC_OP_EXP = 3'd3;
localparam [2:0] BW_VEC_OP_RECIP = 3'd4;
localparam [2:0] BW_VEC_OP_RSQRT = 3'd5;
localparam [2:0] BW_VEC_OP_RELU = 3'd6;
localparam [2:0] BW_VEC_OP_MOV = 3'd7;

// OPERANDS
localparam [4:0] BW_VEC_S_X = 5'd0;
localparam [4:0] BW_VEC_S_T = 5'd1;
localparam [4:0] BW_VEC_S_U = 5'd2;
localparam [4:0] BW_VEC_S_ACC = 5'd3;
localparam [4:0] BW_VEC_S_P = 5'd4;
localparam [4:0] BW_VEC_S_S0 = 5'd5;
localparam [4:0] BW_VEC_S_S1 = 5'd6;
localparam [4:0] BW_VEC_S_S2 = 5'd7;
localparam [4:0] BW_VEC_S_S3 = 5'd8;
localparam [4:0] BW_VEC_S_ONE = 5'd9;
localparam [4:0] BW_VEC_S_GELU = 5'd10;
localparam [4:0] BW_VEC_S_K = 5'd11;
localparam [4:0] BW_VEC_S_STEP = 5'd12;
localparam [4:0] BW_VEC_S_BASE = 5'd13;
localparam [4:0] BW_VEC_S_EPS = 5'd14;
localparam [4:0] BW_VEC_S_INVC = 5'd15;
localparam [4:0] BW_VEC_S_INVN = 5'd16;
localparam [4:0] BW_VEC_S_NONE = 5'd17;

// DESTINATIONS
localparam [2:0] BW_VEC_D_T = 3'd0;
localparam [2:0] BW_VEC_D_U = 3'd1;
localparam [2:0] BW_VEC_D_S0 = 3'd2;
localparam [2:0] BW_VEC_D_S1 = 3'd3;
localparam [2:0] BW_VEC_D_S2 = 3'd4;
localparam [2:0] BW_VEC_D_S3 = 3'd5;

// ADDRESS MODES
localparam [2:0] BW_VEC_AM_PS = 3'd0;  // RA, pixel p word s
localparam [2:0] BW_VEC_AM_GAM = 3'd1;  // RB, scale half h of word s
localparam [2:0] BW_VEC_AM_BET = 3'd2;  // RB, bias half h of word s
localparam [2:0] BW_VEC_AM_DEP = 3'd3;  // RB, depth word s
localparam [2:0] BW_VEC_AM_WPS = 3'd4;  // W, pixel p word s
localparam [2:0] BW_VEC_AM_W2S = 3'd5;  // W, half h of channel word s

// PROGRAM ENTRY POINTS
localparam [7:0] BW_VEC_P_RELU = 8'd0;
localparam [7:0] BW_VEC_P_SIGMOID = 8'd6;
localparam [7:0] BW_VEC_P_GELU = 8'd14;
localparam [7:0] BW_VEC_P_BN = 8'd24;
localparam [7:0] BW_VEC_P_LN = 8'd35;
localparam [7:0] BW_VEC_P_SOFTMAX = 8'd64;
localparam [7:0] BW_VEC_P_SUM_C = 8'd86;
localparam [7:0] BW_VEC_P_MAX_C = 8'd94;
localparam [7:0] BW_VEC_P_MEAN_C = 8'd102;
localparam [7:0] BW_VEC_P_SUM_P = 8'd111;
localparam [7:0] BW_VEC_P_MAX_P = 8'd120;
localparam [7:0] BW_VEC_P_MEAN_P = 8'd129;
localparam [7:0] BW_VEC_P_EXPECT = 8'd138;
localparam [7:0] BW_VEC_P_STATS = 8'd151;

localparam BW_VEC_MI_W = 34;
localparam [31:0] BW_VEC_GELU_SCALE = 32'h3FD9_DB23;  // 1.702
localparam [31:0] BW_VEC_ONE = 32'h3F80_0000;
localparam [31:0] BW_VEC_NEG_INF = 32'hFF80_0000;
// verilator lint_on UNUSEDPARAM
