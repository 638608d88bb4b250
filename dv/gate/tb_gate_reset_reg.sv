// Reset of the synthesized register slave, started from unknown register contents.
`timescale 1ns / 1ps
module tb_gate_reset_reg;

  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam real HALF_PERIOD = 1.302;
  localparam integer RESET_CYCLES = 4;
  localparam integer RUN_CYCLES = 8;

  reg clk = 1'b0;
  reg rst_n = 1'b1;

  // IDLE BUS AND STATUS
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [11:0] apb_paddr = 12'd0;
  reg [31:0] apb_pwdata = 32'd0;
  reg [3:0] apb_pstrb = 4'd0;
  reg [2:0] apb_pprot = 3'd0;
  reg cmd_busy = 1'b0;
  reg [15:0] cmd_head = 16'd0;
  reg cmd_done = 1'b0;
  reg cmd_fault = 1'b0;
  reg [4:0] cmd_fault_code = 5'd0;
  reg [15:0] cmd_fault_index = 16'd0;
  reg [2*BW_PERF_N-1:0] perf_inc = {2 * BW_PERF_N{1'b0}};

  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire [BW_JOB_W-1:0] job_cfg;
  wire job_start;
  wire [39:0] ring_base;
  wire [16:0] ring_size;
  wire [15:0] ring_tail;
  wire ring_head_wr_valid;
  wire [15:0] ring_head_wr_data;

  bw_reg u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_pprot         (apb_pprot),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .job_cfg           (job_cfg),
      .job_start         (job_start),
      .ring_base         (ring_base),
      .ring_size         (ring_size),
      .ring_tail         (ring_tail),
      .ring_head_wr_valid(ring_head_wr_valid),
      .ring_head_wr_data (ring_head_wr_data),
      .cmd_busy          (cmd_busy),
      .cmd_head          (cmd_head),
      .cmd_done          (cmd_done),
      .cmd_fault         (cmd_fault),
      .cmd_fault_code    (cmd_fault_code),
      .cmd_fault_index   (cmd_fault_index),
      .perf_inc          (perf_inc)
  );

  wire [7:0] control = {apb_pready, apb_pslverr, irq, job_start, ring_head_wr_valid, 3'b000};
  wire [BW_JOB_W+32+40+17+16+16-1:0] data = {
    job_cfg, apb_prdata, ring_base, ring_size, ring_tail, ring_head_wr_data
  };

  integer errors = 0;

  task automatic check_known(input [8*24-1:0] when);
    begin
      if (^control === 1'bx) begin
        $error(
            "control output unknown %0s: pready %b pslverr %b irq %b job_start %b head_wr_valid %b",
            when, apb_pready, apb_pslverr, irq, job_start, ring_head_wr_valid);
        errors = errors + 1;
      end
      if (^data === 1'bx) begin
        $error("register output unknown %0s", when);
        errors = errors + 1;
      end
    end
  endtask

  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    // Registers must start unknown, or the test shows nothing.
    #0.1;
    if (^{control, data} !== 1'bx) begin
      $error("outputs known before reset, so the netlist did not start from X");
      errors = errors + 1;
    end

    // RESET
    rst_n = 1'b0;
    #0.5;
    check_known("in reset");
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // AFTER RELEASE
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_known("after reset");
    end

    if (errors == 0) $display("gate reset reg: 1 passed, 0 failed");
    else $display("gate reset reg: 0 passed, 1 failed (%0d errors)", errors);
    $finish;
  end

endmodule
