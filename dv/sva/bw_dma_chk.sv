module bw_dma_chk (
    input clk,
    input rst_n,
    input abort,
    input idle,
    input ret_valid,
    input op_valid,
    input op_ready,
    input fetch_req_valid,
    input fetch_req_ready,
    input axi_awvalid,
    input axi_awready,
    input [5:0] axi_awid,
    input [39:0] axi_awaddr,
    input [7:0] axi_awlen,
    input axi_wvalid,
    input axi_wready,
    input [255:0] axi_wdata,
    input [31:0] axi_wstrb,
    input axi_wlast,
    input axi_bready,
    input axi_arvalid,
    input axi_arready,
    input [5:0] axi_arid,
    input [39:0] axi_araddr,
    input [7:0] axi_arlen,
    input axi_rready,
    input fetch_rsp_valid,
    input fetch_rsp_ready,
    input [255:0] fetch_rsp_data,
    input fetch_rsp_last,
    input fill_req_valid,
    input fill_req_ready,
    input fill_done_valid,
    input wr_aw_valid,
    input wr_aw_ready,
    input wr_w_valid,
    input wr_w_ready,
    input spm_req_valid,
    input spm_req_ready,
    input spm_req_write,
    input [12:0] spm_req_addr,
    input [511:0] spm_req_wdata,
    input [63:0] spm_req_wstrb,
    input hyp_wr_valid,
    input [3:0] writes_out,
    input [31:0] id_busy
);

  // AXI ADDRESS AND DATA HELD UNTIL ACCEPTED
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen}
  ));
  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));
  ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen}
  ));

  // BURST SHAPE
  aw_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> ({1'b0, axi_awaddr[11:5]} + {1'b0, axi_awlen[6:0]}) < 9'd128);
  ar_no_4k_cross :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> ({1'b0, axi_araddr[11:5]} + {1'b0, axi_arlen[6:0]}) < 9'd128);
  burst_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axi_awvalid |-> axi_awlen < 8'd16) and (axi_arvalid |-> axi_arlen < 8'd16));
  read_ids :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_arid < 6'd32);

  // CLIENT STREAMS
  fetch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_rsp_valid && !fetch_rsp_ready |=> fetch_rsp_valid && $stable(
      {fetch_rsp_data, fetch_rsp_last}
  ));
  spm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    spm_req_valid && !spm_req_ready |=>
      spm_req_valid && $stable(
      {spm_req_write, spm_req_addr, spm_req_wdata, spm_req_wstrb}
  ));
  spm_range :
  assert property (@(posedge clk) disable iff (!rst_n) spm_req_valid |-> spm_req_addr < 13'd7168);

  // LIMITS
  write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) writes_out <= 4'd8);
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !axi_awvalid && !axi_arvalid && !spm_req_valid && id_busy == 32'd0 && writes_out == 4'd0);
  abort_no_retire :
  assert property (@(posedge clk) disable iff (!rst_n) abort && $past(abort) |-> !ret_valid);

  // RESET
  // The flops settle at the first edge of reset, so the checks start one edge later.
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && in_reset) begin
      reset_quiet :
      assert (!axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_rready && !axi_bready &&
              !fetch_rsp_valid && !spm_req_valid && !hyp_wr_valid && !fill_done_valid && !ret_valid);
      reset_no_accept :
      assert (!(fill_req_valid && fill_req_ready) && !(wr_aw_valid && wr_aw_ready) &&
              !(wr_w_valid && wr_w_ready) && !(op_valid && op_ready) &&
              !(fetch_req_valid && fetch_req_ready));
    end
  end

endmodule

bind bw_dma bw_dma_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .idle(idle),
    .ret_valid(ret_valid),
    .op_valid(op_valid),
    .op_ready(op_ready),
    .fetch_req_valid(fetch_req_valid),
    .fetch_req_ready(fetch_req_ready),
    .axi_awvalid(axi_awvalid),
    .axi_awready(axi_awready),
    .axi_awid(axi_awid),
    .axi_awaddr(axi_awaddr),
    .axi_awlen(axi_awlen),
    .axi_wvalid(axi_wvalid),
    .axi_wready(axi_wready),
    .axi_wdata(axi_wdata),
    .axi_wstrb(axi_wstrb),
    .axi_wlast(axi_wlast),
    .axi_bready(axi_bready),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_arid(axi_arid),
    .axi_araddr(axi_araddr),
    .axi_arlen(axi_arlen),
    .axi_rready(axi_rready),
    .fetch_rsp_valid(fetch_rsp_valid),
    .fetch_rsp_ready(fetch_rsp_ready),
    .fetch_rsp_data(fetch_rsp_data),
    .fetch_rsp_last(fetch_rsp_last),
    .fill_req_valid(fill_req_valid),
    .fill_req_ready(fill_req_ready),
    .fill_done_valid(fill_done_valid),
    .wr_aw_valid(wr_aw_valid),
    .wr_aw_ready(wr_aw_ready),
    .wr_w_valid(wr_w_valid),
    .wr_w_ready(wr_w_ready),
    .spm_req_valid(spm_req_valid),
    .spm_req_ready(spm_req_ready),
    .spm_req_write(spm_req_write),
    .spm_req_addr(spm_req_addr),
    .spm_req_wdata(spm_req_wdata),
    .spm_req_wstrb(spm_req_wstrb),
    .hyp_wr_valid(hyp_wr_valid),
    .writes_out(writes_out),
    .id_busy(u_rob.id_busy)
);
