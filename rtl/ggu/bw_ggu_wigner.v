// Wigner-D matrix of one band over the 16 phases, from products shared by the entries of a phase.
module bw_ggu_wigner #(
    parameter BAND = 2
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire                                                     en,
    input  wire [                                              3:0] phase,
    input  wire [                                            368:0] r1,
    input  wire [                                           1024:0] prev,
    output reg  [((BAND == 2) ? 40 : 39)*(2*BAND+1)*(2*BAND+1)-1:0] matrix,
    output wire [                                            245:0] pairs    // slots 0 to 2
);

  `include "bw_ggu_wigner.vh"

  localparam OW = (BAND == 2) ? 40 : 39;
  localparam LANES = (BAND == 2) ? BW_WIGNER2_LANES : BW_WIGNER3_LANES;
  localparam MULTS = (BAND == 2) ? BW_WIGNER2_MULTS : BW_WIGNER3_MULTS;
  localparam SLOTS = BW_WIGNER_SLOTS;
  localparam [31:0] CONSTANTS = (BAND == 2) ? {16'd0, BW_WIGNER2_CONSTANTS} : BW_WIGNER3_CONSTANTS;
  localparam [12*SLOTS-1:0] USES = (BAND == 2) ? {{(6 * SLOTS) {1'b0}}, BW_WIGNER2_USES} :
      BW_WIGNER3_USES;

  // OPERANDS OF THIS PHASE
  // The table is read one cycle ahead, as in the lanes, so that the operand
  // registers hold the products of the phase the entries issue in.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9*SLOTS-1:0] issue_operands;  // slots above MULTS are empty in band 2
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [9*MULTS-1:0] operands;  // {band 1 entry, band l - 1 entry} of each product

  bw_ggu_wigner_ops u_ops (
      .band3   (BAND == 3),
      .phase   (phase + 4'd1),
      .operands(issue_operands)
  );

  always @(posedge clk) begin
    if (en) operands <= issue_operands[9*MULTS-1:0];
  end

  // SHARED PRODUCTS
  wire [82*SLOTS-1:0] products;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_product
      if (slot < MULTS) begin : g_used
        wire [  8:0] code = operands[9*slot+:9];
        (* keep *)reg  [122:0] left;  // three copies, one per piece of right
        (* keep *)reg  [ 81:0] right;  // two copies, one per piece of left

        always @(posedge clk) begin
          if (en) begin
            left  <= {3{r1[41*code[8:5]+:41]}};
            right <= {2{prev[41*code[4:0]+:41]}};
          end
        end

        bw_ggu_mul #(
            .AW     (41),
            .BW     (41),
            .AP     (21),
            .BP     (14),
            .BCOPIES(2),
            .ACOPIES(3)
        ) u_mul (
            .clk(clk),
            .en (en),
            .a  (left),
            .b  (right),
            .y  (products[82*slot+:82])
        );
      end else begin : g_empty
        assign products[82*slot+:82] = 82'd0;
      end
    end
  endgenerate

  // In band 2, slots 0 to 2 of phases 0 to 5 hold the products that the
  // covariance needs, whether or not an entry of that phase uses them.
  assign pairs = products[245:0];

  // LANES
  wire [   LANES-1:0] valids;
  wire [ 6*LANES-1:0] indices;
  wire [OW*LANES-1:0] entries;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bw_ggu_wigner_lane #(
          .BAND     (BAND),
          .LANE     (lane),
          .CONSTANTS(CONSTANTS[8*lane+:8]),
          .SLOTS    (SLOTS),
          .USES     (USES[3*SLOTS*lane+:3*SLOTS])
      ) u_lane (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (en),
          .phase   (phase),
          .products(products),
          .valid   (valids[lane]),
          .index   (indices[6*lane+:6]),
          .entry   (entries[OW*lane+:OW])
      );
    end
  endgenerate

  integer l;

  always @(posedge clk) begin
    if (en) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (valids[l]) matrix[OW*indices[6*l+:6]+:OW] <= entries[OW*l+:OW];
      end
    end
  end

endmodule
