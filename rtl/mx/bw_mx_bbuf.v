// Double-buffered weight group: 32 pair indices by DIM output channels.
module bw_mx_bbuf #(
    parameter DIM = 32
) (
    clk,
    wr_valid,
    wr_half,
    wr_trans,
    wr_idx,
    wr_data,
    rd_half,
    rd_c,
    rd_vec
);

  `include "bw_defs.vh"

  input wire clk;
  input wire wr_valid;
  input wire wr_half;
  input wire wr_trans;  // one output channel of every pair index
  input wire [4:0] wr_idx;
  input wire [BW_SPM_DW-1:0] wr_data;
  input wire rd_half;
  input wire [4:0] rd_c;
  output wire [DIM*16-1:0] rd_vec;

  reg [DIM*16-1:0] entries[0:63];
  integer c;

  always @(posedge clk) begin
    if (wr_valid) begin
      if (!wr_trans) entries[{wr_half, wr_idx}] <= wr_data[DIM*16-1:0];
      else
        for (c = 0; c < 32; c = c + 1)
        entries[{wr_half, c[4:0]}][wr_idx*16+:16] <= wr_data[c*16+:16];
    end
  end

  assign rd_vec = entries[{rd_half, rd_c}];

endmodule
