// Extended-precision multiply-add: rnd48(a * b + c), a in FP32, b and c in E48.
module bw_ggu_efma (
    input  wire        [31:0] a,       // finite FP32
    input  wire               b_sign,
    input  wire signed [15:0] b_exp,   // weight of b_man bit 0
    input  wire        [47:0] b_man,   // normalized or zero
    input  wire               c_sign,
    input  wire signed [15:0] c_exp,
    input  wire        [47:0] c_man,
    output wire               y_sign,
    output reg signed  [15:0] y_exp,
    output reg         [47:0] y_man
);

  localparam WIN = 128;

  // PRODUCT
  wire        [     7:0] a_field = a[30:23];
  wire        [    23:0] a_man = {(a_field != 8'd0), a[22:0]};
  wire signed [    15:0] a_exp = $signed({8'd0, (a_field == 8'd0) ? 8'd1 : a_field}) - 16'sd150;
  wire        [    71:0] p_man = a_man * b_man;
  wire signed [    15:0] p_exp = a_exp + b_exp;
  wire                   p_sign = a[31] ^ b_sign;
  wire                   p_zero = ~|p_man;
  wire                   c_zero = ~|c_man;

  // ALIGNMENT WINDOW
  wire signed [    15:0] p_top = p_exp + 16'sd72;
  wire signed [    15:0] c_top = c_exp + 16'sd48;
  wire signed [    15:0] anchor = p_zero ? c_top : c_zero ? p_top : (p_top > c_top) ? p_top : c_top;
  wire signed [    15:0] window_lsb = anchor - WIN;
  wire signed [    15:0] p_shift = p_exp - window_lsb;
  wire signed [    15:0] c_shift = c_exp - window_lsb;

  reg         [ WIN-1:0] p_aligned;
  reg         [ WIN-1:0] c_aligned;
  reg         [WIN+71:0] spill;

  always @(*) begin
    p_aligned = {WIN{1'b0}};
    c_aligned = {WIN{1'b0}};
    spill = {(WIN + 72) {1'b0}};
    if (!p_zero) begin
      if (p_shift >= 0) begin
        p_aligned = {{(WIN - 72) {1'b0}}, p_man} << p_shift;
      end else if (p_shift > -72) begin
        spill = {p_man, {WIN{1'b0}}} >> (-p_shift);
        p_aligned = spill[WIN+71:72] | {{(WIN - 1) {1'b0}}, (|spill[71:0])};
      end else begin
        p_aligned = {{(WIN - 1) {1'b0}}, 1'b1};
      end
    end
    if (!c_zero) begin
      if (c_shift >= 0) begin
        c_aligned = {{(WIN - 48) {1'b0}}, c_man} << c_shift;
      end else if (c_shift > -48) begin
        spill = {24'd0, c_man, {WIN{1'b0}}} >> (-c_shift);
        c_aligned = spill[WIN+47:48] | {{(WIN - 1) {1'b0}}, (|spill[47:0])};
      end else begin
        c_aligned = {{(WIN - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // SIGNED SUM
  wire signed [WIN+1:0] p_term = p_sign ? -$signed(
      {2'b00, p_aligned}
  ) : $signed(
      {2'b00, p_aligned}
  );
  wire signed [WIN+1:0] c_term = c_sign ? -$signed(
      {2'b00, c_aligned}
  ) : $signed(
      {2'b00, c_aligned}
  );
  wire signed [WIN+1:0] sum = p_term + c_term;
  wire [WIN:0] magnitude = sum[WIN+1] ? -sum[WIN:0] : sum[WIN:0];

  assign y_sign = sum[WIN+1];

  // ROUND TO 48 BITS
  localparam CW = 8;
  wire [CW-1:0] zeros;

  bw_lzc #(
      .W(WIN + 1)
  ) u_lzc (
      .in   (magnitude),
      .count(zeros)
  );

  wire [CW-1:0] msb = WIN[CW-1:0] - zeros;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [ WIN:0] shifted;  // shift workspace, only its low bits are read
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [ WIN:0] mask;
  reg  [  48:0] rounded;
  reg           guard;
  reg           sticky;
  reg  [CW-1:0] drop;

  always @(*) begin
    y_man   = 48'd0;
    y_exp   = 16'sd0;
    shifted = {(WIN + 1) {1'b0}};
    mask    = {(WIN + 1) {1'b0}};
    rounded = 49'd0;
    guard   = 1'b0;
    sticky  = 1'b0;
    drop    = {CW{1'b0}};
    if (|magnitude) begin
      if (msb <= 47) begin
        shifted = magnitude << (47 - msb);
        y_man   = shifted[47:0];
        y_exp   = window_lsb - $signed({8'd0, 8'd47 - msb});
      end else begin
        drop    = msb - 47;
        shifted = magnitude >> drop;
        rounded = {1'b0, shifted[47:0]};
        shifted = magnitude >> (drop - 1);
        guard   = shifted[0];
        mask    = ({{WIN{1'b0}}, 1'b1} << (drop - 1)) - 1'b1;
        sticky  = |(magnitude & mask);
        rounded = rounded + {48'd0, guard & (sticky | rounded[0])};
        if (rounded[48]) begin
          y_man = rounded[48:1];
          y_exp = window_lsb + $signed({8'd0, drop}) + 16'sd1;
        end else begin
          y_man = rounded[47:0];
          y_exp = window_lsb + $signed({8'd0, drop});
        end
      end
    end
  end

endmodule
