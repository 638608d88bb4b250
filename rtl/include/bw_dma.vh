// DMA instruction fields and AXI identifiers.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

// INSTRUCTION FIELDS (bit positions in op_desc)
localparam BW_DMA_TABLE = 102;
localparam BW_DMA_STREAM = 103;  // 2 bits
localparam BW_DMA_BLOCK = 105;
localparam BW_DMA_ZCNT = 106;  // 3 bits, planes minus one
localparam BW_DMA_SX = 109;  // 5 bits, words
localparam BW_DMA_SY = 114;  // 12 bits, words
localparam BW_DMA_WSYNC = 126;  // ring load of the MAC array's weight ring
localparam BW_DMA_RSVD = 127;

// EXTENSION FIELDS (bit positions in op_desc, ext starts at 128)
localparam BW_DMA_XCNT = 128 + 72;  // 14 bits, bytes or columns minus one
localparam BW_DMA_YCNT = 128 + 86;  // 8 bits, rows minus one
localparam BW_DMA_DY = 128 + 94;  // 12 bits, 64-byte units
localparam BW_DMA_DZ = 128 + 106;  // 12 bits, 512-byte units
localparam BW_DMA_SZ = 128 + 118;  // 10 bits, words

localparam BW_DMA_SX_W = 5;
localparam BW_DMA_SY_W = 12;
localparam BW_DMA_SZ_W = 10;
localparam BW_DMA_XCNT_W = 14;
localparam BW_DMA_YCNT_W = 8;
localparam BW_DMA_ZCNT_W = 3;
localparam BW_DMA_DY_W = 12;
localparam BW_DMA_DZ_W = 12;

// INTERNAL WIDTHS
localparam BW_DMA_XAW = 42;  // exact system address, no wrap
localparam BW_DMA_LEN_W = 18;  // run length in bytes
localparam BW_DMA_WA_W = 24;  // exact scratchpad word address

// AXI IDS (reads use their buffer slot, 0 to 31)
localparam BW_DMA_RD_SLOTS = 32;
localparam [5:0] BW_DMA_ID_STORE = 6'd32;
localparam [5:0] BW_DMA_ID_REC = 6'd33;
localparam BW_DMA_WR_MAX = 8;  // write bursts outstanding

// RUN DESCRIPTOR (one row of an operation, LSB offsets)
localparam BW_RUN_SLEN = 0;  // 13 bits, scratchpad range length
localparam BW_RUN_SBASE = 13;  // 13 bits, scratchpad range base
localparam BW_RUN_YCNT = 26;  // 8 bits
localparam BW_RUN_XCNT = 34;  // 14 bits
localparam BW_RUN_SY = 48;  // 12 bits
localparam BW_RUN_SX = 60;  // 5 bits
localparam BW_RUN_TABLE = 65;
localparam BW_RUN_BLOCK = 66;
localparam BW_RUN_ROW = 67;  // 9 bits, first scratchpad row of the run
localparam BW_RUN_SPM = 76;  // 24 bits, word of column 0
localparam BW_RUN_ROOM = 100;  // 18 bits, run bytes inside the system range
localparam BW_RUN_LEN = 118;  // 18 bits
localparam BW_RUN_ADDR = 136;  // 42 bits
localparam BW_RUN_LAST = 178;  // last run of the operation
localparam BW_RUN_TAG = 179;  // 3 bits
localparam BW_RUN_W = 182;
// verilator lint_on UNUSEDPARAM
