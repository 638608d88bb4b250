// One-word abstractions of the 1R1W and single-port RAMs for proofs.

// Only the word at an arbitrary fixed address is stored, and reads of any
// other address return free data. A property that reads the RAM is checked
// when the read hit that address, so it holds for every address.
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

  wire [AW-1:0] tracked_addr;  // left undriven, so free
  reg [AW-1:0] tracked_addr_q;
  reg [WIDTH-1:0] tracked_data;
  wire [WIDTH-1:0] free_data;
  reg [WIDTH-1:0] rd_data_q;
  reg tracked_read;
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    tracked_addr_q <= tracked_addr;
  end

  always @(*) begin
    if (started) assume (tracked_addr == tracked_addr_q);
  end

  always @(posedge clk) begin
    if (wr_en && wr_addr == tracked_addr) tracked_data <= wr_data;
    if (rd_en) begin
      rd_data_q <= (rd_addr == tracked_addr) ? tracked_data : free_data;
      tracked_read <= rd_addr == tracked_addr;
    end
  end

  assign rd_data = rd_data_q;

endmodule

// The same abstraction of the single-port RAM.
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

  wire [AW-1:0] tracked_addr;  // left undriven, so free
  reg [AW-1:0] tracked_addr_q;
  reg [WIDTH-1:0] tracked_data;
  wire [WIDTH-1:0] free_data;
  reg [WIDTH-1:0] rdata_q;
  reg tracked_read;
  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    tracked_addr_q <= tracked_addr;
  end

  always @(*) begin
    if (started) assume (tracked_addr == tracked_addr_q);
  end

  always @(posedge clk) begin
    if (ce && we && addr == tracked_addr) tracked_data <= wdata;
    if (ce && !we) begin
      rdata_q <= (addr == tracked_addr) ? tracked_data : free_data;
      tracked_read <= addr == tracked_addr;
    end
  end

  assign rdata = rdata_q;

endmodule
