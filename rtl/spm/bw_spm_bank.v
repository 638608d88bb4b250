// One scratchpad bank: two 256x256 macros side by side, with partial writes as read-modify-write.
module bw_spm_bank #(
    parameter ROWS  = 256,
    parameter RW    = 8,
    parameter WIDTH = 512
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               cmd_valid,
    input  wire               cmd_write,
    input  wire [     RW-1:0] cmd_row,
    input  wire [  WIDTH-1:0] cmd_wdata,
    input  wire [WIDTH/8-1:0] cmd_wstrb,
    output wire               busy,       // the port is taken next cycle by a merge write
    output reg  [  WIDTH-1:0] rdata       // valid two cycles after a read command
);

  localparam SW = WIDTH / 8;

  // COMMAND STAGE
  wire full_write = &cmd_wstrb;
  wire merge = cmd_valid && cmd_write && !full_write;

  reg  merge_valid;
  reg  read_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
      read_valid  <= 1'b0;
    end else begin
      merge_valid <= merge;
      read_valid  <= cmd_valid && !cmd_write;
    end
  end

  assign busy = merge;

  // BYTE MERGE
  wire [WIDTH-1:0] ram_rdata;
  wire [WIDTH-1:0] merged;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < SW; byte_index = byte_index + 1) begin : g_byte
      assign merged[byte_index*8+:8] = cmd_wstrb[byte_index] ? cmd_wdata[byte_index*8+:8]
                                                              : ram_rdata[byte_index*8+:8];
    end
  endgenerate

  // MACRO PORT
  // A merge write owns the port in its second cycle. The arbiter keeps the
  // bank idle then, so cmd_valid is low and the command registers still hold
  // the row, data and strobes of the partial write.
  wire             ram_ce = cmd_valid || merge_valid;
  wire             ram_we = merge_valid || (cmd_write && full_write);
  wire [WIDTH-1:0] ram_wdata = merge_valid ? merged : cmd_wdata;

  bw_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (cmd_row),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // OUTPUT REGISTER
  always @(posedge clk) begin
    if (read_valid) rdata <= ram_rdata;
  end

endmodule
