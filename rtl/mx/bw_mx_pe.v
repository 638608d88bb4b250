// Processing element: FP16 or INT8 multiply-accumulate looping over four interleaved sums.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_mx_pe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        int8,
    input  wire [15:0] a,
    input  wire [15:0] b,
    input  wire        first,      // the next operands start this slot's sum from zero
    input  wire        cap_valid,
    input  wire [ 1:0] cap_slot,
    input  wire        shift,
    input  wire [32:0] shift_in,   // sum and its pending rounding increment
    output wire [32:0] shift_out
);

  // OPERAND REGISTERS
  // The edge registers of the array drive a whole row or column, so each element takes its
  // operands into its own registers first and the multiplier starts from there. They are kept,
  // because synthesis would otherwise join the equal registers of a row into one driver.
  (* keep *) reg [15:0] a_q;
  (* keep *) reg [15:0] b_q;
  (* keep *) reg first_q;

  always @(posedge clk) begin
    a_q <= a;
    b_q <= b;
    first_q <= first;
  end

  // ACCUMULATION LOOP
  // The FP16 sum goes round the loop truncated, with its rounding increment beside it. The next
  // multiply-add takes the increment in, and the drain makes it on the way out, so the values
  // are those of a sum rounded at every step. The loop register is cleared a cycle ahead of a
  // slot's first operands, so no select stands in front of the multiply-add's first stage.
  reg  [31:0] loop_sum;
  reg         loop_up;
  wire [31:0] c_in = loop_sum;
  wire        c_up = loop_up;
  wire [31:0] fp_sum;
  wire        fp_up;

  bw_fp16_mac_core #(
      .DEFER_ROUND(1)
  ) u_mac (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a_q),
      .b(b_q),
      .c(c_in),
      .c_up(c_up),
      .out_valid(),
      .y(fp_sum),
      .y_up(fp_up)
  );

  // INT8 PAIR PATH, SAME LATENCY AS THE FP16 MAC
  reg signed [15:0] int_lo_s1;
  reg signed [15:0] int_hi_s1;
  reg [31:0] int_c_s1;
  reg signed [16:0] int_pair_s2;
  reg [31:0] int_c_s2;
  reg [31:0] int_sum_s3;

  always @(posedge clk) begin
    int_lo_s1 <= $signed(a_q[7:0]) * $signed(b_q[7:0]);
    int_hi_s1 <= $signed(a_q[15:8]) * $signed(b_q[15:8]);
    int_c_s1 <= c_in;
    int_pair_s2 <= int_lo_s1 + int_hi_s1;
    int_c_s2 <= int_c_s1;
    int_sum_s3 <= int_c_s2 + {{15{int_pair_s2[16]}}, int_pair_s2};
  end

  wire [31:0] sum = int8 ? int_sum_s3 : fp_sum;
  wire sum_up = !int8 && fp_up;

  always @(posedge clk) begin
    loop_sum <= first_q ? 32'd0 : sum;
    loop_up  <= !first_q && sum_up;
  end

  // DRAIN COPY
  reg [32:0] shadow[0:3];

  always @(posedge clk) begin
    if (cap_valid) shadow[cap_slot] <= {sum_up, sum};
    else if (shift) begin
      shadow[0] <= shadow[1];
      shadow[1] <= shadow[2];
      shadow[2] <= shadow[3];
      shadow[3] <= shift_in;
    end
  end

  assign shift_out = shadow[0];

endmodule
