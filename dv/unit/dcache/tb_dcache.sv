

module tb_dcache;
  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam MAXP = 32;
  localparam MAXN = 8192;

  reg clk = 0;
  reg rst_n = 0;
  always #1 clk = ~clk;

  reg [BW_JOB_W-1:0] job_cfg;
  reg job_start = 0;
  reg frame_start = 0;
  reg slice_valid = 0;
  wire slice_ready;
  reg [511:0] slice_data;
  reg slice_last;
  reg [16:0] slice_seq;
  reg slice_null;
  wire win_valid;
  reg win_ready = 0;
  wire win_hit;
  wire [7:0] win_start;
  reg fault_pending = 0;
  reg commit_valid = 0;
  wire commit_ready;
  reg [16:0] commit_seq;
  reg [31:0] commit_depth;
  reg commit_null;
  reg hyp_wr_valid = 0;
  reg [8:0] hyp_wr_addr;
  reg [255:0] hyp_wr_data;
  wire perf_lookup;
  wire perf_hit;

  bw_dcache dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_start    (job_start),
      .frame_start  (frame_start),
      .slice_valid  (slice_valid),
      .slice_ready  (slice_ready),
      .slice_data   (slice_data),
      .slice_last   (slice_last),
      .slice_seq    (slice_seq),
      .slice_null   (slice_null),
      .win_valid    (win_valid),
      .win_ready    (win_ready),
      .win_hit      (win_hit),
      .win_start    (win_start),
      .fault_pending(fault_pending),
      .commit_valid (commit_valid),
      .commit_ready (commit_ready),
      .commit_seq   (commit_seq),
      .commit_depth (commit_depth),
      .commit_null  (commit_null),
      .hyp_wr_valid (hyp_wr_valid),
      .hyp_wr_addr  (hyp_wr_addr),
      .hyp_wr_data  (hyp_wr_data),
      .perf_lookup  (perf_lookup),
      .perf_hit     (perf_hit)
  );

  // TEST VECTORS
  integer phases;
  reg [31:0] cfg_flush[0:MAXP-1], cfg_k[0:MAXP-1], cfg_c[0:MAXP-1], cfg_lag[0:MAXP-1], cfg_ham[0:MAXP-1];
  reg [31:0] cfg_d[0:MAXP-1], cfg_r[0:MAXP-1], cfg_scale[0:MAXP-1], cfg_offset[0:MAXP-1], cfg_n[0:MAXP-1];
  integer tables, nslices, ncommits, nexpect;
  reg [31:0] tab_phase[0:MAXN-1], tab_addr[0:MAXN-1];
  reg [255:0] tab_data[0:MAXN-1];
  reg [31:0] sl_phase[0:MAXN-1], sl_null[0:MAXN-1], sl_last[0:MAXN-1], sl_seq[0:MAXN-1];
  reg [511:0] sl_data[0:MAXN-1];
  reg [31:0] cm_phase[0:MAXN-1], cm_null[0:MAXN-1], cm_seq[0:MAXN-1], cm_depth[0:MAXN-1];
  reg [31:0] ex_phase[0:MAXN-1], ex_hit[0:MAXN-1], ex_start[0:MAXN-1];

  integer errors = 0;
  integer checks = 0;
  integer seed = 1;
  integer nocache = 0;
  integer pressure = 30;
  integer debug = 0;

  task automatic load(input string dir);
    integer fd, r;
    fd = $fopen({dir, "/cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/cfg.txt", dir);
    phases = 0;
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h\n", cfg_flush[phases], cfg_k[phases], cfg_c[phases],
                  cfg_lag[phases], cfg_ham[phases], cfg_d[phases], cfg_r[phases], cfg_scale[phases],
                  cfg_offset[phases], cfg_n[phases]);
      if (r == 10) phases = phases + 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/table.txt"}, "r");
    tables = 0;
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h %h\n", tab_phase[tables], tab_addr[tables], tab_data[tables]);
      if (r == 3) tables = tables + 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/slices.txt"}, "r");
    nslices = 0;
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h %h %h %h\n", sl_phase[nslices], sl_null[nslices], sl_last[nslices], sl_seq[nslices],
                  sl_data[nslices]);
      if (r == 5) nslices = nslices + 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/commits.txt"}, "r");
    ncommits = 0;
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h %h %h\n", cm_phase[ncommits], cm_null[ncommits], cm_seq[ncommits], cm_depth[ncommits]);
      if (r == 4) ncommits = ncommits + 1;
    end
    $fclose(fd);
    fd = $fopen({dir, "/expect.txt"}, "r");
    nexpect = 0;
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h %h\n", ex_phase[nexpect], ex_hit[nexpect], ex_start[nexpect]);
      if (r == 3) nexpect = nexpect + 1;
    end
    $fclose(fd);
  endtask

  function automatic bit chance(input integer percent);
    return ($urandom % 100) < percent;
  endfunction

  // DRIVERS
  task automatic drive_slices(input integer ph);
    integer i;
    for (i = 0; i < nslices; i = i + 1) begin
      if (sl_phase[i] == ph) begin
        while (chance(pressure)) begin
          slice_valid <= 0;
          @(posedge clk);
        end
        slice_valid <= 1;
        slice_data <= sl_data[i];
        slice_last <= sl_last[i][0];
        slice_null <= sl_null[i][0];
        slice_seq <= sl_seq[i][16:0];
        @(negedge clk);
        while (!slice_ready) @(negedge clk);
        @(posedge clk);
        if (debug) $display("%0t tb slice seq %0d", $time, sl_seq[i]);
      end
    end
    slice_valid <= 0;
  endtask

  task automatic drive_commits(input integer ph);
    integer i;
    for (i = 0; i < ncommits; i = i + 1) begin
      if (cm_phase[i] == ph) begin
        while (chance(pressure + 20)) begin
          commit_valid <= 0;
          @(posedge clk);
        end
        commit_valid <= 1;
        commit_null <= cm_null[i][0];
        commit_seq <= cm_seq[i][16:0];
        commit_depth <= cm_depth[i];
        @(negedge clk);
        while (!commit_ready) @(negedge clk);
        @(posedge clk);
      end
    end
    commit_valid <= 0;
  endtask

  task automatic check_windows(input integer ph);
    integer i, want_hit, want_start;
    for (i = 0; i < nexpect; i = i + 1) begin
      if (ex_phase[i] == ph) begin
        win_ready <= !chance(pressure);
        @(negedge clk);
        while (!(win_valid && win_ready)) begin
          @(posedge clk);
          win_ready <= !chance(pressure);
          @(negedge clk);
        end
        want_hit = nocache ? 0 : ex_hit[i];
        want_start = nocache ? 0 : ex_start[i];
        checks = checks + 1;
        if (win_hit !== want_hit[0] || (want_hit != 0 && win_start !== want_start[7:0])) begin
          errors = errors + 1;
          if (errors < 20)
            $display("FAIL phase %0d lookup %0d: got hit %0d start %0d, want hit %0d start %0d", ph, i, win_hit,
                     win_start, want_hit, want_start);
        end
        @(posedge clk);
      end
    end
    win_ready <= 0;
  endtask

  // PERFORMANCE COUNTERS
  // Every lookup that is not null counts, in both builds, and only the full build counts hits.
  integer perf_lookups = 0;
  integer perf_hits = 0;
  always @(posedge clk) begin
    if (rst_n && perf_lookup) perf_lookups = perf_lookups + 1;
    if (rst_n && perf_hit) perf_hits = perf_hits + 1;
  end

  task automatic check_counters();
    integer i, want_lookups, want_hits;
    want_lookups = 0;
    want_hits = 0;
    for (i = 0; i < nslices; i = i + 1) if (sl_last[i][0] && !sl_null[i][0]) want_lookups = want_lookups + 1;
    for (i = 0; i < nexpect; i = i + 1) if (!nocache && ex_hit[i][0]) want_hits = want_hits + 1;
    checks = checks + 2;
    if (perf_lookups != want_lookups || perf_hits != want_hits) begin
      errors = errors + 1;
      $display("FAIL counters: %0d lookups and %0d hits, want %0d and %0d", perf_lookups, perf_hits, want_lookups,
               want_hits);
    end
  endtask

  // COMMIT QUEUE
  task automatic check(input bit ok, input string msg);
    checks = checks + 1;
    if (!ok) begin
      errors = errors + 1;
      $display("FAIL %s", msg);
    end
  endtask

  task automatic restart(input integer lag);
    job_cfg[BW_JOB_LAG+:BW_JOB_LAG_W] = lag[7:0];
    job_cfg[BW_JOB_CHANNELS+:BW_JOB_CHANNELS_W] = 9'd32;
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    repeat (3) @(posedge clk);
  endtask

  // Offers commit seq and waits up to a number of cycles for it to be taken. The caller drops
  // commit_valid after its last commit.
  task automatic offer_commit(input integer seq, input integer wait_max, output bit taken);
    integer waited;
    commit_valid <= 1;
    commit_null <= 0;
    commit_seq <= seq[16:0];
    commit_depth <= 32'h3F80_0000;
    waited = 0;
    @(negedge clk);
    while (!commit_ready && waited < wait_max) begin
      @(negedge clk);
      waited = waited + 1;
    end
    taken = commit_ready;
    @(posedge clk);
  endtask

  // Before any lookup the queue takes commits 0 to 255 and refuses 256. Under a pending fault
  // every later commit is taken at once.
  task automatic queue_capacity();
    integer n, accepted;
    bit taken;
    restart(1);
    accepted = 0;
    taken = 1;
    for (n = 0; n < 300 && taken; n = n + 1) begin
      offer_commit(n, 200, taken);
      if (taken) accepted = accepted + 1;
    end
    check(accepted == (nocache ? 300 : 256), $sformatf("queue took %0d commits before any lookup", accepted));
    fault_pending <= 1;
    @(posedge clk);
    for (n = accepted; n < 320; n = n + 1) begin
      offer_commit(n, 0, taken);
      check(taken, $sformatf("commit %0d refused while a fault is pending", n));
    end
    commit_valid <= 0;
    fault_pending <= 0;
  endtask

  // Lookups 1 to 7 wait for commits 0 to 6, which a pending fault has dropped. They must
  // still produce their windows.
  task automatic lookups_after_drop();
    integer n, windows, cycles;
    bit taken;
    restart(1);
    fault_pending <= 1;
    @(posedge clk);
    for (n = 0; n < 7; n = n + 1) offer_commit(n, 0, taken);
    commit_valid <= 0;
    windows = 0;
    cycles = 0;
    win_ready <= 1;
    slice_data <= 512'd0;
    slice_last <= 1;
    slice_null <= 1;
    for (n = 0; n < 8; n = n + 1) begin
      slice_valid <= 1;
      slice_seq <= n[16:0];
      @(negedge clk);
      while (!slice_ready && cycles < 2000) begin
        if (win_valid) windows = windows + 1;
        @(negedge clk);
        cycles = cycles + 1;
      end
      if (win_valid) windows = windows + 1;
      @(posedge clk);
    end
    slice_valid <= 0;
    while (windows < 8 && cycles < 2000) begin
      @(negedge clk);
      if (win_valid) windows = windows + 1;
      cycles = cycles + 1;
    end
    // The last window was seen at a falling edge and is taken only at the next rising one.
    @(posedge clk);
    win_ready <= 0;
    check(windows == 8 && cycles < 2000, $sformatf("%0d of 8 windows after dropped commits", windows));
    fault_pending <= 0;
  endtask

  // Offers lookup seq as one slice and waits up to a number of cycles for it to be taken. As with
  // commits, the caller drops slice_valid after its last lookup.
  task automatic offer_lookup(input integer seq, input bit is_null, input integer wait_max, output bit taken);
    integer waited;
    slice_valid <= 1;
    slice_data <= {16{$urandom}};
    slice_last <= 1;
    slice_null <= is_null;
    slice_seq <= seq[16:0];
    waited = 0;
    @(negedge clk);
    while (!slice_ready && waited < wait_max) begin
      @(negedge clk);
      waited = waited + 1;
    end
    taken = slice_ready;
    @(posedge clk);
  endtask

  integer windows_taken = 0;
  always @(posedge clk) if (rst_n && win_valid && win_ready) windows_taken = windows_taken + 1;

  task automatic wait_windows(input integer first, input integer want, input string what);
    integer cycles;
    cycles = 0;
    while (windows_taken - first < want && cycles < 2000) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    repeat (4) @(posedge clk);
    check(windows_taken - first == want, $sformatf("%0d of %0d windows %s", windows_taken - first, want, what));
  endtask

  // At lag 2 the fault arrives while lookup 2 waits for commit 0. Once it has gone, commit 4 is
  // taken and lookup 5 applies it in place of commit 3, which was dropped. After the flush a
  // clean job must keep the lag again, with commits 5 and 6 still queued from before. There each
  // commit m is held back until the window of lookup m + 1, so lookup m + 2 waits on an empty
  // queue.
  localparam [2:0] CAM_WAIT_COMMIT = 3'd1;  // ST_WAIT_COMMIT of bw_dcache_cam

  task automatic fault_during_wait();
    integer n, m, cycles, first;
    bit taken, commit_taken;
    job_cfg[BW_JOB_SIG_K+:BW_JOB_SIG_K_W] = 6'd8;
    restart(2);
    first = windows_taken;
    win_ready <= 1;
    for (n = 0; n < 3; n = n + 1) begin
      offer_lookup(n, 0, 2000, taken);
      check(taken, $sformatf("lookup %0d refused before the fault", n));
    end
    slice_valid <= 0;
    cycles = 0;
