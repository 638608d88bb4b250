// Small in-order queue taking up to two entries a cycle, with flush.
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

  reg  [ W-1:0] slots                                      [0:DEPTH-1];
  reg  [AW-1:0] head;
  reg  [AW-1:0] tail;
  reg  [  AW:0] used;

  wire          pop = out_valid && out_ready;
  wire [   1:0] pushes = {1'b0, push[0]} + {1'b0, push[1]};

  assign count     = used;
  assign out_valid = (used != 0);
  assign out_data  = slots[head];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {AW{1'b0}};
      tail <= {AW{1'b0}};
      used <= {(AW + 1) {1'b0}};
    end else if (flush) begin
      head <= {AW{1'b0}};
      tail <= {AW{1'b0}};
      used <= {(AW + 1) {1'b0}};
    end else begin
      head <= head + {{(AW - 1) {1'b0}}, pop};
      tail <= tail + pushes[AW-1:0];
      used <= used + pushes - {{AW{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push[0]) slots[tail] <= push_data[0+:W];
    if (push[1]) slots[tail+1'b1] <= push_data[W+:W];
  end

endmodule
