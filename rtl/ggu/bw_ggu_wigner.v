// Wigner-D matrix of one band, LANES entries a cycle.
module bw_ggu_wigner #(
    parameter BAND  = 2,
    parameter LANES = 2
) (
    input  wire                                clk,
    input  wire                                en,
    input  wire [                         3:0] phase,
    input  wire [                       431:0] r1,
    input  wire [                      1199:0] prev,
    output reg  [48*(2*BAND+1)*(2*BAND+1)-1:0] matrix
);

  localparam ENTRIES = (2 * BAND + 1) * (2 * BAND + 1);

  wire [48*LANES-1:0] entries;
  wire [ 8*LANES-1:0] indices;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      assign indices[8*lane+:8] = {4'd0, phase} * LANES + lane;

      bw_ggu_wigner_lane u_lane (
          .band3(BAND == 3),
          .index(indices[8*lane+:6]),
          .r1   (r1),
          .prev (prev),
          .entry(entries[48*lane+:48])
      );
    end
  endgenerate

  integer l;

  always @(posedge clk) begin
    if (en) begin
      for (l = 0; l < LANES; l = l + 1) begin
        if (indices[8*l+:8] < ENTRIES) matrix[48*indices[8*l+:8]+:48] <= entries[48*l+:48];
      end
    end
  end

endmodule