`ifndef BW_NO_DCACHE
    while (dut.g_cache.u_cam.state != CAM_WAIT_COMMIT && cycles < 500) begin
      @(posedge clk);
      cycles = cycles + 1;
    end
    check(dut.g_cache.u_cam.state == CAM_WAIT_COMMIT && dut.g_cache.u_cam.look_seq == 17'd2,
          "lookup 2 does not wait for commit 0");
`endif
    repeat (20) @(posedge clk);

    fault_pending <= 1;
    @(posedge clk);
    for (n = 0; n < 4; n = n + 1) begin
      offer_commit(n, 0, taken);
      check(taken, $sformatf("commit %0d refused while a fault is pending", n));
    end
    commit_valid <= 0;
    for (n = 3; n < 5; n = n + 1) begin
      offer_lookup(n, 0, 2000, taken);
      check(taken, $sformatf("lookup %0d refused while a fault is pending", n));
    end
    slice_valid <= 0;
    wait_windows(first, 5, "under the fault");

    fault_pending <= 0;
    @(posedge clk);
    for (n = 4; n < 7; n = n + 1) begin
      offer_commit(n, 200, taken);
      check(taken, $sformatf("commit %0d refused after the fault", n));
    end
    commit_valid <= 0;
    offer_lookup(5, 0, 2000, taken);
    slice_valid <= 0;
    check(taken, "lookup 5 refused after the fault");
    wait_windows(first, 6, "after the fault");

    restart(2);
    first = windows_taken;
    fork
      begin
        for (n = 0; n < 10; n = n + 1) begin
          while (chance(pressure)) begin
            slice_valid <= 0;
            @(posedge clk);
          end
          offer_lookup(n, n == 6, 2000, taken);
          check(taken, $sformatf("lookup %0d refused after the flush", n));
        end
        slice_valid <= 0;
      end
      begin
        for (m = 0; m < 8; m = m + 1) begin
          while (windows_taken - first < m + 2 || chance(pressure + 20)) begin
            commit_valid <= 0;
            @(posedge clk);
          end
          offer_commit(m, 2000, commit_taken);
          check(commit_taken, $sformatf("commit %0d refused after the flush", m));
        end
        commit_valid <= 0;
      end
    join
    wait_windows(first, 10, "after the flush");
    win_ready <= 0;
  endtask

  // Offers null lookup seq and waits for the slice to be taken.
  task automatic offer_null_lookup(input integer seq);
    @(posedge clk);
    slice_valid <= 1;
    slice_data <= 512'd0;
    slice_last <= 1;
    slice_null <= 1;
    slice_seq <= seq[16:0];
    @(negedge clk);
    while (!slice_ready) @(negedge clk);
    @(posedge clk);
    slice_valid <= 0;
  endtask

  // A window that the sampler has not taken by a frame start, as at the end of an abort, is
  // dropped, and the next frame starts with an empty window queue.
  task automatic window_across_flush();
    integer cycles, windows;
    win_ready <= 1;
    repeat (4) @(posedge clk);
    restart(4);
    win_ready <= 0;
    offer_null_lookup(0);
    cycles = 0;
    @(negedge clk);
    while (!win_valid && cycles < 200) begin
      @(negedge clk);
      cycles = cycles + 1;
    end
    check(win_valid, "no window for a null lookup");
    repeat (3) @(posedge clk);
    frame_start <= 1;
    @(posedge clk);
    frame_start <= 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    check(!win_valid, "window kept across a frame start");
    offer_null_lookup(0);
    win_ready <= 1;
    windows = 0;
    for (cycles = 0; cycles < 200; cycles = cycles + 1) begin
      @(negedge clk);
      if (win_valid) windows = windows + 1;
    end
    win_ready <= 0;
    check(windows == 1, $sformatf("%0d windows for one lookup after a frame start", windows));
  endtask

  // PHASES
  integer ph, t, guard;
  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/dcache/case1";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($test$plusargs("nocache")) nocache = 1;
    if ($test$plusargs("debug")) debug = 1;
    if (!$value$plusargs("pressure=%d", pressure)) pressure = 30;
    load(dir);
    job_cfg = {BW_JOB_W{1'b0}};
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (3) @(posedge clk);

    for (ph = 0; ph < phases; ph = ph + 1) begin
      job_cfg[BW_JOB_SIG_K+:BW_JOB_SIG_K_W] = cfg_k[ph][5:0];
      job_cfg[BW_JOB_CHANNELS+:BW_JOB_CHANNELS_W] = cfg_c[ph][8:0];
      job_cfg[BW_JOB_LAG+:BW_JOB_LAG_W] = cfg_lag[ph][7:0];
      job_cfg[BW_JOB_HAM_THRESH+:BW_JOB_HAM_THRESH_W] = cfg_ham[ph][5:0];
      job_cfg[BW_JOB_HYPS+:BW_JOB_HYPS_W] = cfg_d[ph][8:0];
      job_cfg[BW_JOB_LOG2R+:BW_JOB_LOG2R_W] = cfg_r[ph][1:0];
      job_cfg[BW_JOB_INVD_SCALE+:32] = cfg_scale[ph];
      job_cfg[BW_JOB_INVD_OFFSET+:32] = cfg_offset[ph];
      if (cfg_flush[ph] == 0) job_start <= 1;
      else frame_start <= 1;
      @(posedge clk);
      job_start <= 0;
      frame_start <= 0;
      for (t = 0; t < tables; t = t + 1) begin
        if (tab_phase[t] == ph) begin
          hyp_wr_valid <= 1;
          hyp_wr_addr <= tab_addr[t][8:0];
          hyp_wr_data <= tab_data[t];
          @(posedge clk);
        end
      end
      hyp_wr_valid <= 0;
      @(posedge clk);
      fork
        drive_slices(ph);
        drive_commits(ph);
        check_windows(ph);
      join
      repeat (4) @(posedge clk);
    end

    check_counters();
    queue_capacity();
    lookups_after_drop();
    fault_during_wait();
    window_across_flush();
    $display("dcache: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "dcache test failed");
    $finish;
  end

  initial begin
    guard = 0;
    while (guard < 2000000) begin
      @(posedge clk);
      guard = guard + 1;
    end
    $fatal(1, "timeout");
  end

endmodule
