module bw_vec_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        abort,
    input logic        idle,
    input logic        spm_req_valid,
    input logic        spm_req_ready,
    input logic        spm_req_write,
    input logic [12:0] spm_req_addr,
    input logic        spm_rsp_valid,
    input logic        commit_valid,
    input logic        commit_ready,
    input logic [16:0] commit_seq,
    input logic [31:0] commit_depth,
    input logic        commit_null,
    input logic        ret_valid,
    input logic        wq_push,
    input logic [ 5:0] wq_count,
    input logic        cq_push,
    input logic [ 2:0] cq_count
);

  // LANE HANDSHAKE
  a_spm_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    spm_req_valid && !spm_req_ready |=> spm_req_valid && $stable(
      spm_req_addr
  ) && $stable(
      spm_req_write
  ));
  a_spm_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) spm_rsp_valid |-> $past(
      spm_req_valid && spm_req_ready && !spm_req_write, 4
  ));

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
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_count < 6'd32);
  a_cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> cq_count < 3'd4);

  // IDLE
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !spm_req_valid && !commit_valid);

endmodule

bind bw_vec bw_vec_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort(abort),
    .idle(idle),
    .spm_req_valid(spm_req_valid),
    .spm_req_ready(spm_req_ready),
    .spm_req_write(spm_req_write),
    .spm_req_addr(spm_req_addr),
    .spm_rsp_valid(spm_rsp_valid),
    .commit_valid(commit_valid),
    .commit_ready(commit_ready),
    .commit_seq(commit_seq),
    .commit_depth(commit_depth),
    .commit_null(commit_null),
    .ret_valid(ret_valid),
    .wq_push(wq_push),
    .wq_count(wq_count),
    .cq_push(cq_push),
    .cq_count(cq_count)
);
