// Block-wide widths, opcodes and instruction fields.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

// DATA WIDTHS
localparam BW_AXI_AW = 40;  // system address
localparam BW_AXI_DW = 256;  // AXI beat
localparam BW_AXI_SW = BW_AXI_DW / 8;
localparam BW_AXI_IDW = 6;
localparam BW_SPM_DW = 512;  // scratchpad word
localparam BW_SPM_SW = BW_SPM_DW / 8;
localparam BW_SPM_AW = 13;  // scratchpad word address
localparam BW_SPM_WORDS = 7168;

// SCRATCHPAD MAP (word addresses)
localparam BW_SPM_FEAT_BASE = 13'h0000;  // 4096 words, 4 bank groups of 1024
localparam BW_SPM_WGT_BASE = 13'h1000;  // 2048 words
localparam BW_SPM_TILE_BASE = 13'h1800;  // 1024 words

// ISSUE AND RETIRE
localparam BW_INSTR_W = 128;
localparam BW_EXT_W = 128;
localparam BW_DESC_W = BW_EXT_W + BW_INSTR_W;  // {ext, instr}
localparam BW_TAG_W = 3;  // 8 operations in flight
localparam BW_SEQ_W = 17;  // pixel sequence numbers within a frame
localparam BW_NPIX_W = 7;

// FAULT BITS (report priority: lowest index first)
localparam BW_FAULT_W = 5;
localparam BW_FAULT_ILLEGAL = 0;
localparam BW_FAULT_RANGE = 1;
localparam BW_FAULT_QUAT = 2;
localparam BW_FAULT_DECERR = 3;
localparam BW_FAULT_SLVERR = 4;

// OPCODES
localparam BW_OPC_W = 6;
localparam [5:0] BW_OPC_CONV = 6'h01;
localparam [5:0] BW_OPC_GEMM = 6'h02;
localparam [5:0] BW_OPC_NORM = 6'h03;
localparam [5:0] BW_OPC_ACT = 6'h04;
localparam [5:0] BW_OPC_REDUCE = 6'h05;
localparam [5:0] BW_OPC_BILINEAR = 6'h06;
localparam [5:0] BW_OPC_DMA_LOAD = 6'h08;
localparam [5:0] BW_OPC_DMA_STORE = 6'h09;
localparam [5:0] BW_OPC_FENCE = 6'h0C;
localparam [5:0] BW_OPC_SET = 6'h0D;
localparam [5:0] BW_OPC_PATH_BEGIN = 6'h10;
localparam [5:0] BW_OPC_PATH_GATHER = 6'h11;
localparam [5:0] BW_OPC_PATH_DECIDE = 6'h12;
localparam [5:0] BW_OPC_PATH_EMIT = 6'h13;

// COMMON INSTRUCTION FIELDS (bit positions, LSB)
localparam BW_I_OPC = 0;  // 6 bits
localparam BW_I_PMASK = 6;  // 3 bits: L0, L1, Full; zero means unconditional
localparam BW_I_XSLOT = 9;  // 4 bits
localparam BW_I_XUSE = 13;  // 1 bit
localparam BW_I_RSVD = 14;  // 2 bits, must be zero
localparam BW_I_RA_BASE = 16;  // 13 bits
localparam BW_I_RA_LEN = 29;  // 13 bits, words, zero means none
localparam BW_I_RB_BASE = 42;
localparam BW_I_RB_LEN = 55;
localparam BW_I_W_BASE = 68;
localparam BW_I_W_LEN = 81;
localparam BW_I_NPIX = 94;  // 7 bits, 0 to 64
localparam BW_I_SEQF = 101;  // 1 bit: takes pixel sequence numbers
localparam BW_I_OPS = 102;  // 26 bits, op specific

// EXTENSION SLOT FIELDS
localparam BW_X_DRAM_BASE = 0;  // 40 bits
localparam BW_X_DRAM_BYTES = 40;  // 32 bits, zero means none
localparam BW_X_OPS = 72;  // 56 bits, op specific

