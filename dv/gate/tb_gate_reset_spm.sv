// Reset of the synthesized scratchpad, started from unknown register contents.
`timescale 1ns / 1ps
module tb_gate_reset_spm;

  `include "bw_defs.vh"

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 8;
  localparam integer LANES = BW_SPM_LANES;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // IDLE LANES
  reg [LANES-1:0] lane_req_valid = {LANES{1'b0}};
  reg [LANES-1:0] lane_req_write = {LANES{1'b0}};
  reg [13*LANES-1:0] lane_req_addr = {13 * LANES{1'b0}};
  reg [512*LANES-1:0] lane_req_wdata = {512 * LANES{1'b0}};
  reg [64*LANES-1:0] lane_req_wstrb = {64 * LANES{1'b0}};

  wire [LANES-1:0] lane_req_ready;
  wire [LANES-1:0] lane_rsp_valid;
  wire [512*LANES-1:0] lane_rsp_data;

  bw_spm u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_req_valid(lane_req_valid),
      .lane_req_ready(lane_req_ready),
      .lane_req_write(lane_req_write),
      .lane_req_addr (lane_req_addr),
      .lane_req_wdata(lane_req_wdata),
      .lane_req_wstrb(lane_req_wstrb),
      .lane_rsp_valid(lane_rsp_valid),
      .lane_rsp_data (lane_rsp_data)
  );

  // Read data comes from the macros and unreset registers and stays unknown until read.
  wire [2*LANES-1:0] control = {lane_req_ready, lane_rsp_valid};

  integer errors = 0;

  task automatic check_known(input [8*24-1:0] when);
    begin
      if (^control === 1'bx) begin
        $error("control output unknown %0s: req_ready %b rsp_valid %b", when, lane_req_ready,
               lane_rsp_valid);
        errors = errors + 1;
      end
    end
  endtask

  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    // Registers must start unknown, or the test shows nothing.
    #0.1;
    if (^control !== 1'bx) begin
      $error("control outputs known before reset, so the netlist did not start from X");
      errors = errors + 1;
    end

    // RESET
    rst_n = 1'b0;
    #0.5;
    check_known("in reset");
    if (control !== {2 * LANES{1'b0}}) begin
      $error("a lane is ready or a response valid in reset: %b", control);
      errors = errors + 1;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // AFTER RELEASE
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (errors == 0) $display("gate reset spm: 1 passed, 0 failed");
    else $display("gate reset spm: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
