// Reset of the synthesized command processor, started from unknown register contents.
`timescale 1ns / 1ps
module tb_gate_reset_cmd;

  `include "bw_defs.vh"
  `include "bw_job.vh"
  `include "bw_cmd.vh"

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 8;
  localparam integer NU = BW_CMD_UNITS;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // IDLE INPUTS
  reg [BW_JOB_W-1:0] job_cfg = {BW_JOB_W{1'b0}};
  reg job_start = 1'b0;
  reg [39:0] ring_base = 40'd0;
  reg [16:0] ring_size = 17'd64;
  reg [15:0] ring_tail = 16'd0;
  reg ring_head_wr_valid = 1'b0;
  reg [15:0] ring_head_wr_data = 16'd0;
  reg fetch_req_ready = 1'b0;
  reg fetch_rsp_valid = 1'b0;
  reg [255:0] fetch_rsp_data = 256'd0;
  reg [1:0] fetch_rsp_resp = 2'b00;
  reg fetch_rsp_last = 1'b0;
  reg [NU-1:0] op_ready = {NU{1'b0}};
  reg [NU-1:0] ret_valid = {NU{1'b0}};
  reg [NU*BW_TAG_W-1:0] ret_tag = {NU * BW_TAG_W{1'b0}};
  reg [NU*BW_FAULT_W-1:0] ret_fault = {NU * BW_FAULT_W{1'b0}};
  reg [NU-1:0] unit_idle = {NU{1'b1}};
  reg [1:0] tile_path = 2'd0;
  reg [BW_CMD_RSLOTS-1:0] wring_rel = {BW_CMD_RSLOTS{1'b0}};

  wire busy;
  wire [15:0] head;
  wire done;
  wire fault;
  wire [4:0] fault_code;
  wire [15:0] fault_index;
  wire fetch_req_valid;
  wire [39:0] fetch_req_addr;
  wire [4:0] fetch_req_beats;
  wire fetch_rsp_ready;
  wire [BW_DESC_W-1:0] op_desc;
  wire [BW_TAG_W-1:0] op_tag;
  wire op_skip;
  wire [BW_SEQ_W-1:0] op_seq;
  wire [NU-1:0] op_valid;
  wire abort;
  wire frame_start;
  wire wnote_valid;
  wire [12:0] wnote_spm_base;
  wire [12:0] wnote_spm_len;
  wire [39:0] wnote_dram_base;
  wire [31:0] wnote_dram_bytes;
  wire [BW_CMD_RSLOTS-1:0] wring_full;
  wire wring_open;
  wire perf_retired;
  wire perf_stall;

  bw_cmd u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .job_cfg           (job_cfg),
      .job_start         (job_start),
      .ring_base         (ring_base),
      .ring_size         (ring_size),
      .ring_tail         (ring_tail),
      .ring_head_wr_valid(ring_head_wr_valid),
      .ring_head_wr_data (ring_head_wr_data),
      .busy              (busy),
      .head              (head),
      .done              (done),
      .fault             (fault),
      .fault_code        (fault_code),
      .fault_index       (fault_index),
      .fetch_req_valid   (fetch_req_valid),
      .fetch_req_ready   (fetch_req_ready),
      .fetch_req_addr    (fetch_req_addr),
      .fetch_req_beats   (fetch_req_beats),
      .fetch_rsp_valid   (fetch_rsp_valid),
      .fetch_rsp_ready   (fetch_rsp_ready),
      .fetch_rsp_data    (fetch_rsp_data),
      .fetch_rsp_resp    (fetch_rsp_resp),
      .fetch_rsp_last    (fetch_rsp_last),
      .op_desc           (op_desc),
      .op_tag            (op_tag),
      .op_skip           (op_skip),
      .op_seq            (op_seq),
      .op_valid          (op_valid),
      .op_ready          (op_ready),
      .ret_valid         (ret_valid),
      .ret_tag           (ret_tag),
      .ret_fault         (ret_fault),
      .unit_idle         (unit_idle),
      .abort             (abort),
      .frame_start       (frame_start),
      .wnote_valid       (wnote_valid),
      .wnote_spm_base    (wnote_spm_base),
      .wnote_spm_len     (wnote_spm_len),
      .wnote_dram_base   (wnote_dram_base),
      .wnote_dram_bytes  (wnote_dram_bytes),
      .tile_path         (tile_path),
      .wring_full        (wring_full),
      .wring_open        (wring_open),
      .wring_rel         (wring_rel),
      .perf_retired      (perf_retired),
      .perf_stall        (perf_stall)
  );

  // The status fields are read by software at any time, so they count as control.
  wire [NU+BW_CMD_RSLOTS+30:0] control = {
    busy,
    done,
    fault,
    fault_code,
    fault_index,
    head,
    fetch_req_valid,
    fetch_rsp_ready,
    op_valid,
    abort,
    frame_start,
    wnote_valid,
    wring_full,
    wring_open,
    perf_retired,
    perf_stall
  };
  wire [NU+2:0] handshakes = {fetch_req_valid, fetch_rsp_ready, op_valid, wnote_valid};

  integer errors = 0;

  task automatic check_known(input [8*24-1:0] when);
    begin
      if (^control === 1'bx) begin
        $error(
            "control output unknown %0s: busy %b done %b fault %b code %b index %h head %h fetch %b%b op_valid %b abort %b frame %b wnote %b wring %b%b perf %b%b",
            when, busy, done, fault, fault_code, fault_index, head, fetch_req_valid,
            fetch_rsp_ready, op_valid, abort, frame_start, wnote_valid, wring_full, wring_open,
            perf_retired, perf_stall);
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
    if (handshakes !== {(NU + 3) {1'b0}}) begin
      $error("a valid or ready is high in reset: %b", handshakes);
      errors = errors + 1;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // AFTER RELEASE
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end
    if (busy !== 1'b0) begin
      $error("command processor busy after reset with no job");
      errors = errors + 1;
    end

    if (errors == 0) $display("gate reset cmd: 1 passed, 0 failed");
    else $display("gate reset cmd: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
