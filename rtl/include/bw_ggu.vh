// Latencies of the extended-precision position chain, in cycles of the phase counter.
// verilator lint_off UNUSEDPARAM

// An operand issued in phase t has its rounded result in the consumer register
// at the end of phase t + BW_GGU_EFMA_LAT - 1.
localparam BW_GGU_EFMA_LAT = 5;

// bw_ggu_backproj runs phases 0 to BW_GGU_BACKPROJ_LAST and bw_ggu_extrinsic
// phases 0 to BW_GGU_EXTRINSIC_LAST. The position is held from the cycle after
// the last extrinsic phase.
localparam [3:0] BW_GGU_BACKPROJ_LAST = 3 * BW_GGU_EFMA_LAT;
localparam [3:0] BW_GGU_EXTRINSIC_LAST = 2 * BW_GGU_EFMA_LAT + 3;

// verilator lint_on UNUSEDPARAM
