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
    input logic        b_x_overrun,
    input logic        wsync,
    input logic [12:0] rb_base,
    input logic [ 3:0] wring,
    input logic [ 3:0] wring_full,
    input logic        wring_open,
    input logic [ 3:0] wring_rel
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

  // WEIGHT RING
  // The checker keeps its own view of each slot: the unit gives it up with a release and owns it
  // again once the slot has been reported not full and then full. A cold ring CONV empties the
  // slots without a release. A weight read inside a slot that the unit does not own would see a
  // load in progress.
  logic [3:0] ring_owned;
  logic [3:0] ring_low_seen;
  logic [13:0] ring_offset;
  logic [1:0] ring_slot;
  logic ring_read;

  assign ring_offset = {1'b0, spmb_req_addr} - {1'b0, rb_base};
  assign ring_slot = 2'(ring_offset >> (wring + 4'd1));
  assign ring_read = wsync && spmb_req_valid && spmb_req_ready && !spmb_req_write &&
      (spmb_req_addr >= rb_base) && (ring_offset < (14'd8 << wring));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || abort) begin
      ring_owned <= 4'hF;
      ring_low_seen <= 4'h0;
    end else begin
      for (int q = 0; q < 4; q++) begin
        if (wring_rel[q]) begin
          ring_owned[q] <= 1'b0;
          ring_low_seen[q] <= !wring_full[q];
        end else if (!ring_owned[q] && !wring_full[q]) begin
          ring_low_seen[q] <= 1'b1;
        end else if (!ring_owned[q] && ring_low_seen[q] && wring_full[q]) begin
          ring_owned[q] <= 1'b1;
        end else if (ring_owned[q] && !wring_full[q]) begin
          ring_owned[q] <= 1'b0;
          ring_low_seen[q] <= 1'b1;
        end
      end
    end
  end

  a_ring_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n || abort || wring_open)
    ring_read |-> ring_owned[ring_slot])
  else $error("weight read at %0d in ring slot %0d, owned %b", spmb_req_addr, ring_slot, ring_owned);
  // While a fault is pending every slot reads as loaded, so a release need not follow ownership
  a_ring_release_once :
  assert property (@(posedge clk) disable iff (!rst_n || abort || wring_open)
    (wring_rel & ~ring_owned) == 4'h0);
  a_ring_release_wsync :
  assert property (@(posedge clk) disable iff (!rst_n || abort) wring_rel != 4'h0 |-> wsync);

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
    .in_group(u_issue.step),
    .read_half(u_issue.group_m[0]),
    .a_queue_push(u_afetch.ag_valid),
    .a_queue_room(u_afetch.u_queue.in_ready),
    .b_queue_push(u_bfetch.ag_valid),
    .b_queue_room(u_bfetch.u_queue.in_ready),
    .a_x_overrun(u_afetch.u_xpose.in_valid && u_afetch.u_xpose.ready[u_afetch.u_xpose.wr_buf] &&
                 !(u_afetch.u_xpose.rd_end && (u_afetch.u_xpose.rd_buf == u_afetch.u_xpose.wr_buf))),
    .b_x_overrun(u_bfetch.u_xpose.in_valid && u_bfetch.u_xpose.ready[u_bfetch.u_xpose.wr_buf] &&
                 !(u_bfetch.u_xpose.rd_end && (u_bfetch.u_xpose.rd_buf == u_bfetch.u_xpose.wr_buf))),
    .wsync(cfg[BW_MX_F_WSYNC]),
    .rb_base(cfg[BW_MX_F_RB_BASE+:13]),
    .wring(cfg[BW_MX_F_WRING+:4]),
    .wring_full(wring_full),
    .wring_open(wring_open),
    .wring_rel(wring_rel)
);
