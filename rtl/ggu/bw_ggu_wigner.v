// Wigner-D matrix of one band over the 16 phases, in lanes sized to their entries.
module bw_ggu_wigner #(
    parameter BAND = 2
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire                                                     en,
    input  wire [                                              3:0] phase,
    input  wire [                                            368:0] r1,
    input  wire [                                           1024:0] prev,
    output reg  [((BAND == 2) ? 40 : 39)*(2*BAND+1)*(2*BAND+1)-1:0] matrix
);

  `include "bw_ggu_wigner.vh"

  localparam OW = (BAND == 2) ? 40 : 39;
  localparam LANES = (BAND == 2) ? BW_WIGNER2_LANES : BW_WIGNER3_LANES;
  localparam [31:0] PRODUCTS = (BAND == 2) ? {16'd0, BW_WIGNER2_PRODUCTS} : BW_WIGNER3_PRODUCTS;
  localparam [31:0] CONSTANTS = (BAND == 2) ? {16'd0, BW_WIGNER2_CONSTANTS} : BW_WIGNER3_CONSTANTS;

  wire [   LANES-1:0] valids;
  wire [ 6*LANES-1:0] indices;
  wire [OW*LANES-1:0] entries;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bw_ggu_wigner_lane #(
          .BAND     (BAND),
          .LANE     (lane),
          .PRODUCTS (PRODUCTS[8*lane+:8]),
          .CONSTANTS(CONSTANTS[8*lane+:8])
      ) u_lane (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (en),
          .phase(phase),
          .r1   (r1),
          .prev (prev),
          .valid(valids[lane]),
          .index(indices[6*lane+:6]),
          .entry(entries[OW*lane+:OW])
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