// FENCE AND SET
localparam BW_I_FENCE_END = 102;
localparam BW_I_FENCE_FRAME = 103;
localparam BW_I_SET_SLOT = 6;  // 4 bits
localparam BW_I_SET_HALF = 10;  // 1 bit: 0 low 64, 1 high 64
localparam BW_I_SET_DATA = 64;  // 64 bits

// PATHS
localparam [1:0] BW_PATH_L0 = 2'd0;
localparam [1:0] BW_PATH_L1 = 2'd1;
localparam [1:0] BW_PATH_FULL = 2'd2;

// AXI RESPONSES
localparam [1:0] BW_RESP_OKAY = 2'b00;
localparam [1:0] BW_RESP_SLVERR = 2'b10;
localparam [1:0] BW_RESP_DECERR = 2'b11;

// SCRATCHPAD LANES
localparam BW_SPM_LANES = 15;
localparam BW_LANE_DMA = 0;
localparam BW_LANE_MX_A = 1;  // activations
localparam BW_LANE_MX_B = 2;  // weights
localparam BW_LANE_VEC = 3;  // first pixel reads
localparam BW_LANE_SMP = 4;  // 4 to 7, one per feature bank group
localparam BW_LANE_TILE = 8;
localparam BW_LANE_GGU = 9;  // 9 to 12, lane k reads words whose address ends in k
localparam BW_LANE_VEC_RB = 13;  // second pixel reads of the vector unit
localparam BW_LANE_VEC_WR = 14;  // vector unit results
localparam BW_SPM_RD_LAT = 4;  // accepted read to rsp_valid, cycles

// GAUSSIAN RECORD BUS (converted Gaussian, tile scheduler to writer)
localparam BW_GREC_POS = 0;  // 3 x FP32
localparam BW_GREC_COV = 96;  // 6 x FP32: s00 s01 s02 s11 s12 s22
localparam BW_GREC_OPA = 288;  // FP32
localparam BW_GREC_SH = 320;  // 48 x FP16, coefficient j at 320 + 16 j
localparam BW_GREC_W = 1088;

// GAUSSIAN WORK ITEM (tile scheduler to Gaussian unit)
localparam BW_GITEM_X = 0;  // 9 bits
localparam BW_GITEM_Y = 9;  // 9 bits
localparam BW_GITEM_DEPTH = 18;  // FP32
localparam BW_GITEM_ROW = 50;  // 13 bits, scratchpad word of the raw row
localparam BW_GITEM_PIX = 63;  // 17 bits, pixel-table slot, passed through
localparam BW_GITEM_W = 80;
localparam BW_PIX_W = 17;

// WRITER INPUT KINDS
localparam [1:0] BW_WR_RECORD = 2'd0;
localparam [1:0] BW_WR_ALIAS = 2'd1;
localparam [1:0] BW_WR_TILE_END = 2'd2;
localparam [1:0] BW_WR_FLUSH = 2'd3;

// PERFORMANCE EVENTS (2-bit increment each)
localparam BW_PERF_N = 14;
localparam BW_PERF_CYCLES = 0;
localparam BW_PERF_RETIRED = 1;
localparam BW_PERF_MX_ACTIVE = 2;
localparam BW_PERF_SMP_SLICES = 3;
localparam BW_PERF_GGU = 4;
localparam BW_PERF_DC_LOOKUPS = 5;
localparam BW_PERF_DC_HITS = 6;
localparam BW_PERF_AXI_RD = 7;
localparam BW_PERF_AXI_WR = 8;
localparam BW_PERF_STALLS = 9;
localparam BW_PERF_L0 = 10;
localparam BW_PERF_L1 = 11;
localparam BW_PERF_FULL = 12;
localparam BW_PERF_RECORDS = 13;

// BUILD OPTIONS
`ifdef BW_NO_DCACHE
localparam BW_HAS_DCACHE = 0;
`else
localparam BW_HAS_DCACHE = 1;
`endif
`ifdef BW_NO_SAES
localparam BW_HAS_SAES = 0;
`else
localparam BW_HAS_SAES = 1;
`endif
`ifdef BW_NO_SH23
localparam BW_HAS_SH23 = 0;
`else
localparam BW_HAS_SH23 = 1;
`endif
// verilator lint_on UNUSEDPARAM
