// Floating-point pipeline latencies, in cycles from in_valid to out_valid.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

localparam BW_FP32_ADD_LAT = 4;
localparam BW_FP32_MUL_LAT = 4;
localparam BW_FP16_MAC_LAT = 3;  // exact FP16 product plus FP32, one rounding
localparam BW_INT32_TO_FP32_LAT = 2;
localparam BW_FP32_RECIP_LAT = 6;
localparam BW_FP32_RSQRT_LAT = 8;
localparam BW_FP32_EXP_LAT = 9;
localparam BW_FP32_FMA_LAT = 4;  // fused a * b + c, one rounding

// CANONICAL VALUES
localparam [31:0] BW_FP32_QNAN = 32'h7FC0_0000;
localparam [15:0] BW_FP16_QNAN = 16'h7E00;
// verilator lint_on UNUSEDPARAM
