// Command processor fields: decoded operation record and resource block.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

// CLASS-SPECIFIC BITS SEEN BY THE SCOREBOARD
localparam BW_I_DMA_TABLE = 102;  // DMA load into the hyperplane table
localparam BW_I_WSYNC = 126;  // weight ring handshake, CONV and DMA load
localparam BW_I_WCOLD = 127;  // CONV: the ring segment starts with every slot empty
localparam BW_I_CONV_KSIZE = 104;  // 3 bits
localparam BW_I_CONV_CINW = 110;  // 3 bits
localparam BW_I_CONV_COUTW = 113;  // 3 bits
localparam BW_I_CONV_WRING = 122;  // 4 bits
localparam BW_X_CONV_WFIRST = 120;  // 2 bits, in the parameter slot

// SIZES
localparam BW_CMD_SLOTS = 8;  // operations in flight
localparam BW_CMD_PARAMS = 16;  // parameter slots
localparam BW_CMD_BUF = 64;  // instruction buffer entries
localparam BW_CMD_IDX_W = 5;  // issue index, compared modulo 32
localparam BW_CMD_QUEUE = 4;  // decoded operations ahead of the issue head
localparam BW_CMD_UNITS = 5;
localparam BW_CMD_FETCH_OUT = 4;  // outstanding fetch bursts
localparam BW_CMD_RSLOTS = 4;  // weight ring slots
localparam BW_CMD_AHEAD_W = 13;  // ring chunks decoded ahead of ring loads

// UNITS ON THE ISSUE BUS
localparam [2:0] BW_UNIT_DMA = 3'd0;
localparam [2:0] BW_UNIT_MX = 3'd1;
localparam [2:0] BW_UNIT_VEC = 3'd2;
localparam [2:0] BW_UNIT_SMP = 3'd3;
localparam [2:0] BW_UNIT_TILE = 3'd4;

// RESOURCE BLOCK (scratchpad ranges are [start, end) in words)
localparam BW_RES_RA_V = 0;
localparam BW_RES_RA_S = 1;  // 13 bits
localparam BW_RES_RA_E = 14;  // 14 bits
localparam BW_RES_RB_V = 28;
localparam BW_RES_RB_S = 29;
localparam BW_RES_RB_E = 42;
localparam BW_RES_W_V = 56;
localparam BW_RES_W_S = 57;
localparam BW_RES_W_E = 70;
localparam BW_RES_DRAM_RD = 84;
localparam BW_RES_DRAM_WR = 85;
localparam BW_RES_DRAM_S = 86;  // 40 bits
localparam BW_RES_DRAM_E = 126;  // 41 bits
localparam BW_RES_HYP_RD = 167;
localparam BW_RES_HYP_WR = 168;
localparam BW_RES_PATH_RD = 169;
localparam BW_RES_PATH_WR = 170;
localparam BW_RES_WRITER_WR = 171;
localparam BW_RES_RING_LD = 172;  // ring load of the weight ring
localparam BW_RES_RING_CONV = 173;  // CONV with the weight ring handshake
localparam BW_RES_RSLOT = 174;  // 2 bits, ring slot of a ring load
localparam BW_RES_W = 176;

// DECODED OPERATION RECORD
localparam [1:0] BW_KIND_OP = 2'd0;
localparam [1:0] BW_KIND_FENCE = 2'd1;
localparam [1:0] BW_KIND_FAULT = 2'd2;

localparam BW_DOP_DESC = 0;  // 256 bits, {ext, instr}
localparam BW_DOP_SEQ = 256;  // 17 bits
localparam BW_DOP_RING = 273;  // 16 bits
localparam BW_DOP_UNIT = 289;  // 3 bits
localparam BW_DOP_KIND = 292;  // 2 bits
localparam BW_DOP_CODE = 294;  // 5 bits, one-hot fault for BW_KIND_FAULT
localparam BW_DOP_RES = 299;
localparam BW_DOP_W = BW_DOP_RES + BW_RES_W;
// verilator lint_on UNUSEDPARAM
