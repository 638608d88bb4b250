// Bound checkers for the sampler: handshakes, fill requests, abort and line pins.
module bw_smp_chk (
    input logic clk,
    input logic rst_n,
    input logic abort,
    input logic idle,
    input logic op_valid,
    input logic op_ready,
    input logic ret_valid,
    input logic [3:0] spm_req_valid,
    input logic [3:0] spm_req_ready,
    input logic [3:0] spm_req_write,
    input logic [51:0] spm_req_addr,
    input logic [2047:0] spm_req_wdata,
    input logic fill_req_valid,
    input logic fill_req_ready,
    input logic [39:0] fill_req_addr,
    input logic [12:0] fill_req_spm,
    input logic dc_slice_valid,
    input logic dc_slice_ready,
    input logic [511:0] dc_slice_data,
    input logic dc_slice_last,
    input logic [16:0] dc_slice_seq,
    input logic dc_slice_null,
    input logic dc_win_ready,
    input logic [3:0] spm_rsp_valid
);
  `include "bw_defs.vh"

  // Read data returns exactly BW_SPM_RD_LAT cycles after the request is taken.
  logic [3:0] read_taken[0:BW_SPM_RD_LAT-1];
  integer stage;
  always @(posedge clk) begin
    read_taken[0] <= rst_n ? (spm_req_valid & spm_req_ready & ~spm_req_write) : 4'd0;
    for (stage = 1; stage < BW_SPM_RD_LAT; stage = stage + 1) read_taken[stage] <= rst_n ? read_taken[stage-1] : 4'd0;
  end
  logic [BW_SPM_RD_LAT:0] settled = '0;
  always @(posedge clk) settled <= rst_n ? {settled[BW_SPM_RD_LAT-1:0], 1'b1} : '0;
  assert property (@(posedge clk) disable iff (!rst_n || !settled[BW_SPM_RD_LAT])
                   spm_rsp_valid == read_taken[BW_SPM_RD_LAT-1]);


  // SCRATCHPAD LANES
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n)
                       (spm_req_valid[g] && !spm_req_ready[g]) |=>
                       spm_req_valid[g] && $stable(spm_req_write[g]) && $stable(spm_req_addr[13*g+:13]));
      assert property (@(posedge clk) disable iff (!rst_n)
                       (spm_req_valid[g] && !spm_req_ready[g] && spm_req_write[g]) |=>
                       $stable(spm_req_wdata[512*g+:512]));
      assert property (@(posedge clk) disable iff (!rst_n)
                       spm_req_valid[g] && !spm_req_write[g] |-> spm_req_addr[13*g+3+:2] == g);
    end
  endgenerate

  // FILL REQUESTS
  assert property (@(posedge clk) disable iff (!rst_n)
                   (fill_req_valid && !fill_req_ready) |=>
                   fill_req_valid && $stable(fill_req_addr) && $stable(fill_req_spm));
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_req_valid |-> fill_req_addr[8:0] == 9'd0 && fill_req_spm[2:0] == 3'd0);

  // DEPTH-CACHE SLICES
  assert property (@(posedge clk) disable iff (!rst_n || abort)
                   (dc_slice_valid && !dc_slice_ready) |=>
                   dc_slice_valid && $stable(dc_slice_data) && $stable(dc_slice_last) &&
                   $stable(dc_slice_seq) && $stable(dc_slice_null));
  assert property (@(posedge clk) disable iff (!rst_n) dc_slice_valid && dc_slice_null |-> dc_slice_last);

  // ABORT AND IDLE
  // A retire decided in the cycle before the abort leaves in its first cycle, and the command
  // processor ignores it.
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> !op_ready);
  assert property (@(posedge clk) disable iff (!rst_n) abort && $past(abort) |-> !ret_valid);
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> spm_req_valid == 4'd0 && !fill_req_valid);

  // RESET
  logic reset_held = 1'b0;
  always @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held)
      assert (spm_req_valid == 4'd0 && !fill_req_valid && !dc_slice_valid && !ret_valid && !op_ready && !dc_win_ready);
  end

endmodule

module bw_smp_tagset_chk (
    input logic clk,
    input logic rst_n,
    input logic release_valid,
    input logic [6:0] release_slot,
    input logic [10:0] line_refs[0:127],
    input logic [127:0] line_pinned,
    input logic [23:0] set_rank[0:15]
);
  // A released line was pinned.
  always @(posedge clk) begin
    if (rst_n && release_valid) assert (line_refs[release_slot] != 11'd0) else $error("release of an unpinned line");
  end

  function automatic logic ranks_distinct(input logic [23:0] ranks);
    logic [7:0] seen;
    seen = '0;
    for (int w = 0; w < 8; w++) seen[ranks[3*w+:3]] = 1'b1;
    return seen == 8'hFF;
  endfunction

  // The LRU ranks of every set are a permutation, and the pin flags follow the counts.
  for (genvar set = 0; set < 16; set++) begin : g_set
    assert property (@(posedge clk) disable iff (!rst_n) ranks_distinct(set_rank[set]));
  end
  for (genvar slot = 0; slot < 128; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n) line_pinned[slot] == (line_refs[slot] != 11'd0));
  end
endmodule

module bw_smp_homo_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid,
    input logic out_zero,
    input logic [63:0] out_weights
);
  `include "bw_fp.vh"

  // A tap leaves the homography after the operators of the projection in their written order:
  // conversion, product, fused multiply-add, add, fused multiply-add, reciprocal, product, floor,
  // conversion back, fraction and complement, weight product and FP16 register.
  localparam LATENCY = BW_INT32_TO_FP32_LAT + BW_FP32_MUL_LAT + BW_FP32_FMA_LAT + BW_FP32_ADD_LAT +
      BW_FP32_FMA_LAT + BW_FP32_RECIP_LAT + BW_FP32_MUL_LAT + 1 + BW_INT32_TO_FP32_LAT +
      2 * BW_FP32_ADD_LAT + BW_FP32_MUL_LAT + 1;

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(in_valid, LATENCY));

  // ZERO TAPS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_zero |-> out_weights == 64'd0)
  else $error("zero tap with weights %h", out_weights);
endmodule

module bw_smp_exec_chk (
    input logic clk,
    input logic rst_n,
    input logic combine,
    input logic tag_marker,
    input logic [3:0] use_lane,
    input logic [511:0] sample
);
  `include "bw_fp.vh"

  // The sample register is loaded T_SMP + 1 cycles after the combine.
  localparam LATENCY = 2 * BW_FP16_MAC_LAT + BW_FP32_ADD_LAT + 2;

  // A tap that reads no neighbour samples as +0 in every channel.
  assert property (@(posedge clk) disable iff (!rst_n)
                   combine && !tag_marker && use_lane == 4'd0 |-> ##LATENCY sample == 512'd0)
  else $error("tap without neighbours sampled as %h", sample);
endmodule

bind bw_smp bw_smp_chk u_bw_smp_chk (.*);
bind bw_smp_homo bw_smp_homo_chk u_bw_smp_homo_chk (.*);
bind bw_smp_exec bw_smp_exec_chk u_bw_smp_exec_chk (.*);
bind bw_smp_tagset bw_smp_tagset_chk u_bw_smp_tagset_chk (.*);
