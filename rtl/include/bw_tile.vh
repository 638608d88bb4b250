// Soft-assignment lane encodings.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

localparam BW_TILE_PROBES = 10;
localparam BW_TILE_SLICES = 8;

// LANE OPERATIONS
localparam [2:0] BW_TL_ADD = 3'd0;
localparam [2:0] BW_TL_MUL = 3'd1;
localparam [2:0] BW_TL_FMA = 3'd2;
localparam [2:0] BW_TL_EXP = 3'd3;
localparam [2:0] BW_TL_RECIP = 3'd4;
localparam [2:0] BW_TL_INIT = 3'd5;  // accumulators from the own attributes

// OPERAND SOURCES ABOVE THE REGISTERS
localparam [6:0] BW_TL_SRC_B0 = 7'd64;
localparam [6:0] BW_TL_SRC_B1 = 7'd65;
localparam [6:0] BW_TL_SRC_B2 = 7'd66;
localparam [6:0] BW_TL_SRC_DIST = 7'd67;  // squared pixel distance to the probe
localparam [6:0] BW_TL_SRC_OWN = 7'd68;  // own attribute cmd_attr
localparam [6:0] BW_TL_SRC_ACC = 7'd69;  // attribute accumulator cmd_attr
localparam [6:0] BW_TL_SRC_ZERO = 7'd70;
localparam [6:0] BW_TL_SRC_ONE = 7'd71;
localparam [6:0] BW_TL_DST_ACC = 7'd64;

// REGISTERS
localparam [6:0] BW_TL_D = 7'd0;
localparam [6:0] BW_TL_U = 7'd1;
localparam [6:0] BW_TL_DP = 7'd2;
localparam [6:0] BW_TL_P0 = 7'd3;  // probe position, 3
localparam [6:0] BW_TL_S0 = 7'd6;  // probe covariance 00 01 02 11 12 22, then the result
localparam [6:0] BW_TL_OPACITY = 7'd12;
localparam [6:0] BW_TL_W = 7'd13;
localparam [6:0] BW_TL_M0 = 7'd14;  // 3
localparam [6:0] BW_TL_Q0 = 7'd17;  // 6
localparam [6:0] BW_TL_N0 = 7'd23;  // 10
localparam [6:0] BW_TL_TA = 7'd33;
localparam [6:0] BW_TL_TB = 7'd34;
localparam [6:0] BW_TL_Z = 7'd35;
localparam [6:0] BW_TL_K = 7'd36;
localparam [6:0] BW_TL_R = 7'd37;
localparam [6:0] BW_TL_Y = 7'd38;
localparam [6:0] BW_TL_DL0 = 7'd39;  // 3
localparam [6:0] BW_TL_T0 = 7'd42;  // 3
localparam [6:0] BW_TL_CW = 7'd45;
localparam [6:0] BW_TL_MM0 = 7'd46;  // 3
localparam [6:0] BW_TL_O0 = 7'd49;  // 3, representative position
localparam [6:0] BW_TL_QQ0 = 7'd52;  // 6
// verilator lint_on UNUSEDPARAM
