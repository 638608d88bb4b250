// DIM x DIM output-stationary array with a column drain chain.
module bw_mx_array #(
    parameter DIM = 32
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              int8,
    input  wire [DIM*16-1:0] a_vec,      // one value per row
    input  wire [DIM*16-1:0] b_vec,      // one value per column
    input  wire              first,
    input  wire              cap_valid,
    input  wire [       1:0] cap_slot,
    input  wire              shift,
    output wire [DIM*33-1:0] head        // per column, a sum and its rounding increment
);

  wire [32:0] chain[0:DIM][0:DIM-1];

  genvar i, j;
  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_col
      assign chain[DIM][j]  = 33'd0;
      assign head[j*33+:33] = chain[0][j];
      for (i = 0; i < DIM; i = i + 1) begin : g_row
        bw_mx_pe u_pe (
            .clk(clk),
            .rst_n(rst_n),
            .int8(int8),
            .a(a_vec[i*16+:16]),
            .b(b_vec[j*16+:16]),
            .first(first),
            .cap_valid(cap_valid),
            .cap_slot(cap_slot),
            .shift(shift),
            .shift_in(chain[i+1][j]),
            .shift_out(chain[i][j])
        );
      end
    end
  endgenerate

endmodule
