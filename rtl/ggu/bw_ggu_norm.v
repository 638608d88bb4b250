// Reciprocal of the squared norm: an FP32 seed and one Newton step within a stage.
module bw_ggu_norm (
    input  wire        clk,
    input  wire        en,
    input  wire [ 3:0] phase,
    input  wire [83:0] norm,    // count of 2^-48
    output wire [31:0] seed_a,  // to the shared reciprocal in phase 1
    input  wire [31:0] seed_y,  // its result a reciprocal latency later
    output reg  [ 6:0] lead,    // floor(log2 norm)
    output reg  [47:0] rho      // about 2^94 / N
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  localparam [3:0] SEED_DONE = 1 + BW_FP32_RECIP_LAT;

  // LEADING ONE
  reg [6:0] top;
  integer k;

  always @(*) begin
    top = 7'd0;
    for (k = 0; k < 84; k = k + 1) begin
      if (norm[k]) top = k[6:0];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [83:0] justified = norm << (7'd83 - top);  // N is the top 48 bits
  /* verilator lint_on UNUSEDSIGNAL */

  // NEWTON STEP
  reg  [47:0] big_n;
  reg  [24:0] seed;
  reg  [72:0] product;
  reg  [48:0] step;

  wire [72:0] two = {1'b1, 72'd0};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [72:0] error = two - product;
  wire [73:0] refined = seed * step;  // below 2^72
  /* verilator lint_on UNUSEDSIGNAL */

  assign seed_a = {1'b0, 8'd127, big_n[46:24]};

  always @(posedge clk) begin
    if (en) begin
      if (phase == 4'd0) begin
        big_n <= justified[83:36];
        lead  <= top;
      end
      if (phase == SEED_DONE)
        seed <= (seed_y == 32'h3F80_0000) ? 25'h100_0000 : {2'b01, seed_y[22:0]};
      if (phase == SEED_DONE + 4'd1) product <= big_n * seed;
      if (phase == SEED_DONE + 4'd2) step <= error[72:24];
      if (phase == SEED_DONE + 4'd3) rho <= refined[71:24];
    end
  end

endmodule
