// Fixed-order reduction tree: five levels of pairwise sums or maxima with empty lanes.
/* verilator lint_off PINCONNECTEMPTY */  // the adders run without valids
module bw_vec_tree #(
    parameter TW = 4
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          flush,
    input  wire          in_valid,
    input  wire          in_max,
    input  wire          in_pair,       // the two 16-lane halves are separate sums
    input  wire [TW-1:0] in_tag,
    input  wire [1023:0] in_value,
    input  wire [  31:0] in_mask,
    output wire          out_valid,
    output wire [TW-1:0] out_tag,
    output wire [  31:0] out_value,
    output wire [  31:0] out_value_hi,
    output wire          busy
);

  `include "bw_fp.vh"
  `include "bw_vec.vh"

  localparam STAGE = BW_VEC_ADD_LAT + 1;
  localparam LAT = STAGE * 5;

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

  // CONTROL PIPELINE
  reg [LAT:0] valid_pipe;
  reg [TW+1:0] tag_pipe[0:LAT];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {(LAT + 1) {1'b0}};
    else if (flush) valid_pipe <= {(LAT + 1) {1'b0}};
    else valid_pipe <= {valid_pipe[LAT-1:0], in_valid};
  end

  always @(posedge clk) begin
    tag_pipe[0] <= {in_pair, in_max, in_tag};
    for (k = 1; k <= LAT; k = k + 1) tag_pipe[k] <= tag_pipe[k-1];
  end

  assign busy = |valid_pipe;
  assign out_valid = valid_pipe[LAT];
  assign out_tag = tag_pipe[LAT][TW-1:0];

  // LEVEL INPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6*1024-1:0] level_value;  // level v uses its lower 1024 >> v bits
  wire [6*32-1:0] level_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [1023:0] first_value;
  reg [31:0] first_mask;

  always @(posedge clk) begin
    first_value <= in_value;
    first_mask  <= in_mask;
  end

  assign level_value[1023:0] = first_value;
  assign level_mask[31:0] = first_mask;

  genvar v;
  genvar i;
  generate
    for (v = 0; v < 5; v = v + 1) begin : g_level
      localparam N = 16 >> v;
      wire level_max = tag_pipe[STAGE*v][TW];
      wire level_keep = (v == 4) && tag_pipe[STAGE*v][TW+1];
      wire [N*32-1:0] sum;
      wire [N*32-1:0] even_now;
      wire [N*32-1:0] odd_now;
      reg [N*32-1:0] max_now;
      wire [N-1:0] even_mask_now;
      wire [N-1:0] odd_mask_now;
      wire [N*32-1:0] even_late;
      wire [N*32-1:0] odd_late;
      wire [N*32-1:0] max_late;
      wire [N-1:0] even_mask_late;
      wire [N-1:0] odd_mask_late;
      wire max_mode_late;
      wire keep_late;
      reg [1023:0] next_value;
      reg [31:0] next_mask;

      for (i = 0; i < N; i = i + 1) begin : g_pair
        assign even_now[i*32+:32] = level_value[v*1024+(2*i)*32+:32];
        assign odd_now[i*32+:32] = level_value[v*1024+(2*i+1)*32+:32];
        assign even_mask_now[i] = level_mask[v*32+2*i];
        assign odd_mask_now[i] = level_mask[v*32+2*i+1];

        bw_fp32_add u_add (
            .clk(clk),
            .rst_n(rst_n),
            .en(1'b1),
            .in_valid(1'b0),
            .a(even_now[i*32+:32]),
            .b(odd_now[i*32+:32]),
            .out_valid(),
            .y(sum[i*32+:32])
        );

        always @(*) max_now[i*32+:32] = fmax(even_now[i*32+:32], odd_now[i*32+:32]);
      end

      bw_vec_delay #(
          .W(N * 96 + 2 * N + 2),
          .N(BW_VEC_ADD_LAT)
      ) u_operands (
          .clk(clk),
          .d({level_keep, level_max, odd_mask_now, even_mask_now, max_now, odd_now, even_now}),
          .q({
            keep_late, max_mode_late, odd_mask_late, even_mask_late, max_late, odd_late, even_late
          })
      );

      // Merge: both lanes present take the result, one present passes, none stays empty.
      integer m;
      always @(posedge clk) begin
        next_value <= {1024{1'b0}};
        next_mask  <= 32'd0;
        for (m = 0; m < N; m = m + 1) begin
          if (keep_late) begin
            next_value[31:0]  <= even_mask_late[0] ? even_late[31:0] : 32'd0;
            next_value[63:32] <= odd_mask_late[0] ? odd_late[31:0] : 32'd0;
          end else if (even_mask_late[m] && odd_mask_late[m])
            next_value[m*32+:32] <= max_mode_late ? max_late[m*32+:32] : sum[m*32+:32];
          else if (even_mask_late[m]) next_value[m*32+:32] <= even_late[m*32+:32];
          else next_value[m*32+:32] <= odd_late[m*32+:32];
          next_mask[m] <= even_mask_late[m] | odd_mask_late[m];
          if (keep_late) next_mask[1:0] <= 2'b11;
        end
      end

      assign level_value[(v+1)*1024+:1024] = next_value;
      assign level_mask[(v+1)*32+:32] = next_mask;
    end
  endgenerate

  assign out_value = level_mask[5*32] ? level_value[5*1024+:32] : 32'd0;
  assign out_value_hi = level_value[5*1024+32+:32];

endmodule
