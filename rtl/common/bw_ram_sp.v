// Single-port RAM, registered read, in flops or tiled ASAP7 macros.
module bw_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             ce,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output wire [WIDTH-1:0] rdata
);

`ifdef BW_USE_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // 256x256 MACRO TILES
      localparam MACRO_DEPTH = 256;
      localparam MACRO_WIDTH = 256;
      localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam RW = (ROWS > 1) ? $clog2(ROWS) : 1;

      wire [COLS*MACRO_WIDTH-1:0] write_wide = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};
      wire [COLS*MACRO_WIDTH-1:0] read_rows[0:ROWS-1];
      wire [7:0] macro_addr;
      wire [RW-1:0] row;
      reg [RW-1:0] read_row;

      if (AW > 8) begin : g_rows
        assign macro_addr = addr[7:0];
        assign row = addr[AW-1:8];
      end else begin : g_one_row
        assign macro_addr = {{(8 - AW) {1'b0}}, addr};
        assign row = {RW{1'b0}};
      end

      always @(posedge clk) begin
        if (ce && !we) read_row <= row;
      end

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (ce && (row == r)),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (write_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (read_rows[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      assign rdata = read_rows[read_row][WIDTH-1:0];

    end else begin : g_flops

      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce) begin
          if (we) mem[addr] <= wdata;
          else rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;

    end
  endgenerate

endmodule
