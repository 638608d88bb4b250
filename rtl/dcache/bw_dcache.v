// Depth-reuse cache: signature hash, 64-entry CAM and lagged commits.
module bw_dcache (
    clk,
    rst_n,
    job_cfg,
    job_start,
    frame_start,
    slice_valid,
    slice_ready,
    slice_data,
    slice_last,
    slice_seq,
    slice_null,
    win_valid,
    win_ready,
    win_hit,
    win_start,
    fault_pending,
    commit_valid,
    commit_ready,
    commit_seq,
    commit_depth,
    commit_null,
    hyp_wr_valid,
    hyp_wr_addr,
    hyp_wr_data,
    perf_lookup,
    perf_hit
);
  `include "bw_defs.vh"
  `include "bw_job.vh"

  input clk;
  input rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // The cache reads only its own fields of the job bus.
  input [BW_JOB_W-1:0] job_cfg;
  // verilator lint_on UNUSEDSIGNAL
  input job_start;
  input frame_start;
  input slice_valid;
  output slice_ready;
  input [511:0] slice_data;
  input slice_last;
  input [16:0] slice_seq;
  input slice_null;
  output win_valid;
  input win_ready;
  output win_hit;
  output [7:0] win_start;
  input fault_pending;  // commits are taken and dropped
  input commit_valid;
  output commit_ready;
  input [16:0] commit_seq;
  input [31:0] commit_depth;
  input commit_null;
  input hyp_wr_valid;
  input [8:0] hyp_wr_addr;
  input [255:0] hyp_wr_data;
  output perf_lookup;
  output perf_hit;

  // JOB FIELDS
  wire [5:0] sig_k = job_cfg[BW_JOB_SIG_K+:BW_JOB_SIG_K_W];
  wire [3:0] slices = job_cfg[BW_JOB_CHANNELS+5+:4];
  wire [7:0] lag = job_cfg[BW_JOB_LAG+:BW_JOB_LAG_W];
  wire [5:0] ham_thresh = job_cfg[BW_JOB_HAM_THRESH+:BW_JOB_HAM_THRESH_W];
  wire [8:0] hyps = job_cfg[BW_JOB_HYPS+:BW_JOB_HYPS_W];
  wire [1:0] log2r = job_cfg[BW_JOB_LOG2R+:BW_JOB_LOG2R_W];
  wire [31:0] invd_scale = job_cfg[BW_JOB_INVD_SCALE+:BW_JOB_INVD_SCALE_W];
  wire [31:0] invd_offset = job_cfg[BW_JOB_INVD_OFFSET+:BW_JOB_INVD_OFFSET_W];

  reg flush;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush <= 1'b1;
    else flush <= job_start | frame_start;
  end

  generate
    if (BW_HAS_DCACHE != 0) begin : g_cache
      wire sig_valid;
      wire sig_ready;
      wire [31:0] sig_data;
      wire [16:0] sig_seq;
      wire sig_null;

      bw_dcache_hash u_hash (
          .clk         (clk),
          .rst_n       (rst_n),
          .flush       (flush),
          .sig_k       (sig_k),
          .slices      (slices),
          .hyp_wr_valid(hyp_wr_valid),
          .hyp_wr_addr (hyp_wr_addr),
          .hyp_wr_data (hyp_wr_data),
          .slice_valid (slice_valid),
          .slice_ready (slice_ready),
          .slice_data  (slice_data),
          .slice_last  (slice_last),
          .slice_seq   (slice_seq),
          .slice_null  (slice_null),
          .sig_valid   (sig_valid),
          .sig_ready   (sig_ready),
          .sig_data    (sig_data),
          .sig_seq     (sig_seq),
          .sig_null    (sig_null)
      );

      bw_dcache_cam u_cam (
          .clk          (clk),
          .rst_n        (rst_n),
          .flush        (flush),
          .lag          (lag),
          .ham_thresh   (ham_thresh),
          .hyps         (hyps),
          .log2r        (log2r),
          .invd_scale   (invd_scale),
          .invd_offset  (invd_offset),
          .sig_valid    (sig_valid),
          .sig_ready    (sig_ready),
          .sig_data     (sig_data),
          .sig_seq      (sig_seq),
          .sig_null     (sig_null),
          .fault_pending(fault_pending),
          .commit_valid (commit_valid),
          .commit_ready (commit_ready),
          .commit_seq   (commit_seq),
          .commit_depth (commit_depth),
          .commit_null  (commit_null),
          .win_valid    (win_valid),
          .win_ready    (win_ready),
          .win_hit      (win_hit),
          .win_start    (win_start),
          .perf_lookup  (perf_lookup),
          .perf_hit     (perf_hit)
      );
    end else begin : g_none
      // Every pixel misses. A window is queued for the last beat of each pixel.
      reg [1:0] pending;
      wire take = slice_valid & slice_ready & slice_last;
      wire give = win_valid & win_ready;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) pending <= 2'd0;
        else if (flush) pending <= 2'd0;
        else pending <= pending + {1'b0, take} - {1'b0, give};
      end
      assign slice_ready = ~flush & (pending != 2'd3);
      assign win_valid = pending != 2'd0;
      assign win_hit = 1'b0;
      assign win_start = 8'd0;
      assign commit_ready = ~flush;
      assign perf_lookup = take & ~slice_null;  // a lookup that misses, as in the full build
      assign perf_hit = 1'b0;

      // verilator lint_off UNUSEDSIGNAL
      wire unused = ^{slice_data, slice_seq, fault_pending, commit_valid, commit_seq, commit_depth, commit_null,
                      hyp_wr_valid, hyp_wr_addr, hyp_wr_data, sig_k, slices, lag, ham_thresh, hyps, log2r,
                      invd_scale, invd_offset};
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

endmodule
