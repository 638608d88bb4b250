// Signed product over two cycles, from the partial products of operand pieces.
module bw_ggu_mul #(
    parameter AW = 41,  // operand bits, signed
    parameter BW = 41,
    parameter AP = 21,  // bits of a lower piece of a
    parameter BP = 14,  // bits of a lower piece of b
    parameter BCOPIES = 1,  // copies of b, each driving its share of the pieces of a
    parameter ACOPIES = 1  // copies of a, each driving its share of the pieces of b
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire [AW*ACOPIES-1:0] a,
    input  wire [BW*BCOPIES-1:0] b,
    output reg  [     AW+BW-1:0] y
);

  localparam NA = (AW + AP - 1) / AP;  // pieces of a, the top one signed
  localparam NB = (BW + BP - 1) / BP;
  localparam TOPA = AW - (NA - 1) * AP;  // bits of the top pieces
  localparam TOPB = BW - (NB - 1) * BP;
  localparam PAW = (TOPA > AP + 1) ? TOPA : AP + 1;  // every piece as a signed value
  localparam PBW = (TOPB > BP + 1) ? TOPB : BP + 1;
  localparam PW = AW + BW;

  // PIECES
  wire [PAW*NA*ACOPIES-1:0] a_pieces;
  wire [PBW*NB*BCOPIES-1:0] b_pieces;

  genvar i;
  genvar j;
  genvar c;
  generate
    for (c = 0; c < ACOPIES; c = c + 1) begin : g_a_copy
      for (i = 0; i < NA; i = i + 1) begin : g_a
        if (i == NA - 1) begin : g_top
          assign a_pieces[PAW*(NA*c+i)+:PAW] = {
            {(PAW - TOPA) {a[AW*c+AW-1]}}, a[AW*c+AW-1:AW*c+AP*i]
          };
        end else begin : g_low
          assign a_pieces[PAW*(NA*c+i)+:PAW] = {{(PAW - AP) {1'b0}}, a[AW*c+AP*i+:AP]};
        end
      end
    end
    for (c = 0; c < BCOPIES; c = c + 1) begin : g_copy
      for (j = 0; j < NB; j = j + 1) begin : g_b
        if (j == NB - 1) begin : g_top
          assign b_pieces[PBW*(NB*c+j)+:PBW] = {
            {(PBW - TOPB) {b[BW*c+BW-1]}}, b[BW*c+BW-1:BW*c+BP*j]
          };
        end else begin : g_low
          assign b_pieces[PBW*(NB*c+j)+:PBW] = {{(PBW - BP) {1'b0}}, b[BW*c+BP*j+:BP]};
        end
      end
    end
  endgenerate

  // PARTIAL PRODUCTS
  reg [(PAW+PBW)*NA*NB-1:0] partials;
  integer p;
  integer q;

  always @(posedge clk) begin
    if (en) begin
      for (p = 0; p < NA; p = p + 1) begin
        for (q = 0; q < NB; q = q + 1) begin
          partials[(PAW+PBW)*(NB*p+q)+:(PAW+PBW)] <=
              $signed(a_pieces[PAW*(NA*((q*ACOPIES)/NB)+p)+:PAW]) *
              $signed(b_pieces[PBW*(NB*((p*BCOPIES)/NA)+q)+:PBW]);
        end
      end
    end
  end

  // SUM
  // The shifted partial products are reduced by a 3:2 tree and added by a prefix tree, both
  // written out, because the plain sum missed the clock in the 32-pipeline unit while the
  // pipeline alone met it.
  localparam ROWS = NA * NB;

  wire [ROWS*PW-1:0] rows;
  wire [PW-1:0] row_sum;
  wire [PW-1:0] row_carry;
  wire [PW-1:0] sum;

  genvar r;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire [PW-1:0] term = {
        {(PW - PAW - PBW) {partials[(PAW+PBW)*r+PAW+PBW-1]}}, partials[(PAW+PBW)*r+:(PAW+PBW)]
      };
      assign rows[PW*r+:PW] = term << (AP * (r / NB) + BP * (r % NB));
    end
  endgenerate

  bw_csa_tree #(
      .N(ROWS),
      .W(PW)
  ) u_tree (
      .rows (rows),
      .sum  (row_sum),
      .carry(row_carry)
  );

  bw_prefix_add #(
      .W(PW)
  ) u_add (
      .a  (row_sum),
      .b  (row_carry),
      .sum(sum)
  );

  always @(posedge clk) begin
    if (en) y <= sum;
  end

endmodule
