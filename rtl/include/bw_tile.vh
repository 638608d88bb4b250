// Tile scheduler states and soft-assignment lane encodings.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

localparam BW_TILE_PROBES = 10;
localparam BW_TILE_SLICES = 8;

// SEQUENCER STATES
localparam [4:0] BW_TILE_ST_IDLE = 5'd0;
localparam [4:0] BW_TILE_ST_BEGIN = 5'd1;
localparam [4:0] BW_TILE_ST_GATHER = 5'd2;
localparam [4:0] BW_TILE_ST_COORD = 5'd3;
localparam [4:0] BW_TILE_ST_DRAIN = 5'd4;
localparam [4:0] BW_TILE_ST_DECIDE = 5'd5;
localparam [4:0] BW_TILE_ST_DECIDE_WAIT = 5'd6;
localparam [4:0] BW_TILE_ST_EMIT = 5'd7;
localparam [4:0] BW_TILE_ST_RESULTS = 5'd8;
localparam [4:0] BW_TILE_ST_TILE_END = 5'd9;
localparam [4:0] BW_TILE_ST_FLUSH = 5'd10;
localparam [4:0] BW_TILE_ST_FLUSH_WAIT = 5'd11;
localparam [4:0] BW_TILE_ST_RETIRE = 5'd12;
localparam [4:0] BW_TILE_ST_PROBE_FEAT = 5'd13;
localparam [4:0] BW_TILE_ST_ABSORB = 5'd14;
localparam [4:0] BW_TILE_ST_REPS = 5'd15;
localparam [4:0] BW_TILE_ST_SETTLE = 5'd16;
localparam [4:0] BW_TILE_ST_SPARSE_WAIT = 5'd17;  // the previous tile's pixels are still in the engine

// SCRATCHPAD READS
localparam [1:0] BW_TILE_READ_GATHER = 2'd0;
localparam [1:0] BW_TILE_READ_STATS = 2'd1;
localparam [1:0] BW_TILE_READ_DEPTH = 2'd2;
localparam [1:0] BW_TILE_READ_FEAT = 2'd3;  // destination bit 12 marks a probe slice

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
