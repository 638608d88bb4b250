// Small in-order queue taking up to two entries a cycle, with flush, held in two RAM banks.
module bw_ggu_queue #(
    parameter W     = 64,
    parameter DEPTH = 4,
    parameter AW    = 2
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           flush,
    input  wire [    1:0] push,       // push[1] only with push[0]
    input  wire [2*W-1:0] push_data,
    output wire [   AW:0] count,
    output wire           out_valid,
    input  wire           out_ready,
    output wire [  W-1:0] out_data
);

  reg  [AW-1:0] head;
  reg  [AW-1:0] tail;
  reg  [  AW:0] used;
  reg  [   1:0] last_pushes;
  reg           head_bank;

  wire          pop = out_valid && out_ready;
  wire [   1:0] pushes = {1'b0, push[0]} + {1'b0, push[1]};
  wire [AW-1:0] next_head = head + {{(AW - 1) {1'b0}}, pop};
  wire [AW-1:0] second = tail + {{(AW - 1) {1'b0}}, 1'b1};

  // An entry can be read in the cycle after its write and leaves one cycle
  // later, so the entries of the last cycle's pushes are not yet visible.
  assign count     = used;
  assign out_valid = (used > {{(AW - 1) {1'b0}}, last_pushes});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head        <= {AW{1'b0}};
      tail        <= {AW{1'b0}};
      used        <= {(AW + 1) {1'b0}};
      last_pushes <= 2'd0;
      head_bank   <= 1'b0;
    end else if (flush) begin
      head        <= {AW{1'b0}};
      tail        <= {AW{1'b0}};
      used        <= {(AW + 1) {1'b0}};
      last_pushes <= 2'd0;
      head_bank   <= 1'b0;
    end else begin
      head        <= next_head;
      tail        <= tail + pushes[AW-1:0];
      used        <= used + pushes - {{AW{1'b0}}, pop};
      last_pushes <= pushes;
      head_bank   <= next_head[0];
    end
  end

  // BANKS
  wire [W-1:0] bank_data[0:1];

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire first_here = push[0] && (tail[0] == bank);
      wire second_here = push[1] && (second[0] == bank);

      bw_ram_1r1w #(
          .DEPTH(DEPTH / 2),
          .WIDTH(W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (first_here || second_here),
          .wr_addr(first_here ? tail[AW-1:1] : second[AW-1:1]),
          .wr_data(first_here ? push_data[0+:W] : push_data[W+:W]),
          .rd_en  (1'b1),
          .rd_addr(next_head[AW-1:1]),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  assign out_data = bank_data[head_bank];

endmodule
