// World rotation R = G B in Q39, one entry a cycle over five cycles each.
module bw_ggu_rot (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [368:0] view,       // G, Q39 row major
    input  wire [368:0] local_rot,  // B, Q39 row major
    output reg  [368:0] world       // R, Q39 row major
);

  localparam [3:0] ENTRIES = 4'd9;
  localparam [3:0] LATENCY = 4'd4;  // operands, two product cycles, sum

  // OPERANDS OF THIS PHASE
  reg [1:0] row;
  reg [1:0] col;

  always @(*) begin
    case (phase)
      4'd0, 4'd1, 4'd2: row = 2'd0;
      4'd3, 4'd4, 4'd5: row = 2'd1;
      default: row = 2'd2;
    endcase
    case (phase)
      4'd0, 4'd3, 4'd6: col = 2'd0;
      4'd1, 4'd4, 4'd7: col = 2'd1;
      default: col = 2'd2;
    endcase
  end

  wire [  3:0] first = {2'b00, row} * 4'd3;
  wire [  3:0] second = first + 4'd1;
  wire [  3:0] third = first + 4'd2;
  wire [  3:0] down0 = {2'b00, col};
  wire [  3:0] down1 = down0 + 4'd3;
  wire [  3:0] down2 = down0 + 4'd6;

  // Each piece of g takes its own copy of b, and each piece of b its own copy
  // of g.
  (* keep *)reg  [122:0] g                           [0:2];
  (* keep *)reg  [ 81:0] b                           [0:2];

  always @(posedge clk) begin
    if (en) begin
      g[0] <= {3{view[41*first+:41]}};
      g[1] <= {3{view[41*second+:41]}};
      g[2] <= {3{view[41*third+:41]}};
      b[0] <= {2{local_rot[41*down0+:41]}};
      b[1] <= {2{local_rot[41*down1+:41]}};
      b[2] <= {2{local_rot[41*down2+:41]}};
    end
  end

  // PRODUCTS AND SUM
  wire [81:0] product[0:2];

  genvar t;
  generate
    for (t = 0; t < 3; t = t + 1) begin : g_product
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
          .a  (g[t]),
          .b  (b[t]),
          .y  (product[t])
      );
    end
  endgenerate

  reg [83:0] sum;

  always @(posedge clk) begin
    if (en) begin
      sum <= {{2{product[0][81]}}, product[0]} + {{2{product[1][81]}}, product[1]} +
          {{2{product[2][81]}}, product[2]};
    end
  end

  // ROUNDING
  wire [40:0] entry;

  bw_ggu_rnd_fix #(
      .W    (84),
      .SHIFT(39),
      .OW   (41)
  ) u_round (
      .value(sum),
      .y    (entry)
  );

  wire [3:0] done = phase - LATENCY;

  always @(posedge clk) begin
    if (en && phase >= LATENCY && done < ENTRIES) world[41*done+:41] <= entry;
  end

endmodule
