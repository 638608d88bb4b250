// MAC array fields: CONV and GEMM instruction bits and the decoded operation bus.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

// CONV INSTRUCTION
localparam BW_MX_C_MODE = 102;  // 2 bits: INT8, deconvolution
localparam BW_MX_C_KSIZE = 104;  // 3 bits
localparam BW_MX_C_STRIDE2 = 107;
localparam BW_MX_C_PAD = 108;  // 2 bits
localparam BW_MX_C_CINW = 110;  // 3 bits
localparam BW_MX_C_COUTW = 113;  // 3 bits
localparam BW_MX_C_SB = 116;
localparam BW_MX_C_RELU = 117;
localparam BW_MX_C_RING = 118;  // 4 bits
localparam BW_MX_C_WRING = 122;  // 4 bits
localparam BW_MX_C_WSYNC = 126;  // weight ring with load handshake
localparam BW_MX_C_WCOLD = 127;  // ring starts empty, first chunks by ring loads
localparam BW_MX_X_INW = 128 + 72;  // extension bits, in the 256-bit descriptor
localparam BW_MX_X_INH = 128 + 80;
localparam BW_MX_X_OX0 = 128 + 88;
localparam BW_MX_X_OY0 = 128 + 96;
localparam BW_MX_X_OTW = 128 + 104;
localparam BW_MX_X_OTH = 128 + 112;
localparam BW_MX_X_WFIRST = 128 + 120;  // 2 bits, ring quarter of the first weight word
localparam BW_MX_X_RSVD = 128 + 122;  // 6 bits

// GEMM INSTRUCTION
localparam BW_MX_G_MODE = 102;  // 2 bits: 0 plain, 1 A transposed, 2 B transposed
localparam BW_MX_G_INT8 = 104;
localparam BW_MX_G_SB = 105;
localparam BW_MX_G_RELU = 106;
localparam BW_MX_G_KW = 107;  // 4 bits
localparam BW_MX_G_NW = 111;  // 4 bits
localparam BW_MX_G_MM = 115;  // 12 bits
localparam BW_MX_G_RSVD = 127;
localparam BW_MX_A_CTX = 128 + 0;  // attention fields, in the parameter slot
localparam BW_MX_A_HEADS = 128 + 1;  // 3 bits
localparam BW_MX_A_TAIL = 128 + 4;  // 6 bits
localparam BW_MX_A_ASTR = 128 + 10;  // 13 bits each
localparam BW_MX_A_BSTR = 128 + 23;
localparam BW_MX_A_WSTR = 128 + 36;
localparam BW_MX_A_RSVD = 128 + 49;  // 79 bits

// DECODED OPERATION BUS
localparam BW_MX_F_GEMM = 0;
localparam BW_MX_F_INT8 = 1;
localparam BW_MX_F_AT = 2;
localparam BW_MX_F_BT = 3;
localparam BW_MX_F_SB = 4;
localparam BW_MX_F_RELU = 5;
localparam BW_MX_F_K = 6;  // 3 bits, kernel side
localparam BW_MX_F_S2 = 9;
localparam BW_MX_F_PAD = 10;  // 2 bits
localparam BW_MX_F_RING = 12;  // 4 bits
localparam BW_MX_F_CW = 16;  // 5 bits, input words per pixel (GEMM: K words)
localparam BW_MX_F_OW = 21;  // 5 bits, output words per pixel (GEMM: N words)
localparam BW_MX_F_IW = 26;  // 9 bits
localparam BW_MX_F_IH = 35;  // 9 bits
localparam BW_MX_F_OX0 = 44;  // 8 bits
localparam BW_MX_F_OY0 = 52;  // 8 bits
localparam BW_MX_F_TW = 60;  // 9 bits
localparam BW_MX_F_NPO = 69;  // 17 bits, output pixels (GEMM: M)
localparam BW_MX_F_NB = 86;  // 12 bits, pixel blocks per output channel group
localparam BW_MX_F_NG = 98;  // 9 bits, input groups per pass
localparam BW_MX_F_MWD = 107;  // 8 bits, A-transposed words per K row
localparam BW_MX_F_RA_BASE = 115;  // 13 bits each
localparam BW_MX_F_RA_LEN = 128;
localparam BW_MX_F_RB_BASE = 141;
localparam BW_MX_F_RB_LEN = 154;
localparam BW_MX_F_W_BASE = 167;
localparam BW_MX_F_W_LEN = 180;
localparam BW_MX_F_WRING = 193;  // 4 bits
localparam BW_MX_F_SCORE = 197;  // attention scores
localparam BW_MX_F_CTX = 198;  // attention context
localparam BW_MX_F_TAIL = 199;  // 6 bits, elements in the last word of the sequence
localparam BW_MX_F_DC = 205;  // deconvolution, one output row of one parity class
localparam BW_MX_F_XB = 206;  // 9 bits, input x of the row's first pixel at kernel column kx0
localparam BW_MX_F_YB = 215;  // 9 bits, input y of the row at kernel row ky0
localparam BW_MX_F_KXN = 224;  // 3 bits, kernel columns walked
localparam BW_MX_F_KYN = 227;  // 3 bits, kernel rows walked
localparam BW_MX_F_KX0 = 230;  // first kernel column of a deconvolution class
localparam BW_MX_F_KY0 = 231;
localparam BW_MX_F_WSYNC = 232;
localparam BW_MX_F_WFIRST = 233;  // 2 bits
localparam BW_MX_CFG_W = 235;

// WEIGHT RING HANDSHAKE
localparam BW_MX_RSLOTS = 4;  // ring slots, a quarter of the ring each
localparam BW_MX_WSYNC_MIN = 4;  // smallest WRING with the handshake, 32-word slots

// ARRAY
localparam BW_MX_SLOTS = 4;  // interleaved accumulations per element
localparam BW_MX_QUADS = 32;  // pair indices per input group
localparam [15:0] BW_MX_ACT_BUBBLE = 16'h0000;  // +0
localparam [15:0] BW_MX_WGT_BUBBLE = 16'h8000;  // -0, so a bubble adds -0 and leaves any sum unchanged
localparam [31:0] BW_MX_ONE = 32'h3F80_0000;
localparam [31:0] BW_MX_NEG_ZERO = 32'h8000_0000;
// verilator lint_on UNUSEDPARAM
