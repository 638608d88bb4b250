// Scratchpad word address ((P * Q + X) * R + S) & MASK with its range check, in two stages.
module bw_mx_agen #(
    parameter TAGW = 8
) (
    clk,
    rst_n,
    in_valid,
    in_read,
    in_p,
    in_q,
    in_x,
    in_r,
    in_s,
    in_mask,
    in_tag,
    base,
    len,
    out_valid,
    out_read,
    out_fault,
    out_addr,
    out_tag,
    busy
);

  `include "bw_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_read;  // zero entries pass through without an access
  input wire [9:0] in_p;
  input wire [8:0] in_q;
  input wire [16:0] in_x;
  input wire [5:0] in_r;
  input wire [13:0] in_s;  // signed
  input wire [BW_SPM_AW-1:0] in_mask;  // ring size minus one, or all ones
  input wire [TAGW-1:0] in_tag;
  input wire [BW_SPM_AW-1:0] base;
  input wire [BW_SPM_AW-1:0] len;
  output reg out_valid;
  output reg out_read;
  output reg out_fault;
  output reg [BW_SPM_AW-1:0] out_addr;
  output reg [TAGW-1:0] out_tag;
  output wire busy;

  // STAGE 1: ROW OFFSET
  reg s1_valid;
  reg s1_read;
  reg [19:0] s1_row;
  reg [5:0] s1_r;
  reg signed [13:0] s1_s;
  reg [BW_SPM_AW-1:0] s1_mask;
  reg [TAGW-1:0] s1_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= in_valid;
  end

  wire [19:0] row = in_p * in_q + {3'd0, in_x};

  always @(posedge clk) begin
    s1_read <= in_read;
    s1_row <= row;
    s1_r <= in_r;
    s1_s <= in_s;
    s1_mask <= in_mask;
    s1_tag <= in_tag;
  end

  // STAGE 2: WORD OFFSET AND RANGE
  wire [25:0] scaled = s1_row * s1_r;
  wire signed [26:0] sum = $signed({1'b0, scaled}) + {{13{s1_s[13]}}, s1_s};
  wire signed [26:0] offset = sum & {{(27 - BW_SPM_AW) {s1_mask == {BW_SPM_AW{1'b1}}}}, s1_mask};
  wire signed [26:0] limit = $signed({14'd0, len});
  wire signed [26:0] top = $signed({14'd0, base}) + offset;
  wire in_range = (offset >= 0) && (offset < limit) && (top < BW_SPM_WORDS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else out_valid <= s1_valid;
  end

  always @(posedge clk) begin
    out_read  <= s1_read && in_range;
    out_fault <= s1_read && !in_range;
    out_addr  <= top[BW_SPM_AW-1:0];
    out_tag   <= s1_tag;
  end

  assign busy = s1_valid || out_valid;

endmodule
