// Reciprocal of the squared norm: an FP32 seed and one Newton step in split products.
module bw_ggu_norm (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire [ 3:0] phase,
    input  wire [83:0] norm,        // count of 2^-48, from phase 2
    output wire [ 3:0] seed_valid,  // the seed goes to the shared reciprocal, four copies
    output wire [31:0] seed_a,
    input  wire [31:0] seed_y,      // its result a reciprocal latency later
    output reg  [ 6:0] lead,        // floor(log2 norm)
    output wire [47:0] rho          // about 2^94 / N, from five cycles after the seed returns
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
  reg  [47:0] big_n;
  reg  [24:0] seed;
  reg  [48:0] step;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [74:0] product;  // below 2^73
  wire [75:0] refined;  // below 2^72
  wire [72:0] two = {1'b1, 72'd0};
  wire [72:0] error = two - product[72:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // The seed slot is decoded a phase ahead, because it selects the operand of
  // the shared reciprocal, and each copy drives eight bits of that select. The
  // phase advances only with en.
  (* keep *)reg  [ 3:0] seed_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seed_slot <= 4'd0;
    else if (en) seed_slot <= {4{phase == SEED_PHASE - 4'd1}};
  end

  assign seed_valid = seed_slot;
  assign seed_a = {1'b0, 8'd127, big_n[46:24]};

  bw_ggu_mul #(
      .AW(49),
      .BW(26),
      .AP(17),
      .BP(13)
  ) u_product (
      .clk(clk),
      .en (en),
      .a  ({1'b0, big_n}),
      .b  ({1'b0, seed}),
      .y  (product)
  );

  bw_ggu_mul #(
      .AW(26),
      .BW(50),
      .AP(13),
      .BP(17)
  ) u_refined (
      .clk(clk),
      .en (en),
      .a  ({1'b0, seed}),
      .b  ({1'b0, step}),
      .y  (refined)
  );

  assign rho = refined[71:24];

  always @(posedge clk) begin
    if (en) begin
      if (phase == 4'd2) begin
        big_n <= justified[83:36];
        lead  <= top;
      end
      if (phase == SEED_DONE)
        seed <= (seed_y == 32'h3F80_0000) ? 25'h100_0000 : {2'b01, seed_y[22:0]};
      if (phase == SEED_DONE + 4'd3) step <= error[72:24];
    end
  end

endmodule
