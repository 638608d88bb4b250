// Rounds a normalized E48 value to FP32 over two cycles, nearest even.
module bw_ggu_e48_round (
    input  wire        clk,
    input  wire        load,  // takes w into the alignment registers
    input  wire [64:0] w,     // {sign, exp, man48}, normalized or zero
    output wire [31:0] value  // from the cycle after load
);

  // ALIGNMENT
  // w is normalized, so the alignment to the FP32 grid needs no leading-zero
  // count.
  wire               w_sign = w[64];
  wire signed [15:0] w_exp = w[63:48];
  wire        [47:0] w_man = w[47:0];
  wire signed [17:0] lsb = {{2{w_exp[15]}}, w_exp};
  wire signed [17:0] msb = lsb + 18'sd47;
  wire signed [17:0] target = (msb < -18'sd126) ? -18'sd126 : msb;
  wire signed [17:0] drop = target - 18'sd23 - lsb;  // 24 for a normal result
  wire signed [17:0] biased = target + 18'sd127;

  /* verilator lint_off UNUSEDSIGNAL */
  reg         [71:0] shifted;  // shift workspace, only its middle bits are read
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [47:0] mask;
  reg         [23:0] kept;
  reg                guard;
  reg                sticky;

  always @(*) begin
    shifted = 72'd0;
    mask    = 48'd0;
    kept    = 24'd0;
    guard   = 1'b0;
    sticky  = 1'b0;
    if (drop > 18'sd48) begin
      sticky = |w_man;
    end else begin
      shifted = {w_man, 24'd0} >> drop[5:0];
      kept    = shifted[47:24];
      guard   = shifted[23];
      mask    = {48{1'b1}} >> (7'd49 - {1'b0, drop[5:0]});
      sticky  = |(w_man & mask);
    end
  end

  reg        align_sign;
  reg        align_zero;
  reg        align_overflow;
  reg [ 7:0] align_field;
  reg [22:0] align_kept;
  reg        align_guard;
  reg        align_sticky;

  always @(posedge clk) begin
    if (load) begin
      align_sign     <= w_sign;
      align_zero     <= ~|w_man;
      align_overflow <= (biased >= 18'sd255);
      align_field    <= kept[23] ? biased[7:0] : 8'd0;
      align_kept     <= kept[22:0];
      align_guard    <= guard;
      align_sticky   <= sticky;
    end
  end

  // INCREMENT
  wire round_up = align_guard & (align_sticky | align_kept[0]);
  wire [30:0] rounded = {align_field, align_kept} + {30'd0, round_up};

  assign value = align_zero ? 32'd0 : align_overflow ? {align_sign, 8'hFF, 23'd0} :
      {align_sign, rounded};

endmodule
