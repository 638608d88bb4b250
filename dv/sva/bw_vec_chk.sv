module bw_vec_chk #(
    parameter WQ_DEPTH = 16,
    parameter WQ_CW = 5,
    parameter CQ_DEPTH = 4,
    parameter CQ_CW = 3,
    parameter SLOTS = 32,
    parameter JW = 5,
    parameter ACC_SPACING = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic             abort,
    input logic             idle,
    input logic [      2:0] spm_req_valid,   // {write lane, read lane b, read lane a}
    input logic [      2:0] spm_req_ready,
    input logic [      2:0] spm_req_write,
    input logic [     38:0] spm_req_addr,
    input logic [      1:0] spm_rsp_valid,
    input logic             commit_valid,
    input logic             commit_ready,
    input logic [     16:0] commit_seq,
    input logic [     31:0] commit_depth,
    input logic             commit_null,
    input logic             ret_valid,
    input logic             wq_push,
    input logic [WQ_CW-1:0] wq_count,
    input logic             cq_push,
    input logic [CQ_CW-1:0] cq_count,
    input logic             acc_read_clash,
    input logic             acc_enter,       // an accumulating beat reads its slot
    input logic [   JW-1:0] acc_slot,
    input logic             result_clash
);

  // LANE HANDSHAKES
  for (genvar l = 0; l < 3; l++) begin : g_lane
    a_spm_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      spm_req_valid[l] && !spm_req_ready[l] |=> spm_req_valid[l] && $stable(
        spm_req_addr[l*13+:13]
    ) && $stable(
        spm_req_write[l]
    ));
  end

  for (genvar l = 0; l < 2; l++) begin : g_read_lane
    a_spm_rsp :
    assert property (@(posedge clk) disable iff (!rst_n) spm_rsp_valid[l] |-> $past(
        spm_req_valid[l] && spm_req_ready[l], 4
    ));
    a_read_only :
    assert property (@(posedge clk) disable iff (!rst_n) spm_req_valid[l] |-> !spm_req_write[l]);
  end

  a_write_only :
  assert property (@(posedge clk) disable iff (!rst_n) spm_req_valid[2] |-> spm_req_write[2]);

  // COMMITS
  a_commit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid && !commit_ready |=> commit_valid && $stable(
      commit_seq
  ) && $stable(
      commit_depth
  ) && $stable(
      commit_null
  ));

  // Commits of one operation carry consecutive sequence numbers.
  logic [16:0] last_seq;
  logic seen;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen <= 1'b0;
    else if (ret_valid || abort) seen <= 1'b0;
    else if (commit_valid && commit_ready) begin
      seen <= 1'b1;
      last_seq <= commit_seq;
    end
  end
  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort)
    commit_valid && seen |-> commit_seq == last_seq + 17'd1);

  // QUEUES
  // Results and commits are pushed without a ready, on the room reserved when their beat issued.
  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_count < WQ_DEPTH);
  a_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> cq_count < CQ_DEPTH);

  // ACCUMULATOR RAM
  a_acc_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !acc_read_clash);

  // Two beats of one slot enter the multiply-add at least ACC_SPACING cycles apart, so the later
  // one reads the sum that the earlier one wrote back.
  logic [3:0] acc_gap[SLOTS];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < SLOTS; j++) acc_gap[j] <= 4'd0;
    end else begin
      for (int j = 0; j < SLOTS; j++) begin
        if (acc_enter && (acc_slot == j)) acc_gap[j] <= 4'(ACC_SPACING - 1);
        else if (acc_gap[j] != 4'd0) acc_gap[j] <= acc_gap[j] - 4'd1;
      end
    end
  end
  a_acc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) acc_enter |-> acc_gap[acc_slot] == 4'd0);

  // SHORT PATH
  // A short beat and a chain result that is not a sum never leave in the same cycle.
  a_short_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !result_clash);

  // IDLE
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !(|spm_req_valid) && !commit_valid);

endmodule

bind bw_vec bw_vec_chk #(
    .WQ_DEPTH(BW_VEC_WQ_DEPTH),
    .WQ_CW(WQ_CW),
    .CQ_DEPTH(BW_VEC_CQ_DEPTH),
    .CQ_CW(CQ_CW),
    .SLOTS(BW_VEC_SLOTS),
    .JW(JW),
    .ACC_SPACING(BW_VEC_ACC_SPACING)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .idle(idle),
    .spm_req_valid({spmw_req_valid, spmb_req_valid, spma_req_valid}),
    .spm_req_ready({spmw_req_ready, spmb_req_ready, spma_req_ready}),
    .spm_req_write({spmw_req_write, spmb_req_write, spma_req_write}),
    .spm_req_addr({spmw_req_addr, spmb_req_addr, spma_req_addr}),
    .spm_rsp_valid({spmb_rsp_valid, spma_rsp_valid}),
    .commit_valid(commit_valid),
    .commit_ready(commit_ready),
    .commit_seq(commit_seq),
    .commit_depth(commit_depth),
    .commit_null(commit_null),
    .ret_valid(ret_valid),
    .wq_push(wq_push),
    .wq_count(wq_count),
    .cq_push(u_out.cq_push),
    .cq_count(cq_count),
    .acc_read_clash(pre_acc && rd_acc),
    .acc_enter(pre_acc),
    .acc_slot(chain_pre_tag[BW_VEC_T_J+:JW]),
    .result_clash(short_valid && chain_valid && !o_accumulates)
);
