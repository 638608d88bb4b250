// Lag of the depth cache: lookup n searches after exactly n - L + 1 commits were applied.
module dcache_lag_count (
    input wire        clk,
    input wire        flush,
    input wire [ 7:0] lag,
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
  reg [16:0] applied;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lookups <= 17'd0;
      commits <= 17'd0;
      applied <= 17'd0;
    end else begin
      if (sig_valid && sig_ready) lookups <= lookups + 17'd1;
      if (commit_valid && commit_ready) commits <= commits + 17'd1;
      if (u_cam.state == u_cam.ST_APPLY) applied <= applied + 17'd1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) assume (lag == $past(lag));
  end

  // A frame has fewer than 2^17 lookups, so the numbers never wrap.
  always @(*) begin
    assume (lag >= 8'd1 && lag <= 8'd128);
    assume (lookups != 17'h1FFFF && commits != 17'h1FFFF);
    if (!rst_n) assume (!flush);
  end

  // PROPERTIES
  function automatic [16:0] look_after(input [16:0] seq, input [7:0] lag_value);
    look_after = (seq >= {9'd0, lag_value}) ? seq - {9'd0, lag_value} + 17'd1 : 17'd0;
  endfunction

  wire [16:0] seq = u_cam.look_seq;
  wire [ 2:0] state = u_cam.state;
  wire        fetching = state == u_cam.ST_WAIT_COMMIT || state == u_cam.ST_READ_COMMIT ||
      state == u_cam.ST_MATCH || state == u_cam.ST_APPLY;
  wire        searching = state == u_cam.ST_LOOK || state == u_cam.ST_SEARCH;

  always @(*) begin
    if (rst_n) begin
      // a search sees commits 0 to n - L, all of them applied
      if (state == u_cam.ST_LOOK) assert (applied == look_after(seq, lag));

      // bookkeeping that makes the count inductive
      assert (state <= u_cam.ST_SEARCH);
      if (fetching || searching) assert (lookups != 17'd0 && lookups == seq + 17'd1);
      if (fetching) assert (seq >= {9'd0, lag} && applied == seq - {9'd0, lag});
      if (searching) assert (applied == look_after(seq, lag));
      if (state == u_cam.ST_IDLE && lookups == 17'd0) assert (applied == 17'd0);
      if (state == u_cam.ST_IDLE && lookups != 17'd0) assert (applied == look_after(lookups - 17'd1, lag));
    end
  end

endmodule
