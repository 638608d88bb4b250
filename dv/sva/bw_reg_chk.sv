// Bound checker for the register block: APB response, pulses and the shadow bank.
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
    input logic cmd_busy,
    input logic ring_head_wr_valid,
    input logic [W-1:0] job_cfg
);

  // APB
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> apb_pready);

  // PULSES
  assert property (@(posedge clk) disable iff (!rst_n) job_start |=> !job_start);
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !cmd_busy);
  assert property (@(posedge clk) disable iff (!rst_n) ring_head_wr_valid |=> !ring_head_wr_valid);

  // SHADOW BANK AND INTERRUPT
  assert property (@(posedge clk) disable iff (!rst_n) (job_cfg != $past(
      job_cfg
  )) |-> $past(
      start_req
  ));
  assert property (@(posedge clk) disable iff (!rst_n) irq == |irq_live);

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
    .cmd_busy(cmd_busy),
    .ring_head_wr_valid(ring_head_wr_valid),
    .job_cfg(job_cfg)
);
