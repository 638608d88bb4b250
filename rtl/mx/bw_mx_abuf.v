// Double-buffered activation group: four slots of DIM pixels by 32 pair indices.
module bw_mx_abuf #(
    parameter DIM = 32
) (
    clk,
    wr_valid,
    wr_half,
    wr_col,
    wr_idx,
    wr_c,
    wr_data,
    rd_half,
    rd_q,
    rd_c,
    rd_vec
);

  `include "bw_defs.vh"

  localparam ROWS = 4 * DIM;

  input wire clk;
  input wire wr_valid;
  input wire wr_half;
  input wire wr_col;
  input wire [6:0] wr_idx;
  input wire [4:0] wr_c;
  input wire [BW_SPM_DW-1:0] wr_data;
  input wire rd_half;
  input wire [1:0] rd_q;
  input wire [4:0] rd_c;
  output wire [DIM*16-1:0] rd_vec;

  // Entry (half, q * DIM + i) holds the 32 pair indices of one pixel.
  reg [BW_SPM_DW-1:0] entries[0:2*ROWS-1];
  integer r;

  always @(posedge clk) begin
    if (wr_valid) begin
      for (r = 0; r < ROWS; r = r + 1) begin
        if (!wr_col && (wr_idx == r[6:0])) entries[wr_half*ROWS+r] <= wr_data;
        if (wr_col && (wr_idx == r[11:5]))
          entries[wr_half*ROWS+r][wr_c*16+:16] <= wr_data[(r%32)*16+:16];
      end
    end
  end

  genvar i;
  generate
    for (i = 0; i < DIM; i = i + 1) begin : g_row
      wire [BW_SPM_DW-1:0] word = entries[{rd_half, rd_q}*DIM+i];
      assign rd_vec[i*16+:16] = word[rd_c*16+:16];
    end
  endgenerate

endmodule
