module bw_mx_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        idle,
    input logic        spma_req_valid,
    input logic        spma_req_ready,
    input logic        spma_req_write,
    input logic [12:0] spma_req_addr,
    input logic        spma_rsp_valid,
    input logic        spmb_req_valid,
    input logic        spmb_req_ready,
    input logic        spmb_req_write,
    input logic [12:0] spmb_req_addr,
    input logic [511:0] spmb_req_wdata,
    input logic [63:0] spmb_req_wstrb,
    input logic        spmb_rsp_valid,
    input logic        a_wr_valid,
    input logic        a_wr_half,
    input logic        b_wr_valid,
    input logic        b_wr_half,
    input logic        in_group,
    input logic        read_half,
    input logic        a_queue_push,
    input logic        a_queue_room,
    input logic        b_queue_push,
    input logic        b_queue_room,
    input logic        a_x_overrun,
    input logic        b_x_overrun
);

  // LANE HANDSHAKES
  a_spma_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    spma_req_valid && !spma_req_ready |=> spma_req_valid && $stable(
      spma_req_addr
  ));
  a_spmb_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    spmb_req_valid && !spmb_req_ready |=> spmb_req_valid && $stable(
      spmb_req_addr
  ) && $stable(
      spmb_req_write
  ) && $stable(
      spmb_req_wdata
  ) && $stable(
      spmb_req_wstrb
  ));
  a_spma_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) !spma_req_write);

  // READ LATENCY
  a_spma_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) spma_rsp_valid |-> $past(
      spma_req_valid && spma_req_ready && !spma_req_write, 4
  ));
  a_spmb_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) spmb_rsp_valid |-> $past(
      spmb_req_valid && spmb_req_ready && !spmb_req_write, 4
  ));

  // The array reads one half of each buffer for a whole group, so refills must go to the other.
  a_abuf_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_wr_valid && in_group |-> a_wr_half != read_half);
  a_bbuf_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_wr_valid && in_group |-> b_wr_half != read_half);

  // A transpose buffer is written again no earlier than the last cycle of its readout.
  a_a_xpose_order :
  assert property (@(posedge clk) disable iff (!rst_n) !a_x_overrun);
  a_b_xpose_order :
  assert property (@(posedge clk) disable iff (!rst_n) !b_x_overrun);

  // REQUEST QUEUES
  a_aq_room :
  assert property (@(posedge clk) disable iff (!rst_n) a_queue_push |-> a_queue_room);
  a_bq_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_queue_push |-> b_queue_room);

  // IDLE
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !spma_req_valid && !spmb_req_valid);

endmodule

bind bw_mx bw_mx_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .idle(idle),
    .spma_req_valid(spma_req_valid),
    .spma_req_ready(spma_req_ready),
    .spma_req_write(spma_req_write),
    .spma_req_addr(spma_req_addr),
    .spma_rsp_valid(spma_rsp_valid),
    .spmb_req_valid(spmb_req_valid),
    .spmb_req_ready(spmb_req_ready),
    .spmb_req_write(spmb_req_write),
    .spmb_req_addr(spmb_req_addr),
    .spmb_req_wdata(spmb_req_wdata),
    .spmb_req_wstrb(spmb_req_wstrb),
    .spmb_rsp_valid(spmb_rsp_valid),
    .a_wr_valid(a_wr_valid),
    .a_wr_half(a_wr_half),
    .b_wr_valid(b_wr_valid),
    .b_wr_half(b_wr_half),
    .in_group(step),
    .read_half(group_m[0]),
    .a_queue_push(u_afetch.ag_valid),
    .a_queue_room(u_afetch.u_queue.in_ready),
    .b_queue_push(u_bfetch.ag_valid),
    .b_queue_room(u_bfetch.u_queue.in_ready),
    .a_x_overrun(u_afetch.u_xpose.in_valid && u_afetch.u_xpose.ready[u_afetch.u_xpose.wr_buf] &&
                 !(u_afetch.u_xpose.rd_end && (u_afetch.u_xpose.rd_buf == u_afetch.u_xpose.wr_buf))),
    .b_x_overrun(u_bfetch.u_xpose.in_valid && u_bfetch.u_xpose.ready[u_bfetch.u_xpose.wr_buf] &&
                 !(u_bfetch.u_xpose.rd_end && (u_bfetch.u_xpose.rd_buf == u_bfetch.u_xpose.wr_buf)))
);
