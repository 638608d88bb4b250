// Bound checker for the register block: APB response, pulses, BUSY and the shadow bank.
module bw_reg_chk #(
    parameter W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,
    input logic irq,
    input logic [1:0] irq_live,
    input logic job_start,
    input logic start_req,
    input logic job_busy,
    input logic cmd_busy,
    input logic cmd_done,
    input logic cmd_fault,
    input logic [15:0] cmd_fault_index,
    input logic [8:0] status_sticky,
    input logic [1:0] irq_status,
    input logic [15:0] fault_index,
    input logic [31:0] busy_cycles,
    input logic ring_head_wr_valid,
    input logic [W-1:0] job_cfg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire job_end = cmd_done || cmd_fault;

  // APB
  assert property (apb_pslverr |-> apb_psel && apb_penable);
  assert property ($past(rst_n) |-> apb_pready);

  // PULSES
  assert property (job_start |=> !job_start);
  assert property (job_start |-> !cmd_busy);
  assert property (ring_head_wr_valid |=> !ring_head_wr_valid);

  // BUSY
  assert property (start_req |=> job_busy)
  else $error("BUSY not set by START");
  assert property (job_start |-> $past(!cmd_busy && !job_end))
  else $error("START taken while the command processor ran or ended a job");
  assert property (cmd_busy |-> job_busy)
  else $error("command processor running while BUSY is clear");
  assert property (job_busy && job_end && !start_req |=> !job_busy)
  else $error("BUSY held after the job end");
  assert property (job_busy && !job_end |=> job_busy)
  else $error("BUSY cleared without DONE or a fault");
  assert property (ring_head_wr_valid |-> $past(!job_busy))
  else $error("RING_HEAD written while busy");

  // STATUS AT THE JOB END
  assert property ($fell(
      job_busy
  ) |-> (status_sticky[1] || status_sticky[8:4] != 5'd0) && irq_status != 2'd0)
  else $error("BUSY cleared without DONE, fault or interrupt status");
  assert property (job_busy && cmd_done |=> status_sticky[1] && irq_status[0])
  else $error("DONE or IRQ_STATUS[0] late");
  assert property (job_busy && cmd_fault |=> irq_status[1] && fault_index == $past(cmd_fault_index))
  else $error("fault interrupt or FAULT_INDEX late");

  // COUNTERS
  assert property (busy_cycles != $past(busy_cycles) |-> $past(job_busy) || $past(start_req))
  else $error("busy counter moved while idle");

  // SHADOW BANK AND INTERRUPT
  assert property ((job_cfg != $past(job_cfg)) |-> $past(start_req));
  assert property (irq == |irq_live);

  always @(posedge clk) begin
    if (!rst_n) assert (!apb_pready && !job_start && !ring_head_wr_valid);
  end

endmodule

bind bw_reg bw_reg_chk #(
    .W(BW_JOB_W)
) u_bw_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .irq(irq),
    .irq_live(irq_status[1:0] & irq_enable[1:0]),
    .job_start(job_start),
    .start_req(start_req),
    .job_busy(job_busy),
    .cmd_busy(cmd_busy),
    .cmd_done(cmd_done),
    .cmd_fault(cmd_fault),
    .cmd_fault_index(cmd_fault_index),
    .status_sticky(status_sticky[8:0]),
    .irq_status(irq_status[1:0]),
    .fault_index(fault_index),
    .busy_cycles(perf_count[BW_PERF_CYCLES]),
    .ring_head_wr_valid(ring_head_wr_valid),
    .job_cfg(job_cfg)
);
