// World rotation R = G B in Q39, one entry a cycle.
module bw_ggu_rot (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [368:0] view,       // G, Q39 row major
    input  wire [368:0] local_rot,  // B, Q39 row major
    output reg  [368:0] world       // R, Q39 row major
);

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

  wire        [ 3:0] first = {2'b00, row} * 4'd3;
  wire        [ 3:0] entry_index = first + {2'b00, col};
  wire        [ 3:0] second = first + 4'd1;
  wire        [ 3:0] third = first + 4'd2;
  wire        [ 3:0] down0 = {2'b00, col};
  wire        [ 3:0] down1 = down0 + 4'd3;
  wire        [ 3:0] down2 = down0 + 4'd6;
  wire signed [40:0] g0 = view[41*first+:41];
  wire signed [40:0] g1 = view[41*second+:41];
  wire signed [40:0] g2 = view[41*third+:41];
  wire signed [40:0] b0 = local_rot[41*down0+:41];
  wire signed [40:0] b1 = local_rot[41*down1+:41];
  wire signed [40:0] b2 = local_rot[41*down2+:41];
  wire signed [83:0] sum = g0 * b0 + g1 * b1 + g2 * b2;
  wire        [40:0] entry;

  bw_ggu_rnd_fix #(
      .W    (84),
      .SHIFT(39),
      .OW   (41)
  ) u_round (
      .value(sum),
      .y    (entry)
  );

  always @(posedge clk) begin
    if (en && phase < 4'd9) world[41*entry_index+:41] <= entry;
  end

endmodule
