// Sampler fields and constants.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

// BILINEAR INSTRUCTION FIELDS
localparam BW_I_BL_MODE = 102;  // 1 cost, 0 sample
localparam BW_I_BL_LIST = 103;
localparam BW_I_BL_X0 = 104;  // 8 bits
localparam BW_I_BL_Y0 = 112;  // 8 bits
localparam BW_I_BL_RW = 120;  // 6 bits, width minus one
localparam BW_I_BL_RSVD = 126;  // 2 bits
localparam BW_X_BL_VSTR = 72;  // 24 bits, 512-byte units
localparam BW_X_BL_K0 = 96;  // 8 bits
localparam BW_X_BL_KN = 104;  // 8 bits, count minus one
localparam BW_X_BL_RSVD = 112;  // 16 bits

// SCRATCHPAD
localparam BW_SMP_GROUP_LSB = 3;  // feature bank group is word address bits 4:3
localparam BW_SMP_LIST_WORDS = 2;

// OUTPUT
localparam [31:0] BW_SMP_MINUS_INF = 32'hFF80_0000;
// verilator lint_on UNUSEDPARAM
