// FP32 to FP16 narrowing, nearest even.
module bw_fp32_to_fp16 (
    input  wire [31:0] a,
    output reg  [15:0] y
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  // TARGET EXPONENT
  wire               max_exp = &a[30:23];
  wire        [23:0] sig = {a[30:23] != 8'd0, a[22:0]};
  wire signed [ 9:0] half_exp = $signed({2'd0, a[30:23]}) - 10'sd112;
  wire               tiny = (half_exp < 10'sd1);
  wire signed [ 9:0] distance_full = 10'sd1 - half_exp;
  wire        [ 4:0] distance = (distance_full > 10'sd25) ? 5'd25 : distance_full[4:0];

  // ALIGN AND ROUND
  wire        [47:0] spread = {sig, 24'd0} >> (tiny ? distance : 5'd0);
  // The hidden bit is not part of the FP16 fraction.
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [23:0] aligned = spread[47:24];
  /* verilator lint_on UNUSEDSIGNAL */
  wire               sticky = (|aligned[11:0]) | (|spread[23:0]);
  wire               guard = aligned[12];
  wire        [ 9:0] fraction = aligned[22:13];
  wire        [ 4:0] exp_field = tiny ? 5'd0 : half_exp[4:0];
  wire               increment = guard & (sticky | fraction[0]);
  wire        [14:0] magnitude = {exp_field, fraction} + {14'd0, increment};

  always @(*) begin
    if (max_exp) y = (|a[22:0]) ? BW_FP16_QNAN : {a[31], 5'h1F, 10'd0};
    else if (!tiny && (half_exp >= 10'sd31)) y = {a[31], 5'h1F, 10'd0};
    else y = {a[31], magnitude};
  end

endmodule
