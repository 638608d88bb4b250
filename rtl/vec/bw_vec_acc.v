// Accumulators of the vector unit with their write-back and the reduction tree behind them.
/* verilator lint_off PINCONNECTEMPTY */  // the adders run without valids
module bw_vec_acc #(
    parameter SLOTS = 32,
    parameter JW = 5
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          pair,
    input  wire          pre_acc,        // an accumulating beat leaves the chain next cycle
    input  wire [JW-1:0] pre_j,
    input  wire          read_acc,       // a beat reads an accumulator as data next cycle
    input  wire [JW-1:0] read_j,
    input  wire          in_valid,       // an accumulating beat at the end of the chain
    input  wire          in_max,
    input  wire          in_tsb,
    input  wire          in_first,
    input  wire          in_last,
    input  wire [JW-1:0] in_j,
    input  wire [  31:0] in_mask,
    input  wire [1023:0] in_y,
    output wire [1023:0] acc_old,
    output wire          wb_valid,
    output wire          wb_last,
    output wire [JW-1:0] wb_j,
    output wire          tree_valid,
    output wire [  JW:0] tree_tag,       // {to sb, slot}
    output wire [  31:0] tree_value,
    output wire [  31:0] tree_value_hi,
    output wire          busy
);

  `include "bw_fp.vh"
  `include "bw_vec.vh"

  // The RAM is read a cycle before its beat leaves the chain. Beats that read an accumulator as
  // data issue only when the pipeline has drained, so the two reads never meet.
  reg [31:0] acc_mask[0:SLOTS-1];
  wire [1023:0] acc_sum;
  reg [1023:0] acc_max;
  wire [1023:0] acc_max_wb;
  wire [1023:0] acc_in_wb;
  wire [1023:0] acc_old_wb;
  reg [BW_VEC_ADD_LAT-1:0] acc_valid;
  wire [JW+3:0] acc_ctl_wb;  // {tree to sb, max, last, first, j}
  wire [31:0] acc_bmask_wb;
  wire wb_first = acc_ctl_wb[JW];
  wire wb_max = acc_ctl_wb[JW+2];
  wire wb_tsb = acc_ctl_wb[JW+3];
  reg [1023:0] wb_value;
  reg [31:0] wb_mask;
  integer i;

  assign wb_valid = acc_valid[BW_VEC_ADD_LAT-1];
  assign wb_j = acc_ctl_wb[JW-1:0];
  assign wb_last = acc_ctl_wb[JW+1];

  bw_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(1024)
  ) u_ram (
      .clk(clk),
      .wr_en(wb_valid),
      .wr_addr(wb_j),
      .wr_data(wb_value),
      .rd_en(pre_acc || read_acc),
      .rd_addr(pre_acc ? pre_j : read_j),
      .rd_data(acc_old)
  );

  function [31:0] fmax(input [31:0] x, input [31:0] y);
    reg x_nan;
    reg y_nan;
    reg [32:0] kx;
    reg [32:0] ky;
    begin
      x_nan = (x[30:23] == 8'hFF) && (x[22:0] != 23'd0);
      y_nan = (y[30:23] == 8'hFF) && (y[22:0] != 23'd0);
      kx = x[31] ? {1'b0, ~x} : {1'b1, x};
      ky = y[31] ? {1'b0, ~y} : {1'b1, y};
      if (x_nan || y_nan) fmax = BW_FP32_QNAN;
      else fmax = (ky > kx) ? y : x;
    end
  endfunction

  // SUM AND MAXIMUM
  bw_vec_lanes_add u_add (
      .clk(clk),
      .rst_n(rst_n),
      .a(acc_old),
      .b(in_y),
      .y(acc_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_valid <= {BW_VEC_ADD_LAT{1'b0}};
    else if (flush) acc_valid <= {BW_VEC_ADD_LAT{1'b0}};
    else acc_valid <= {acc_valid[BW_VEC_ADD_LAT-2:0], in_valid};
  end

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) acc_max[i*32+:32] = fmax(acc_old[i*32+:32], in_y[i*32+:32]);
  end

  bw_vec_delay #(
      .W(3072 + JW + 4 + 32),
      .N(BW_VEC_ADD_LAT)
  ) u_operands (
      .clk(clk),
      .d  ({acc_old, acc_max, in_y, in_tsb, in_max, in_last, in_first, in_j, in_mask}),
      .q  ({acc_old_wb, acc_max_wb, acc_in_wb, acc_ctl_wb, acc_bmask_wb})
  );

  // WRITE-BACK
  always @(*) begin
    wb_mask = wb_first ? acc_bmask_wb : (acc_mask[wb_j] | acc_bmask_wb);
    for (i = 0; i < 32; i = i + 1) begin
      if (!acc_bmask_wb[i]) wb_value[i*32+:32] = acc_old_wb[i*32+:32];
      else if (wb_first || !acc_mask[wb_j][i]) wb_value[i*32+:32] = acc_in_wb[i*32+:32];
      else wb_value[i*32+:32] = wb_max ? acc_max_wb[i*32+:32] : acc_sum[i*32+:32];
    end
  end

  always @(posedge clk) begin
    if (wb_valid) acc_mask[wb_j] <= wb_mask;
  end

  // TREE
  wire tree_busy;

  bw_vec_tree #(
      .TW(JW + 1)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(wb_valid && wb_last),
      .in_max(wb_max),
      .in_pair(pair),
      .in_tag({wb_tsb, wb_j}),
      .in_value(wb_value),
      .in_mask(wb_mask),
      .out_valid(tree_valid),
      .out_tag(tree_tag),
      .out_value(tree_value),
      .out_value_hi(tree_value_hi),
      .busy(tree_busy)
  );

  assign busy = (|acc_valid) || tree_busy;

endmodule
