// One-read one-write RAM, registered read, old data on a same-address collision.
module bw_ram_1r1w #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output wire [WIDTH-1:0] rd_data
);

`ifdef BW_USE_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro

      // The macros have one port, so two copies are kept and a live-value table
      // records which copy holds the newest data of each word. A write goes to
      // the copy that the read of the same cycle does not use.
      reg  [DEPTH-1:0] live;
      reg              read_copy;
      wire             read_from = live[rd_addr];
      wire             write_to = rd_en ? !read_from : 1'b0;
      wire [WIDTH-1:0] copy_data                            [0:1];

      always @(posedge clk) begin
        if (wr_en) live[wr_addr] <= write_to;
        if (rd_en) read_copy <= read_from;
      end

      genvar copy;
      for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
        wire reading = rd_en && (read_from == copy);
        wire writing = wr_en && (write_to == copy);

        bw_ram_sp #(
            .DEPTH(DEPTH),
            .WIDTH(WIDTH)
        ) u_copy (
            .clk  (clk),
            .ce   (reading || writing),
            .we   (writing),
            .addr (writing ? wr_addr : rd_addr),
            .wdata(wr_data),
            .rdata(copy_data[copy])
        );
      end

      assign rd_data = copy_data[read_copy];

    end else begin : g_flops

      // BEHAVIOURAL ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) mem[wr_addr] <= wr_data;
        if (rd_en) rd_data_q <= mem[rd_addr];
      end

      assign rd_data = rd_data_q;

    end
  endgenerate

endmodule
