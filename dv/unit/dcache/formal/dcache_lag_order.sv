// Lag of the depth cache: commit m is applied by lookup m + L with the signature of lookup m.
module dcache_lag_order (
    input wire        clk,
    input wire        flush,
    input wire [ 7:0] lag,
    input wire [16:0] watched,       // commit number traced end to end
    input wire        sig_valid,
    input wire [31:0] sig_data,
    input wire        sig_null,
    input wire        commit_valid,
    input wire [31:0] commit_depth,
    input wire        commit_null,
    input wire        win_ready
);

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire       sig_ready;
  wire       commit_ready;
  wire       win_valid;
  wire       win_hit;
  wire [7:0] win_start;
  wire       perf_lookup;
  wire       perf_hit;
  reg [16:0] lookups;
  reg [16:0] commits;

  bw_dcache_cam u_cam (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .lag          (lag),
      .ham_thresh   (6'd2),
      .hyps         (9'd64),
      .log2r        (2'd2),
      .invd_scale   (32'h3F800000),
      .invd_offset  (32'h00000000),
      .sig_valid    (sig_valid),
      .sig_ready    (sig_ready),
      .sig_data     (sig_data),
      .sig_seq      (lookups),
      .sig_null     (sig_null),
      .fault_pending(1'b0),
      .commit_valid (commit_valid),
      .commit_ready (commit_ready),
      .commit_seq   (commits),
      .commit_depth (commit_depth),
      .commit_null  (commit_null),
      .win_valid    (win_valid),
      .win_ready    (win_ready),
      .win_hit      (win_hit),
      .win_start    (win_start),
      .perf_lookup  (perf_lookup),
      .perf_hit     (perf_hit)
  );

  // STREAM NUMBERING
  // Lookups and commits each arrive in program order, numbered from 0 after a flush.
  reg        watched_seen;
  reg [31:0] watched_sig;
  reg        watched_void;
  reg        watched_commit_null;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lookups <= 17'd0;
      commits <= 17'd0;
      watched_seen <= 1'b0;
    end else begin
      if (sig_valid && sig_ready) lookups <= lookups + 17'd1;
      if (commit_valid && commit_ready) commits <= commits + 17'd1;
      if (sig_valid && sig_ready && lookups == watched) begin
        watched_seen <= 1'b1;
        watched_sig  <= sig_data;
        watched_void <= sig_null;
      end
    end
    if (commit_valid && commit_ready && commits == watched) watched_commit_null <= commit_null;
  end

  always @(posedge clk) begin
    if (rst_n) assume (lag == $past(lag) && watched == $past(watched));
  end

  always @(*) begin
    assume (lag >= 8'd1 && lag <= 8'd128);
    if (!rst_n) assume (!flush);
  end

  // PROPERTIES
  wire [16:0] head_seq = u_cam.queue_head[29:13];

  wire queue_hit = u_cam.u_queue.tracked_read;
  wire ring_hit = u_cam.u_ring.tracked_read;

  always @(*) begin
    if (rst_n) begin
      // commit m is applied by lookup m + L, never by another
      if (u_cam.state == u_cam.ST_APPLY && queue_hit) assert (head_seq == u_cam.look_seq - {9'd0, lag});

      // the applied commit carries the signature of its own lookup
      if (u_cam.state == u_cam.ST_APPLY && queue_hit && ring_hit && head_seq == watched) begin
        assert (watched_seen);
        assert (u_cam.commit_void == (watched_void || watched_commit_null));
        if (!u_cam.commit_void) assert (u_cam.commit_sig == watched_sig);
      end
    end
  end

endmodule
