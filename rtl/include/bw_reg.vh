// Register word addresses (byte offset / 4) and identification values.
// Every module includes the whole file and reads only some of its fields.
// verilator lint_off UNUSEDPARAM

localparam [9:0] BW_REG_ID = 10'h000;
localparam [9:0] BW_REG_VERSION = 10'h001;
localparam [9:0] BW_REG_BUILD = 10'h002;
localparam [9:0] BW_REG_CTRL = 10'h004;
localparam [9:0] BW_REG_STATUS = 10'h005;
localparam [9:0] BW_REG_FAULT_INDEX = 10'h006;
localparam [9:0] BW_REG_IRQ_ENABLE = 10'h007;
localparam [9:0] BW_REG_IRQ_STATUS = 10'h008;
localparam [9:0] BW_REG_RING_BASE_LO = 10'h00C;
localparam [9:0] BW_REG_RING_BASE_HI = 10'h00D;
localparam [9:0] BW_REG_RING_SIZE = 10'h00E;
localparam [9:0] BW_REG_RING_HEAD = 10'h00F;
localparam [9:0] BW_REG_RING_TAIL = 10'h010;
localparam [9:0] BW_REG_PERF = 10'h020;  // 14 counters
localparam [9:0] BW_REG_JOB = 10'h040;  // first job register

localparam [31:0] BW_REG_ID_VALUE = 32'h4257_3347;
localparam [31:0] BW_REG_VERSION_VALUE = 32'h0001_0000;
localparam BW_REG_JOB_WORDS = 91;  // job registers in the shadow bank
// verilator lint_on UNUSEDPARAM
