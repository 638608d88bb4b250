// Normalised rotation B = Q rho in Q39, one entry a cycle over five cycles each.
module bw_ggu_local (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [859:0] products,        // ww xx yy zz xy xz yz wx wy wz, magnitudes
    input  wire [  5:0] signs,           // of xy xz yz wx wy wz
    input  wire [  6:0] lead,
    input  wire [  1:0] newton_load,     // Newton step of the Gaussian in stage 1
    input  wire [ 47:0] newton_n,
    input  wire [ 24:0] newton_seed,
    input  wire [ 48:0] newton_step,
    output wire [ 72:0] newton_product,
    output reg  [368:0] local_rot        // 9 x Q39
);

  localparam [3:0] ENTRIES = 4'd9;
  localparam [3:0] LATENCY = 4'd4;  // form, justified form and two product cycles

  // QUADRATIC FORM OF THIS PHASE
  // One adder serves the nine forms: a diagonal form is ww plus or minus the
  // other three squares, and the others are twice a sum or difference of two
  // products. A negative operand is inverted with a carry in.
  wire [85:0] ww = products[0*86+:86];
  wire [85:0] xx = products[1*86+:86];
  wire [85:0] yy = products[2*86+:86];
  wire [85:0] zz = products[3*86+:86];
  wire [85:0] xy = products[4*86+:86];
  wire [85:0] xz = products[5*86+:86];
  wire [85:0] yz = products[6*86+:86];
  wire [85:0] wx = products[7*86+:86];
  wire [85:0] wy = products[8*86+:86];
  wire [85:0] wz = products[9*86+:86];
  wire s_xy = signs[0];
  wire s_xz = signs[1];
  wire s_yz = signs[2];
  wire s_wx = signs[3];
  wire s_wy = signs[4];
  wire s_wz = signs[5];

  // The selection runs on a copy of the phase counter, so that the counter
  // itself drives no operand multiplexer.
  reg [3:0] step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) step <= 4'd0;
    else if (en) step <= phase + 4'd1;
  end

  reg [85:0] first;
  reg [85:0] second;
  reg [85:0] third;
  reg [85:0] fourth;
  reg [ 3:0] minus;  // of each operand
  reg        twice;

  always @(*) begin
    first  = ww;
    second = xx;
    third  = yy;
    fourth = zz;
    minus  = 4'b1100;
    twice  = 1'b0;
    case (step)
      4'd1:
      {first, second, third, fourth, minus, twice} = {xy, wz, 172'd0, 2'b00, ~s_wz, s_xy, 1'b1};
      4'd2:
      {first, second, third, fourth, minus, twice} = {xz, wy, 172'd0, 2'b00, s_wy, s_xz, 1'b1};
      4'd3:
      {first, second, third, fourth, minus, twice} = {xy, wz, 172'd0, 2'b00, s_wz, s_xy, 1'b1};
      4'd4: minus = 4'b1010;
      4'd5:
      {first, second, third, fourth, minus, twice} = {yz, wx, 172'd0, 2'b00, ~s_wx, s_yz, 1'b1};
      4'd6:
      {first, second, third, fourth, minus, twice} = {xz, wy, 172'd0, 2'b00, ~s_wy, s_xz, 1'b1};
      4'd7:
      {first, second, third, fourth, minus, twice} = {yz, wx, 172'd0, 2'b00, s_wx, s_yz, 1'b1};
      4'd8: minus = 4'b0110;
      default: ;
    endcase
  end

  wire [2:0] carry = {2'b00, minus[0]} + {2'b00, minus[1]} + {2'b00, minus[2]} + {2'b00, minus[3]};
  wire [85:0] sum = (first ^ {86{minus[0]}}) + (second ^ {86{minus[1]}}) +
      (third ^ {86{minus[2]}}) + (fourth ^ {86{minus[3]}}) + {83'd0, carry};
  reg [85:0] form;

  always @(posedge clk) begin
    if (en) form <= twice ? {sum[84:0], 1'b0} : sum;
  end

  // JUSTIFIED FORM
  // |form| <= norm < 2^(lead + 1), so the left shift cannot overflow
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [85:0] justified = $signed(form) <<< (7'd83 - lead);
  /* verilator lint_on UNUSEDSIGNAL */

  // The multiplier also runs the two Newton products of the next Gaussian's
  // reciprocal norm after the last entry, and the second of them returns rho
  // in phase 0, when that Gaussian has entered this stage.
  reg         [49:0] scaled;
  reg         [48:0] factor;
  reg         [47:0] rho;
  wire        [98:0] product;

  always @(posedge clk) begin
    if (en) begin
      case (1'b1)
        newton_load[0]: begin
          scaled <= {2'b00, newton_n};
          factor <= {24'd0, newton_seed};
        end
        newton_load[1]: begin
          scaled <= {1'b0, newton_step};
          factor <= {24'd0, newton_seed};
        end
        default: begin
          scaled <= justified[85:36];
          factor <= {1'b0, rho};
        end
      endcase
      if (phase == 4'd0) rho <= product[71:24];
    end
  end

  assign newton_product = product[72:0];

  // PRODUCT AND ROUNDING
  wire [40:0] entry;

  bw_ggu_mul #(
      .AW(50),
      .BW(49),
      .AP(17),
      .BP(17)
  ) u_mul (
      .clk(clk),
      .en (en),
      .a  (scaled),
      .b  (factor),
      .y  (product)
  );

  bw_ggu_rnd_fix #(
      .W    (99),
      .SHIFT(55),
      .OW   (41)
  ) u_round (
      .value(product),
      .y    (entry)
  );

  wire [3:0] done = phase - LATENCY;

  always @(posedge clk) begin
    if (en && phase >= LATENCY && done < ENTRIES) local_rot[41*done+:41] <= entry;
  end

endmodule
