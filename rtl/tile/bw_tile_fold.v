// In-order FP32 sum of the probe values of one pixel, several pixels at a time.
module bw_tile_fold #(
    parameter ENGINE_BITS = 2
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [  3:0] count,    // number of probes, 1 to 10
    input  wire         start,
    input  wire [319:0] values,   // value of probe p at [32 p +: 32]
    output wire         done,
    output wire [ 31:0] sum
);

  `include "bw_fp.vh"

  localparam ENGINES = 1 << ENGINE_BITS;

  // A sum takes (count - 1) dependent adds, longer than one frame, so
  // consecutive pixels take the engines in turn.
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
      reg  [  3:0] index;  // next probe to add
      reg          load;  // values taken, probe 1 in the operand register next
      reg          first;  // the add of probe 1 is issued
      reg          single;
      reg  [ 31:0] right;  // probe at index, a cycle behind it
      wire         add_valid;
      wire [ 31:0] add_y;
      wire         take = start && (next_engine == e[ENGINE_BITS-1:0]);
      wire         more = (index != count);
      wire         issue = first || (add_valid && more);
      wire [ 31:0] left = first ? held[31:0] : add_y;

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

      // The second operand comes from a register, so the adder does not wait
      // on the probe multiplexer. Index holds for the whole add before it.
      always @(posedge clk) begin
        if (take) held <= values;
        right <= held[32*index+:32];
      end

      bw_fp32_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (issue),
          .a        (left),
          .b        (right),
          .out_valid(add_valid),
          .y        (add_y)
      );

      assign engine_done[e] = single || (add_valid && !more);
      assign engine_sum[e]  = single ? held[31:0] : add_y;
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
