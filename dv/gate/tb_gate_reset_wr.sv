// Reset of the synthesized record writer, started from unknown register contents.
`timescale 1ns / 1ps
module tb_gate_reset_wr;

  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // IDLE INPUTS
  reg [BW_JOB_W-1:0] job_cfg = {BW_JOB_W{1'b0}};
  reg job_start = 1'b0;
  reg abort = 1'b0;
  reg wr_in_valid = 1'b0;
  reg [1:0] wr_in_kind = 2'd0;
  reg [BW_GREC_W-1:0] wr_in_rec = {BW_GREC_W{1'b0}};
  reg [BW_PIX_W-1:0] wr_in_pix = {BW_PIX_W{1'b0}};
  reg [31:0] wr_in_aux = 32'd0;
  reg wr_aw_ready = 1'b0;
  reg wr_w_ready = 1'b0;
  reg wr_b_valid = 1'b0;
  reg [1:0] wr_b_resp = 2'b00;

  wire idle;
  wire wr_in_ready;
  wire wr_flush_done;
  wire [1:0] wr_flush_resp;
  wire wr_aw_valid;
  wire [39:0] wr_aw_addr;
  wire [3:0] wr_aw_len;
  wire wr_w_valid;
  wire [255:0] wr_w_data;
  wire [31:0] wr_w_strb;
  wire wr_w_last;
  wire perf_record;

  bw_wr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_start    (job_start),
      .abort        (abort),
      .idle         (idle),
      .wr_in_valid  (wr_in_valid),
      .wr_in_ready  (wr_in_ready),
      .wr_in_kind   (wr_in_kind),
      .wr_in_rec    (wr_in_rec),
      .wr_in_pix    (wr_in_pix),
      .wr_in_aux    (wr_in_aux),
      .wr_flush_done(wr_flush_done),
      .wr_flush_resp(wr_flush_resp),
      .wr_aw_valid  (wr_aw_valid),
      .wr_aw_ready  (wr_aw_ready),
      .wr_aw_addr   (wr_aw_addr),
      .wr_aw_len    (wr_aw_len),
      .wr_w_valid   (wr_w_valid),
      .wr_w_ready   (wr_w_ready),
      .wr_w_data    (wr_w_data),
      .wr_w_strb    (wr_w_strb),
      .wr_w_last    (wr_w_last),
      .wr_b_valid   (wr_b_valid),
      .wr_b_resp    (wr_b_resp),
      .perf_record  (perf_record)
  );

  // Data outputs come from unreset registers and stay unknown until written.
  wire [7:0] control = {
    idle, wr_in_ready, wr_flush_done, wr_flush_resp, wr_aw_valid, wr_w_valid, perf_record
  };

  integer errors = 0;

  task automatic check_known(input [8*24-1:0] when);
    begin
      if (^control === 1'bx) begin
        $error(
            "control output unknown %0s: idle %b in_ready %b flush_done %b flush_resp %b aw_valid %b w_valid %b perf_record %b",
            when, idle, wr_in_ready, wr_flush_done, wr_flush_resp, wr_aw_valid, wr_w_valid,
            perf_record);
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
    if (wr_in_ready !== 1'b0 || wr_aw_valid !== 1'b0 || wr_w_valid !== 1'b0) begin
      $error("a valid or ready is high in reset");
      errors = errors + 1;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // AFTER RELEASE
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (idle !== 1'b1) begin
      $error("writer not idle after reset");
      errors = errors + 1;
    end

    if (errors == 0) $display("gate reset wr: 1 passed, 0 failed");
    else $display("gate reset wr: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
