// Deconvolution step: geometry of one output row of one parity class.
module bw_mx_dcsub (
    clk,
    parity,
    row,
    ox0,
    oy0,
    tw,
    th,
    pad,
    ksize,
    cw,
    ow,
    w_base,
    w_len,
    load_row,
    empty,
    sub_tw,
    sub_xb,
    sub_yb,
    sub_kxn,
    sub_kyn,
    sub_kx0,
    sub_ky0,
    sub_ng,
    sub_w_base,
    sub_w_len
);

  `include "bw_defs.vh"

  input wire clk;
  input wire [1:0] parity;  // x parity in bit 0, y parity in bit 1
  input wire [7:0] row;  // row of the class
  input wire [7:0] ox0;
  input wire [7:0] oy0;
  input wire [8:0] tw;
  input wire [8:0] th;
  input wire [1:0] pad;
  input wire [2:0] ksize;
  input wire [4:0] cw;
  input wire [4:0] ow;
  input wire [BW_SPM_AW-1:0] w_base;
  input wire [BW_SPM_AW-1:0] w_len;
  input wire load_row;  // take the tile offset of this row, used two cycles later
  output wire empty;
  output wire [8:0] sub_tw;
  output wire [8:0] sub_xb;
  output wire [8:0] sub_yb;
  output wire [2:0] sub_kxn;
  output wire [2:0] sub_kyn;
  output wire sub_kx0;
  output wire sub_ky0;
  output wire [8:0] sub_ng;
  output wire [BW_SPM_AW-1:0] sub_w_base;
  output wire [BW_SPM_AW-1:0] sub_w_len;

  // CLASS GEOMETRY
  wire u0 = parity[0] ^ ox0[0];
  wire v0 = parity[1] ^ oy0[0];
  // Halves are taken by dropping bit 0.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [9:0] tw_left = {1'b0, tw} - {9'd0, u0} + 10'd1;
  wire [9:0] th_left = {1'b0, th} - {9'd0, v0} + 10'd1;
  wire [3:0] kx_left = {1'b0, ksize} - {3'd0, sub_kx0} + 4'd1;
  wire [3:0] ky_left = {1'b0, ksize} - {3'd0, sub_ky0} + 4'd1;
  wire [9:0] x_sum = {2'd0, ox0} + {9'd0, u0} + {8'd0, pad} - {9'd0, sub_kx0};
  wire [9:0] y_sum = {2'd0, oy0} + {9'd0, v0} + {8'd0, pad} - {9'd0, sub_ky0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [8:0] sub_th = th_left[9:1];
  wire [5:0] taps = sub_kxn * sub_kyn;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] groups = taps * cw;  // at most 16 taps of 8 words
  /* verilator lint_on UNUSEDSIGNAL */

  assign sub_tw  = tw_left[9:1];
  assign sub_kx0 = parity[0] ^ pad[0];
  assign sub_ky0 = parity[1] ^ pad[0];
  assign sub_kxn = kx_left[3:1];
  assign sub_kyn = ky_left[3:1];
  assign sub_xb  = x_sum[9:1];
  assign sub_yb  = y_sum[9:1] + {1'b0, row};
  assign sub_ng  = groups[8:0];
  assign empty   = ({1'b0, row} >= sub_th) || (sub_tw == 9'd0);

  // OUTPUT ROW
  // The row starts at tile pixel (v0 + 2 row) TW + u0, and its pixels are two apart.
  reg [17:0] row_pixel;

  always @(posedge clk) begin
    if (load_row) row_pixel <= ({17'd0, v0} + {9'd0, row, 1'b0}) * {9'd0, tw} + {17'd0, u0};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  reg [22:0] row_offset;  // only offsets inside W matter
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) row_offset <= row_pixel * {18'd0, ow};

  wire [BW_SPM_AW:0] base_sum = {1'b0, w_base} + {1'b0, row_offset[BW_SPM_AW-1:0]};
  wire past_end = (row_offset >= {10'd0, w_len}) || base_sum[BW_SPM_AW];

  assign sub_w_base = base_sum[BW_SPM_AW-1:0];
  assign sub_w_len  = past_end ? {BW_SPM_AW{1'b0}} : w_len - row_offset[BW_SPM_AW-1:0];

endmodule
