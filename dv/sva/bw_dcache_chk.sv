// Bound checkers for the depth cache: stream handshakes, window range and rank permutation.
module bw_dcache_chk (
    input logic clk,
    input logic rst_n,
    input logic [2585:0] job_cfg,
    input logic flush,
    input logic win_valid,
    input logic win_ready,
    input logic win_hit,
    input logic [7:0] win_start,
    input logic slice_valid,
    input logic slice_ready,
    input logic commit_valid,
    input logic commit_ready
);
  `include "bw_job.vh"

  wire [8:0] hyps = job_cfg[BW_JOB_HYPS+:BW_JOB_HYPS_W];
  wire [1:0] log2r = job_cfg[BW_JOB_LOG2R+:BW_JOB_LOG2R_W];
  wire [8:0] window = hyps >> log2r;

  // WINDOW STREAM
  // The registered flush drops held windows, a cycle after job_start or frame_start.
  assert property (@(posedge clk) disable iff (!rst_n)
                   (win_valid && !win_ready && !flush) |=> win_valid && $stable(win_hit) && $stable(win_start));
  assert property (@(posedge clk) disable iff (!rst_n)
                   (win_valid && win_hit) |-> ({1'b0, win_start} + {1'b0, window}) <= {1'b0, hyps});
  assert property (@(posedge clk) disable iff (!rst_n) (win_valid && !win_hit) |-> win_start == 8'd0);

  // RESET
  logic reset_held = 1'b0;
  always @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) assert (!win_valid && !slice_ready && !commit_ready);
  end

  // HASH LOOP BUDGET
  // A hyperplane's running sum returns after K >= 8 cycles, and it is read a
  // cycle before the adder and written a cycle after it.
  `include "bw_fp.vh"

  initial begin
    if (BW_FP32_ADD_LAT + 2 > 8) $error("hash accumulation loop longer than the smallest K");
  end

endmodule

module bw_dcache_cam_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [63:0] entry_valid,
    input logic [5:0] entry_rank[0:63],
    input logic [2:0] state,
    input logic [29:0] queue_head,
    input logic [16:0] commit_number,
    input logic search_done,
    input logic [6:0] tree_min,
    input logic [5:0] tree_index,
    input logic [447:0] distance_q,
    input logic commit_take,
    input logic conv_done,
    input logic fault_pending,
    input logic commit_valid,
    input logic commit_ready,
    input logic [8:0] queue_count,
    input logic [4:0] conv_count
);
  `include "bw_fp.vh"

  // A committed depth reaches the queue after the reciprocal and the fused multiply-add.
  localparam CONV_LAT = BW_FP32_RECIP_LAT + BW_FP32_FMA_LAT;
  assert property (@(posedge clk) disable iff (!rst_n || flush) commit_take |-> ##CONV_LAT conv_done);

  // The lookup takes the smallest distance, and the lowest index among equals.
  integer j;
  always @(posedge clk) begin
    if (rst_n && !flush && search_done) begin
      for (j = 0; j < 64; j = j + 1) begin
        assert (distance_q[7*j+:7] >= tree_min) else $error("entry %0d is nearer than the result", j);
        if (j < tree_index) assert (distance_q[7*j+:7] != tree_min) else $error("tie not taken by entry %0d", j);
      end
      assert (distance_q[7*tree_index+:7] == tree_min);
    end
  end

  // QUEUE ROOM
  wire [9:0] waiting = {1'b0, queue_count} + {5'd0, conv_count};
  assert property (@(posedge clk) disable iff (!rst_n) !flush |-> waiting <= 10'd256);
  assert property (@(posedge clk) disable iff (!rst_n) !flush && waiting < 10'd256 |-> commit_ready);
  assert property (@(posedge clk) disable iff (!rst_n)
                   !flush && waiting == 10'd256 && !fault_pending |-> !commit_ready);

  // FAULT PENDING
  assert property (@(posedge clk) disable iff (!rst_n) !flush && fault_pending |-> commit_ready && !commit_take);
  assert property (@(posedge clk) disable iff (!rst_n) commit_take |-> commit_valid && !fault_pending);

  // Dropped commits leave gaps in the queue, so the order check stops until the next flush.
  logic dropped;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dropped <= 1'b0;
    else if (flush) dropped <= 1'b0;
    else if (fault_pending) dropped <= 1'b1;
  end

  // The commit applied before lookup n is commit n - L.
  assert property (@(posedge clk) disable iff (!rst_n || flush || dropped || fault_pending)
                   state == 3'd2 |-> queue_head[29:13] == commit_number);

  // Valid ranks form a permutation of 0 to n - 1.
  integer i;
  integer count;
  logic [63:0] seen;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      count = 0;
      seen = 64'd0;
      for (i = 0; i < 64; i = i + 1) if (entry_valid[i]) count = count + 1;
      for (i = 0; i < 64; i = i + 1) begin
        if (entry_valid[i]) begin
          assert (entry_rank[i] < count) else $error("rank %0d of entry %0d out of range", entry_rank[i], i);
          assert (!seen[entry_rank[i]]) else $error("rank %0d shared", entry_rank[i]);
          seen[entry_rank[i]] = 1'b1;
        end
      end
    end
  end
endmodule

bind bw_dcache bw_dcache_chk u_bw_dcache_chk (.*);
bind bw_dcache_cam bw_dcache_cam_chk u_bw_dcache_cam_chk (.*);
