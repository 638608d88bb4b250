// Operand buffer: two RAM banks that alternate by group between fill and array reads.
module bw_mx_opbuf #(
    parameter DIM   = 32,
    parameter DEPTH = 128,
    parameter AW    = $clog2(DEPTH)
) (
    clk,
    wr_valid,
    wr_half,
    wr_addr,
    wr_data,
    rd_valid,
    rd_half,
    rd_addr,
    rd_data
);

  input wire clk;
  input wire wr_valid;
  input wire wr_half;
  input wire [AW-1:0] wr_addr;
  input wire [DIM*16-1:0] wr_data;
  input wire rd_valid;
  input wire rd_half;
  input wire [AW-1:0] rd_addr;
  output wire [DIM*16-1:0] rd_data;

  wire [DIM*16-1:0] bank_data[0:1];
  reg read_bank;

  always @(posedge clk) begin
    if (rd_valid) read_bank <= rd_half;
  end

  // The fill never writes the bank that the array reads, so a write and a read of one bank in
  // the same cycle cannot happen, and the write is given the port if it ever did.
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_bank
      wire write = wr_valid && (wr_half == k);
      wire read = rd_valid && (rd_half == k);

      bw_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(DIM * 16)
      ) u_ram (
          .clk(clk),
          .ce(write || read),
          .we(write),
          .addr(write ? wr_addr : rd_addr),
          .wdata(wr_data),
          .rdata(bank_data[k])
      );
    end
  endgenerate

  assign rd_data = bank_data[read_bank];

endmodule
