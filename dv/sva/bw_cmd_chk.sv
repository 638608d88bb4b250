// Bound checker for the command processor ports and its issue invariants.
module bw_cmd_chk (
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic busy,
    input logic done,
    input logic fault,
    input logic [4:0] fault_code,
    input logic fetch_req_valid,
    input logic fetch_req_ready,
    input logic [39:0] fetch_req_addr,
    input logic [4:0] fetch_req_beats,
    input logic fetch_rsp_ready,
    input logic [255:0] op_desc,
    input logic [2:0] op_tag,
    input logic op_skip,
    input logic [16:0] op_seq,
    input logic [4:0] op_valid,
    input logic [4:0] op_ready,
    input logic abort,
    input logic frame_start,
    input logic [4:0] unit_idle
);

  // ISSUE HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_valid));
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|(op_valid & ~op_ready) && !abort) |=> (op_valid == $past(
      op_valid
  )) || abort);
  assert property (@(posedge clk) disable iff (!rst_n)
                   (|(op_valid & ~op_ready) && !abort) |=>
                   abort || (op_desc == $past(
      op_desc
  ) && op_tag == $past(
      op_tag
  ) && op_skip == $past(
      op_skip
  ) && op_seq == $past(
      op_seq
  )));
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> op_valid == 5'd0);
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> op_valid == 5'd0);

  // FETCH HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fetch_req_valid && !fetch_req_ready) |=>
                   fetch_req_valid && fetch_req_addr == $past(
      fetch_req_addr
  ) && fetch_req_beats == $past(
      fetch_req_beats
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_req_valid |-> fetch_req_beats >= 5'd1 && fetch_req_beats <= 5'd16);
  assert property (@(posedge clk) disable iff (!rst_n)
                   fetch_req_valid |-> fetch_req_addr[8:0] + {fetch_req_beats, 5'd0} <= 10'd512);

  // JOB STATUS
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  assert property (@(posedge clk) disable iff (!rst_n) fault |=> !fault);
  assert property (@(posedge clk) disable iff (!rst_n) fault |-> $onehot(fault_code));
  assert property (@(posedge clk) disable iff (!rst_n) !(done && fault));
  assert property (@(posedge clk) disable iff (!rst_n) (done || fault) |=> !busy);
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> busy);
  assert property (@(posedge clk) disable iff (!rst_n) (abort && !$past(abort)) |-> !fault);

  // RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!fetch_rsp_ready && !fetch_req_valid && op_valid == 5'd0 && !busy);
    end
  end

  wire unused_ok = &{1'b0, job_start, unit_idle};

endmodule

// Scoreboard invariant inside the issue stage: the head never issues over a
// conflicting slot, whatever the registered compare of the cycle before said.
module bw_cmd_issue_chk (
    input logic clk,
    input logic rst_n,
    input logic head_issue,
    input logic [175:0] head_res,
    input logic [175:0] slot_res[8],
    input logic [7:0] slot_valid,
    input logic [7:0] slot_free,
    input logic [2:0] free_slot,
    input logic [1:0] wstate[4]
);

  function automatic logic hit(logic [12:0] a_s, logic [13:0] a_e, logic [12:0] b_s,
                               logic [13:0] b_e);
    return a_s < b_e && b_s < a_e;
  endfunction

  // resource block fields as in bw_cmd.vh
  function automatic logic clash(logic [175:0] n, logic [175:0] s);
    logic spm, dram, pseudo;
    spm = (n[0] && s[56] && hit(n[13:1], n[27:14], s[69:57], s[83:70])) ||
        (n[28] && s[56] && hit(n[41:29], n[55:42], s[69:57], s[83:70])) ||
        (n[56] && s[0] && hit(n[69:57], n[83:70], s[13:1], s[27:14])) ||
        (n[56] && s[28] && !(n[172] && s[173]) && hit(n[69:57], n[83:70], s[41:29], s[55:42])) ||
        (n[56] && s[56] && hit(n[69:57], n[83:70], s[69:57], s[83:70]));
    dram = ((n[84] && s[85]) || (n[85] && (s[84] || s[85]))) &&
        {1'b0, n[125:86]} < s[166:126] && {1'b0, s[125:86]} < n[166:126];
    pseudo = (n[167] && s[168]) || (n[168] && (s[167] || s[168])) || (n[169] && s[170]) ||
        (n[170] && (s[169] || s[170])) || (n[171] && s[171]);
    return spm || dram || pseudo;
  endfunction

  logic [7:0] live;
  always_comb for (int i = 0; i < 8; i++) live[i] = slot_valid[i] && clash(head_res, slot_res[i]);

  assert property (@(posedge clk) disable iff (!rst_n) head_issue |-> live == 8'd0);
  assert property (@(posedge clk) disable iff (!rst_n) head_issue |-> !slot_valid[free_slot]);
  assert property (@(posedge clk) disable iff (!rst_n) (slot_free & ~slot_valid) == 8'd0);

  // A ring load leaves only into a free ring slot (state 1), and leaves it loading (state 2).
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_issue && head_res[172] |-> wstate[head_res[175:174]] == 2'd1);
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_issue && head_res[172] |=> wstate[$past(head_res[175:174])] == 2'd2);

endmodule

// The pixel sequence counters are control state, so they clear in reset even
// though START clears them again.
module bw_cmd_decode_chk #(
    parameter CNT_W = 18
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic [7:0] lag,
    input logic accept,
    input logic [127:0] in_instr,
    input logic s1_valid,
    input logic s2_fault,
    input logic [CNT_W-1:0] lookups,
    input logic [CNT_W-1:0] commits
);
  `include "bw_defs.vh"

  always @(posedge clk) begin
    if (!rst_n) assert (lookups == '0 && commits == '0);
  end

  // COMMIT RULE
  wire [5:0] opcode = in_instr[BW_I_OPC+:6];
  wire [6:0] npix = in_instr[BW_I_NPIX+:7];
  longint freed;
  logic commit_over;
  always_comb begin
    freed = lookups > lag ? longint'(lookups) - longint'(lag) : 0;
    commit_over = opcode == BW_OPC_REDUCE && in_instr[BW_I_SEQF] && npix != 0 &&
        longint'(commits) + longint'(npix) - 1 >= 256 + freed;
  end

  // READ AND WRITE OVERLAP
  function automatic logic shares(int a_base, int a_len, int b_base, int b_len);
    return a_len != 0 && b_len != 0 && a_base < b_base + b_len && b_base < a_base + a_len;
  endfunction

  logic overlap;
  always_comb begin
    overlap = opcode inside {BW_OPC_CONV, BW_OPC_GEMM, BW_OPC_NORM, BW_OPC_ACT, BW_OPC_REDUCE,
                             BW_OPC_BILINEAR, BW_OPC_PATH_GATHER} &&
        (shares(in_instr[BW_I_RA_BASE+:13], in_instr[BW_I_RA_LEN+:13], in_instr[BW_I_W_BASE+:13],
                in_instr[BW_I_W_LEN+:13]) ||
         shares(in_instr[BW_I_RB_BASE+:13], in_instr[BW_I_RB_LEN+:13], in_instr[BW_I_W_BASE+:13],
                in_instr[BW_I_W_LEN+:13]));
  end

  // An instruction that enters the second stage breaking either rule leaves it as a fault.
  wire enters = accept && !start && !flush && !(s1_valid && s2_fault);
  assert property (@(posedge clk) disable iff (!rst_n) enters && commit_over |=> s1_valid && s2_fault);
  assert property (@(posedge clk) disable iff (!rst_n) enters && overlap |=> s1_valid && s2_fault);

endmodule

bind bw_cmd bw_cmd_chk u_bw_cmd_chk (.*);

bind bw_cmd_decode bw_cmd_decode_chk #(
    .CNT_W(CNT_W)
) u_bw_cmd_decode_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .flush(flush),
    .lag(lag),
    .accept(accept),
    .in_instr(in_instr),
    .s1_valid(s1_valid),
    .s2_fault(s2_fault),
    .lookups(lookups),
    .commits(commits)
);

bind bw_cmd_issue bw_cmd_issue_chk u_bw_cmd_issue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .head_issue(head_issue),
    .head_res(head_res),
    .slot_res(slot_res),
    .slot_valid(slot_valid),
    .slot_free(slot_free),
    .free_slot(free_slot),
    .wstate(wstate)
);
