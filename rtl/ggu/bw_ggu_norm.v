// Reciprocal of the squared norm: an FP32 seed and one Newton step on the multiplier of B.
module bw_ggu_norm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire [ 3:0] phase,
    input  wire [83:0] norm,         // count of 2^-48, from phase 2
    output wire [ 3:0] seed_valid,   // the seed goes to the shared reciprocal, four copies
    output wire [31:0] seed_a,
    input  wire [31:0] seed_y,       // its result a reciprocal latency later
    output reg  [ 6:0] lead,         // floor(log2 norm)
    output reg  [ 1:0] newton_load,  // the operands of the first and the second product load
    output reg  [47:0] big_n,        // first product N seed
    output reg  [24:0] seed,
    input  wire [72:0] product,      // N seed, in the phase of the second load
    output wire [48:0] step          // second product seed step
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  localparam [3:0] SEED_PHASE = 4'd3;
  localparam [3:0] SEED_DONE = SEED_PHASE + BW_FP32_RECIP_LAT;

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
  // Both products run on the multiplier of B in bw_ggu_local, which issues
  // nothing for B after phase 10. The first issues two phases after the seed
  // returns, and the second as its product comes back, three phases later. The
  // loads are decoded a phase ahead, as the seed slot is.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [72:0] two = {1'b1, 72'd0};
  wire [72:0] error = two - product;
  /* verilator lint_on UNUSEDSIGNAL */

  assign step = error[72:24];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) newton_load <= 2'd0;
    else if (en) newton_load <= {phase == SEED_DONE + 4'd3, phase == SEED_DONE};
  end

  // The seed slot is decoded a phase ahead, because it selects the operand of
  // the shared reciprocal, and each copy drives eight bits of that select. The
  // phase advances only with en.
  (* keep *) reg [3:0] seed_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_slot <= 4'd0;
    else if (en) seed_slot <= {4{phase == SEED_PHASE - 4'd1}};
  end

  assign seed_valid = seed_slot;
  assign seed_a = {1'b0, 8'd127, big_n[46:24]};

  always @(posedge clk) begin
    if (en) begin
      if (phase == 4'd2) begin
        big_n <= justified[83:36];
        lead  <= top;
      end
      if (phase == SEED_DONE)
        seed <= (seed_y == 32'h3F80_0000) ? 25'h100_0000 : {2'b01, seed_y[22:0]};
    end
  end

endmodule
