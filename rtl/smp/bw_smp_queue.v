// First-word fall-through queue on a 1R1W RAM with a two-word output buffer.
module bw_smp_queue #(
    parameter W = 32,
    parameter DEPTH = 16
) (
    input                        clk,
    input                        rst_n,
    input                        flush,
    input                        in_valid,
    output                       in_ready,
    input  [              W-1:0] in_data,
    output                       out_valid,
    input                        out_ready,
    output [              W-1:0] out_data,
    output [$clog2(DEPTH+3)-1:0] count
);
  localparam AW = $clog2(DEPTH);
  localparam CW = $clog2(DEPTH + 3);

  // RAM PART
  reg [AW-1:0] wr_ptr;
  reg [AW-1:0] rd_ptr;
  reg [AW:0] ram_count;
  wire [W-1:0] ram_data;

  // OUTPUT BUFFER
  reg [W-1:0] buffer[0:1];
  reg [1:0] buffer_count;
  reg buffer_head;
  reg read_pending;

  wire push = in_valid & in_ready;
  wire pop = out_valid & out_ready;
  wire [1:0] space_after = 2'd2 - buffer_count + {1'b0, pop} - {1'b0, read_pending};
  wire ram_read = (ram_count != {(AW + 1) {1'b0}}) & (space_after != 2'd0) & ~flush;

  assign in_ready = ~flush & (ram_count < DEPTH);
  assign out_valid = buffer_count != 2'd0;
  assign out_data = buffer[buffer_head];
  assign count = {{(CW - AW - 1) {1'b0}}, ram_count} + {{(CW - 2) {1'b0}}, buffer_count}
      + {{(CW - 1) {1'b0}}, read_pending};

  bw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(in_data),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr),
      .rd_data(ram_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
      ram_count <= {(AW + 1) {1'b0}};
      buffer_count <= 2'd0;
      buffer_head <= 1'b0;
      read_pending <= 1'b0;
    end else if (flush) begin
      wr_ptr <= {AW{1'b0}};
      rd_ptr <= {AW{1'b0}};
      ram_count <= {(AW + 1) {1'b0}};
      buffer_count <= 2'd0;
      buffer_head <= 1'b0;
      read_pending <= 1'b0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (ram_read) rd_ptr <= rd_ptr + 1'b1;
      ram_count <= ram_count + {{AW{1'b0}}, push} - {{AW{1'b0}}, ram_read};
      read_pending <= ram_read;
      buffer_count <= buffer_count + {1'b0, read_pending} - {1'b0, pop};
      if (pop) buffer_head <= ~buffer_head;
    end
  end

  always @(posedge clk) begin
    if (read_pending) buffer[buffer_head^buffer_count[0]] <= ram_data;
  end

endmodule
