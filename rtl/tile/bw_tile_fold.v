// In-order FP32 fused sum of products over the probes of one pixel, several pixels at a time.
module bw_tile_fold #(
    parameter ENGINE_BITS = 2
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [  3:0] count,   // number of probes, 1 to 10
    input  wire         start,
    input  wire [319:0] values,  // value of probe p at [32 p +: 32], the start at p = 0
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [319:0] scales,  // factor of probe p, p = 0 unused
    /* verilator lint_on UNUSEDSIGNAL */
    output wire         done,
    output wire [ 31:0] sum
);

  `include "bw_fp.vh"

  localparam ENGINES = 1 << ENGINE_BITS;

  // The sum starts at the value of probe 0 and takes fma(value, scale, sum)
  // for the other probes in order. A plain sum has scales of one, which
  // rounds like an add. A sum takes (count - 1) dependent steps, longer than
  // one frame, so consecutive pixels take the engines in turn.
  reg [ENGINE_BITS-1:0] next_engine;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_engine <= {ENGINE_BITS{1'b0}};
    else if (clear) next_engine <= {ENGINE_BITS{1'b0}};
    else if (start) next_engine <= next_engine + 1'b1;
  end

  wire [ENGINES-1:0] engine_done;
  wire [31:0] engine_sum[0:ENGINES-1];
  reg [31:0] sum_any;
  integer n;

  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_engine
      reg  [319:0] held;
      reg  [319:0] held_scale;
      reg  [  3:0] index;  // next probe to add
      reg          load;  // values taken, probe 1 in the operand register next
      reg          first;  // the add of probe 1 is issued
      reg          single;
      reg  [ 31:0] right;  // probe at index, a cycle behind it
      reg  [ 31:0] right_scale;
      wire         step_valid;
      wire [ 31:0] step_y;
      wire         take = start && (next_engine == e[ENGINE_BITS-1:0]);
      wire         more = (index != count);
      wire         issue = first || (step_valid && more);
      wire [ 31:0] left = first ? held[31:0] : step_y;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          index  <= 4'd0;
          load   <= 1'b0;
          first  <= 1'b0;
          single <= 1'b0;
        end else if (clear) begin
          index  <= 4'd0;
          load   <= 1'b0;
          first  <= 1'b0;
          single <= 1'b0;
        end else begin
          single <= take && (count == 4'd1);
          load   <= take && (count != 4'd1);
          first  <= load;
          if (take) index <= 4'd1;
          else if (issue) index <= index + 4'd1;
        end
      end

      // The product operands come from registers, so the operator does not wait
      // on the probe multiplexer. Index holds for the whole add before it.
      always @(posedge clk) begin
        if (take) begin
          held       <= values;
          held_scale <= scales;
        end
        right       <= held[32*index+:32];
        right_scale <= held_scale[32*index+:32];
      end

      bw_fp32_fma u_fma (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (issue),
          .a        (right),
          .b        (right_scale),
          .c        (left),
          .out_valid(step_valid),
          .y        (step_y)
      );

      assign engine_done[e] = single || (step_valid && !more);
      assign engine_sum[e]  = single ? held[31:0] : step_y;
    end
  endgenerate

  // Engines finish in the order they started and never in the same cycle.
  always @(*) begin
    sum_any = engine_sum[0];
    for (n = 1; n < ENGINES; n = n + 1) if (engine_done[n]) sum_any = engine_sum[n];
  end

  assign done = |engine_done;
  assign sum  = sum_any;

endmodule
