// Accumulators of the vector unit with their write-back and the reduction tree behind them.
module bw_vec_acc #(
    parameter SLOTS = 32,
    parameter JW = 5
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          pair,
    input  wire          pre_acc,        // an accumulating beat enters the multiply-add next cycle
    input  wire          pre_max,
    input  wire          pre_tsb,
    input  wire          pre_first,
    input  wire          pre_last,
    input  wire [JW-1:0] pre_j,
    input  wire [  31:0] pre_mask,
    input  wire          read_acc,       // a beat reads an accumulator as data next cycle
    input  wire [JW-1:0] read_j,
    input  wire [1023:0] in_v,           // the beat's value beside the multiply-add
    input  wire [1023:0] sum_y,          // the multiply-add's result, FMA_LAT cycles later
    output wire [1023:0] acc_old,
    output reg  [  31:0] acc_use,        // lanes that add to what they hold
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

  localparam LAT = BW_VEC_FMA_LAT;

  // The RAM is read a cycle before its beat enters the multiply-add, which takes the held value
  // as its addend. Beats that read an accumulator as data issue only when the pipeline has
  // drained, so the two reads never meet.
  reg [31:0] acc_mask[0:SLOTS-1];
  reg [1023:0] wb_value;
  reg [31:0] wb_mask;
  integer i;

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

  // HELD LANES
  // A lane adds to the accumulator only when it already holds a value, so the first entry of a
  // lane takes -0 as its addend, which returns the entry or its rounded product.
  reg f_valid;
  reg f_max;
  reg f_tsb;
  reg f_first;
  reg f_last;
  reg [JW-1:0] f_j;
  reg [31:0] f_mask;
  reg [31:0] f_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_valid <= 1'b0;
    else if (flush) f_valid <= 1'b0;
    else f_valid <= pre_acc;
  end

  always @(posedge clk) begin
    f_max <= pre_max;
    f_tsb <= pre_tsb;
    f_first <= pre_first;
    f_last <= pre_last;
    f_j <= pre_j;
    f_mask <= pre_mask;
    f_held <= pre_first ? 32'd0 : acc_mask[pre_j];
    acc_use <= (pre_acc && !pre_max && !pre_first) ? (pre_mask & acc_mask[pre_j]) : 32'd0;
  end

  // Lanes outside the beat keep their value, and maxima are taken here beside the multiply-add.
  reg [1023:0] hold;
  reg [  31:0] take;

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      if (!f_mask[i]) hold[i*32+:32] = acc_old[i*32+:32];
      else if (f_held[i]) hold[i*32+:32] = fmax(acc_old[i*32+:32], in_v[i*32+:32]);
      else hold[i*32+:32] = in_v[i*32+:32];
      take[i] = f_mask[i] && !f_max;
    end
  end

  reg [LAT-1:0] acc_valid;
  wire [1023:0] hold_wb;
  wire [31:0] take_wb;
  wire [JW+3:0] acc_ctl_wb;  // {tree to sb, max, last, first, j}
  wire [31:0] acc_bmask_wb;
  wire wb_first = acc_ctl_wb[JW];
  wire wb_max = acc_ctl_wb[JW+2];
  wire wb_tsb = acc_ctl_wb[JW+3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_valid <= {LAT{1'b0}};
    else if (flush) acc_valid <= {LAT{1'b0}};
    else acc_valid <= {acc_valid[LAT-2:0], f_valid};
  end

  bw_vec_delay #(
      .W(1024 + 32 + JW + 4 + 32),
      .N(LAT)
  ) u_held (
      .clk(clk),
      .d  ({hold, take, f_tsb, f_max, f_last, f_first, f_j, f_mask}),
      .q  ({hold_wb, take_wb, acc_ctl_wb, acc_bmask_wb})
  );

  assign wb_valid = acc_valid[LAT-1];
  assign wb_j = acc_ctl_wb[JW-1:0];
  assign wb_last = acc_ctl_wb[JW+1];

  // WRITE-BACK
  always @(*) begin
    wb_mask = wb_first ? acc_bmask_wb : (acc_mask[wb_j] | acc_bmask_wb);
    for (i = 0; i < 32; i = i + 1)
    wb_value[i*32+:32] = take_wb[i] ? sum_y[i*32+:32] : hold_wb[i*32+:32];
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

  assign busy = f_valid || (|acc_valid) || tree_busy;

endmodule
