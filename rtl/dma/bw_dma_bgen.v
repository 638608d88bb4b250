// Splits runs into INCR bursts that end at 512-byte boundaries.
module bw_dma_bgen (
    input clk,
    input rst_n,

    input run_valid,
    output run_ready,
    input [2:0] run_tag,
    input run_last,
    input [41:0] run_addr,
    input [17:0] run_len,

    output burst_valid,
    input burst_ready,
    output [2:0] burst_tag,
    output [39:0] burst_addr,
    output [4:0] burst_beats,
    output burst_last,
    output busy
);

  reg active;
  reg [2:0] tag;
  reg op_last;
  reg [36:0] beat;  // system address / 32
  reg [13:0] left;  // beats still to issue

  // FIRST AND LAST BEAT OF A NEW RUN
  wire [17:0] run_end = {13'd0, run_addr[4:0]} + run_len - 1'b1;
  wire [13:0] run_beats = run_end[17:5] + 1'b1;

  // THIS BURST
  wire [4:0] to_boundary = 5'd16 - {1'b0, beat[3:0]};
  wire [4:0] beats = ({9'd0, to_boundary} < left) ? to_boundary : left[4:0];
  wire final_burst = ({9'd0, beats} == left);

  wire unused = |run_end[4:0];

  assign run_ready = !active;
  assign burst_valid = active;
  assign burst_tag = tag;
  assign burst_addr = {beat[34:0], 5'd0};
  assign burst_beats = beats;
  assign burst_last = op_last && final_burst;
  assign busy = active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (!active) begin
      active <= run_valid;
    end else if (burst_ready && final_burst) begin
      active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!active && run_valid) begin
      tag <= run_tag;
      op_last <= run_last;
      beat <= run_addr[41:5];
      left <= run_beats;
    end else if (active && burst_ready) begin
      beat <= beat + {32'd0, beats};
      left <= left - {9'd0, beats};
    end
  end

endmodule
