module tb_smp;
  `include "bw_defs.vh"
  `include "bw_job.vh"

  reg clk = 0;
  reg rst_n = 0;
  always #1 clk = ~clk;

  reg [BW_JOB_W-1:0] job_cfg;
  reg job_start = 0;
  reg abort = 0;
  wire idle;
  reg op_valid = 0;
  wire op_ready;
  reg [255:0] op_desc;
  reg [2:0] op_tag;
  reg op_skip;
  reg [16:0] op_seq;
  wire ret_valid;
  wire [2:0] ret_tag;
  wire [4:0] ret_fault;
  wire [3:0] spm_req_valid;
  reg [3:0] spm_req_ready = 0;
  wire [3:0] spm_req_write;
  wire [51:0] spm_req_addr;
  wire [2047:0] spm_req_wdata;
  wire [255:0] spm_req_wstrb;
  reg [3:0] spm_rsp_valid = 0;
  reg [2047:0] spm_rsp_data;
  wire fill_req_valid;
  reg fill_req_ready = 0;
  wire [39:0] fill_req_addr;
  wire [12:0] fill_req_spm;
  reg fill_done_valid = 0;
  reg [1:0] fill_done_resp = 0;
  wire dc_slice_valid;
  reg dc_slice_ready = 0;
  wire [511:0] dc_slice_data;
  wire dc_slice_last;
  wire [16:0] dc_slice_seq;
  wire dc_slice_null;
  reg dc_win_valid = 0;
  wire dc_win_ready;
  reg dc_win_hit = 0;
  reg [7:0] dc_win_start = 0;
  reg wnote_valid = 0;
  reg [12:0] wnote_spm_base = 0;
  reg [12:0] wnote_spm_len = 0;
  reg [39:0] wnote_dram_base = 0;
  reg [31:0] wnote_dram_bytes = 0;
  wire perf_slice;

  bw_smp dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_cfg         (job_cfg),
      .job_start       (job_start),
      .abort           (abort),
      .idle            (idle),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_desc         (op_desc),
      .op_tag          (op_tag),
      .op_skip         (op_skip),
      .op_seq          (op_seq),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_fault       (ret_fault),
      .spm_req_valid   (spm_req_valid),
      .spm_req_ready   (spm_req_ready),
      .spm_req_write   (spm_req_write),
      .spm_req_addr    (spm_req_addr),
      .spm_req_wdata   (spm_req_wdata),
      .spm_req_wstrb   (spm_req_wstrb),
      .spm_rsp_valid   (spm_rsp_valid),
      .spm_rsp_data    (spm_rsp_data),
      .fill_req_valid  (fill_req_valid),
      .fill_req_ready  (fill_req_ready),
      .fill_req_addr   (fill_req_addr),
      .fill_req_spm    (fill_req_spm),
      .fill_done_valid (fill_done_valid),
      .fill_done_resp  (fill_done_resp),
      .dc_slice_valid  (dc_slice_valid),
      .dc_slice_ready  (dc_slice_ready),
      .dc_slice_data   (dc_slice_data),
      .dc_slice_last   (dc_slice_last),
      .dc_slice_seq    (dc_slice_seq),
      .dc_slice_null   (dc_slice_null),
      .dc_win_valid    (dc_win_valid),
      .dc_win_ready    (dc_win_ready),
      .dc_win_hit      (dc_win_hit),
      .dc_win_start    (dc_win_start),
      .wnote_valid     (wnote_valid),
      .wnote_spm_base  (wnote_spm_base),
      .wnote_spm_len   (wnote_spm_len),
      .wnote_dram_base (wnote_dram_base),
      .wnote_dram_bytes(wnote_dram_bytes),
      .perf_slice      (perf_slice)
  );

  // PERFORMANCE
  longint slices_seen = 0;
  always @(posedge clk) if (perf_slice && rst_n) slices_seen <= slices_seen + 1;

  // Cycles in which the next operation loads (ST_LOAD) while the previous one runs (not RUN_IDLE).
  longint overlap_cycles = 0;
  integer min_overlap = 0;
  always @(posedge clk)
    if (rst_n && dut.u_ctl.state == 3 && dut.u_ctl.run_state != 0) overlap_cycles <= overlap_cycles + 1;

  // Cycles in which two operations run, one generating and the older one draining.
  longint follow_cycles = 0;
  integer min_follow = 0;
  always @(posedge clk) if (rst_n && dut.u_ctl.slot_valid == 2'b11) follow_cycles <= follow_cycles + 1;

  // PROFILE (printed with +debug)
  longint prof_combine = 0, prof_shared = 0, prof_reads = 0, prof_head_wait = 0, prof_info_full = 0;
  longint prof_writes = 0, prof_pending = 0, prof_tail = 0, prof_credit = 0, prof_between = 0;
  always @(posedge clk) if (rst_n) begin
    if (dut.u_exec.combine) prof_combine <= prof_combine + 1;
    if (dut.u_lanes.tap_ready) begin
      prof_shared <= prof_shared + $countones(dut.u_lanes.tap_share);
      prof_reads <= prof_reads + $countones(dut.u_lanes.tap_read);
    end
    if (dut.head_valid && !dut.u_lanes.tap_ready) prof_head_wait <= prof_head_wait + 1;
    if (dut.head_valid && !dut.info_push_ready) prof_info_full <= prof_info_full + 1;
    if (dut.head_valid && (dut.u_lanes.query_pending & dut.u_lanes.tap_read & ~dut.u_lanes.tap_done) != 0)
      prof_pending <= prof_pending + 1;
    if (dut.wr_valid && dut.wr_ready) prof_writes <= prof_writes + 1;
    if (dut.u_ctl.run_state == 0 && dut.u_ctl.slot_valid != 2'b00) prof_tail <= prof_tail + 1;
    if (dut.u_ctl.slot_valid == 2'b00) prof_between <= prof_between + 1;
    if (dut.u_gen.state == 2 && !dut.credit_ok) prof_credit <= prof_credit + 1;
  end

  // SETTINGS
  integer seed = 1;
  integer pressure = 20;  // percent of cycles a ready is low
  integer fill_latency = 40;
  integer fill_jitter = 40;
  integer fill_gap = 16;  // cycles per line on the memory side
  integer perf = 0;
  integer hash_k = 0;  // cycles per slice of the depth-cache hash, 0 for no limit
  real min_rate = 0.9;
  integer debug = 0;
  integer max_fills = -1;  // no limit
  integer errors = 0;
  integer checks = 0;

  function automatic bit chance(input integer percent);
    return ($urandom % 100) < percent;
  endfunction

  // SCRATCHPAD MODEL
  reg [511:0] spm_mem[0:8191];
  reg [511:0] rsp_pipe[0:3][0:3];
  reg rsp_pipe_valid[0:3][0:3];
  integer lane, st;

  always @(posedge clk) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      for (st = 3; st > 0; st = st - 1) begin
        rsp_pipe[lane][st] <= rsp_pipe[lane][st-1];
        rsp_pipe_valid[lane][st] <= rsp_pipe_valid[lane][st-1];
      end
      rsp_pipe_valid[lane][0] <= 1'b0;
      if (spm_req_valid[lane] && spm_req_ready[lane] && rst_n) begin
        if (spm_req_write[lane]) begin
          spm_mem[spm_req_addr[13*lane+:13]] <= spm_req_wdata[512*lane+:512];
        end else begin
          rsp_pipe[lane][0] <= spm_mem[spm_req_addr[13*lane+:13]];
          rsp_pipe_valid[lane][0] <= 1'b1;
        end
      end
      spm_req_ready[lane] <= !chance(pressure);
    end
  end

  always @(*) begin
    for (lane = 0; lane < 4; lane = lane + 1) begin
      spm_rsp_valid[lane] = rsp_pipe_valid[lane][3];
      spm_rsp_data[512*lane+:512] = rsp_pipe[lane][3];
    end
  end

  // MEMORY AND FILL RESPONDER
  reg [511:0] dram[longint];
  longint fill_addr_q[$];
  integer fill_spm_q[$];
  longint fill_due_q[$];
  longint cycle = 0;
  longint next_free = 0;
  integer fills = 0;
  integer w;
  longint chunk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    fill_done_valid <= 1'b0;
    if (!rst_n) begin
      fill_addr_q.delete();
      fill_spm_q.delete();
      fill_due_q.delete();
    end else if (fill_req_valid && fill_req_ready) begin
      fill_addr_q.push_back(fill_req_addr);
      fill_spm_q.push_back(fill_req_spm);
      fill_due_q.push_back(cycle + fill_latency + ($urandom % (fill_jitter + 1)));
    end
    fill_req_ready <= !chance(pressure);
    if (fill_due_q.size() > 0 && fill_due_q[0] <= cycle && next_free <= cycle) begin
      for (w = 0; w < 8; w = w + 1) begin
        chunk = (fill_addr_q[0] >> 6) + w;
        spm_mem[fill_spm_q[0]+w] <= dram.exists(chunk) ? dram[chunk] : 512'd0;
      end
      fill_done_valid <= 1'b1;
      next_free <= cycle + fill_gap;
      fills <= fills + 1;
      void'(fill_addr_q.pop_front());
      void'(fill_spm_q.pop_front());
      void'(fill_due_q.pop_front());
    end
  end

  // DEPTH-CACHE RESPONDER
  reg [511:0] sl_data[$];
  reg [16:0] sl_seq[$];
  reg sl_last[$];
  reg sl_null[$];
  reg win_hit_q[$];
  reg [7:0] win_start_q[$];
  longint win_due_q[$];
  integer lookups_done = 0;
  integer windows_sent = 0;
  integer hash_wait = 0;

  // With +hash_k the responder takes one slice every K cycles, like the hash, and answers a lookup
  // K + 40 cycles after its last slice.
  always @(posedge clk) begin
    if (hash_wait > 0) hash_wait = hash_wait - 1;
    if (dc_slice_valid && dc_slice_ready && rst_n) begin
      if (hash_k > 0) hash_wait = hash_k - 1;
      checks = checks + 1;
      if (sl_data.size() == 0) begin
        errors = errors + 1;
        $display("FAIL unexpected slice seq %0d", dc_slice_seq);
      end else begin
        if (dc_slice_null !== sl_null[0] || dc_slice_last !== sl_last[0] || dc_slice_seq !== sl_seq[0] ||
            (!sl_null[0] && dc_slice_data !== sl_data[0])) begin
          errors = errors + 1;
          $display("FAIL slice: got seq %0d null %0d last %0d, want seq %0d null %0d last %0d", dc_slice_seq,
                   dc_slice_null, dc_slice_last, sl_seq[0], sl_null[0], sl_last[0]);
        end
        if (sl_last[0]) begin
          lookups_done = lookups_done + 1;
          win_due_q.push_back(cycle + (hash_k > 0 ? hash_k + 40 : 0));
        end
        void'(sl_data.pop_front());
        void'(sl_seq.pop_front());
        void'(sl_last.pop_front());
        void'(sl_null.pop_front());
      end
    end
    dc_slice_ready <= !chance(pressure) && hash_wait == 0;
    if (dc_win_valid && dc_win_ready) begin
      windows_sent = windows_sent + 1;
      void'(win_hit_q.pop_front());
      void'(win_start_q.pop_front());
      void'(win_due_q.pop_front());
    end
    // A window taken in this cycle has already left the queues above, so the next one is at the front.
    if ((!dc_win_valid || dc_win_ready) && windows_sent < lookups_done
        && win_hit_q.size() > 0 && win_due_q.size() > 0 && win_due_q[0] <= cycle && !chance(pressure)) begin
      dc_win_valid <= 1'b1;
      dc_win_hit <= win_hit_q[0];
      dc_win_start <= win_start_q[0];
    end else if (dc_win_valid && dc_win_ready) begin
      dc_win_valid <= 1'b0;
    end
  end

  // RETIRE MONITOR
  integer ret_expect_tag[$];
  integer ret_expect_fault[$];
  integer outstanding = 0;
  integer retires = 0;
  longint first_retire_cycle = 0;
  longint first_retire_slices = 0;
  longint last_retire_cycle = 0;
  longint last_retire_slices = 0;
  always @(posedge clk) begin
    if (ret_valid && rst_n) begin
      if (retires == 0) begin
        first_retire_cycle = cycle;
        first_retire_slices = slices_seen;
      end
      last_retire_cycle = cycle;
      last_retire_slices = slices_seen;
      retires = retires + 1;
      if (debug)
        $display("%0d retire tag %0d fault %b, %0d slices, %0d fills", cycle, ret_tag, ret_fault, slices_seen,
                 fills);
      checks = checks + 1;
      if (ret_expect_tag.size() == 0) begin
        errors = errors + 1;
        $display("FAIL unexpected retire tag %0d", ret_tag);
      end else begin
        if (ret_tag !== ret_expect_tag[0][2:0] || ret_fault !== ret_expect_fault[0][4:0]) begin
          errors = errors + 1;
          $display("FAIL retire: got tag %0d fault %b, want tag %0d fault %b", ret_tag, ret_fault,
                   ret_expect_tag[0], ret_expect_fault[0]);
        end
        void'(ret_expect_tag.pop_front());
        void'(ret_expect_fault.pop_front());
      end
      outstanding = outstanding - 1;
    end
  end


  // COMMAND STREAM
  task automatic load_files(input string dir);
    integer fd, r;
    reg [31:0] cfg[0:63];
    integer n;
    reg [63:0] addr;
    reg [511:0] data;
    reg [31:0] a, b, c, d;
    fd = $fopen({dir, "/cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/cfg.txt", dir);
    n = 0;
    while (!$feof(fd) && n < 56) begin
      r = $fscanf(fd, "%h", cfg[n]);
      if (r == 1) n = n + 1;
    end
    $fclose(fd);
    job_cfg = {BW_JOB_W{1'b0}};
    job_cfg[BW_JOB_VIEWS+:BW_JOB_VIEWS_W] = cfg[0][2:0];
    job_cfg[BW_JOB_MAP_W+:BW_JOB_MAP_W_W] = cfg[1][8:0];
    job_cfg[BW_JOB_MAP_H+:BW_JOB_MAP_H_W] = cfg[2][8:0];
    job_cfg[BW_JOB_CHANNELS+:BW_JOB_CHANNELS_W] = cfg[3][8:0];
    job_cfg[BW_JOB_HYPS+:BW_JOB_HYPS_W] = cfg[4][8:0];
    job_cfg[BW_JOB_LOG2R+:BW_JOB_LOG2R_W] = cfg[5][1:0];
    job_cfg[BW_JOB_INVD_BASE+:32] = cfg[6];
    job_cfg[BW_JOB_INVD_STEP+:32] = cfg[7];
    for (n = 0; n < 36; n = n + 1) job_cfg[BW_JOB_HOMO_M+32*n+:32] = cfg[8+n];
    for (n = 0; n < 12; n = n + 1) job_cfg[BW_JOB_HOMO_B+32*n+:32] = cfg[44+n];
    fd = $fopen({dir, "/spm.txt"}, "r");
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h\n", addr, data);
      if (r == 2) spm_mem[addr[12:0]] = data;
    end
    $fclose(fd);
    fd = $fopen({dir, "/dram.txt"}, "r");
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h\n", addr, data);
      if (r == 2) dram[addr] = data;
    end
    $fclose(fd);
    fd = $fopen({dir, "/slices.txt"}, "r");
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h %h %h\n", a, b, c, data);
      if (r == 4) begin
        sl_null.push_back(a[0]);
        sl_last.push_back(b[0]);
        sl_seq.push_back(c[16:0]);
        sl_data.push_back(data);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/wins.txt"}, "r");
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%h %h\n", a, b);
      if (r == 2) begin
        win_hit_q.push_back(a[0]);
        win_start_q.push_back(b[7:0]);
      end
    end
    $fclose(fd);

    // A lookup without its window would hold the operation in its load for ever, so a case whose
    // files disagree stops here.
    n = 0;
    foreach (sl_last[i]) if (sl_last[i]) n = n + 1;
    if (n != win_hit_q.size()) $fatal(1, "%s: %0d lookups but %0d windows", dir, n, win_hit_q.size());
  endtask

  task automatic wait_retired();
    integer spin;
    spin = 0;
    while (outstanding != 0 || !idle) begin
      @(posedge clk);
      spin = spin + 1;
      if (debug && spin % 5000 == 0)
        $display("%0d waiting: outstanding %0d ctl %0d gen %0d homo %0d tapin %0d tag %0d head %0d lanes %0d info %0d exec %0d",
                 cycle, outstanding, dut.ctl_idle, dut.gen_busy, dut.homo_flight, dut.tap_in_valid, dut.tag_busy,
                 dut.head_valid, dut.lanes_busy, dut.info_valid, dut.exec_busy);
    end
  endtask

  longint op_start_cycle;
  longint op_cycles;

  task automatic run(input string dir);
    integer fd, r;
    string cmd;
    reg [255:0] desc;
    reg [511:0] data;
    reg [63:0] a, b, c, d;
    fd = $fopen({dir, "/cmds.txt"}, "r");
    while (!$feof(fd)) begin
      r = $fscanf(fd, "%s", cmd);
      if (r != 1) break;
      if (cmd == "op") begin
        r = $fscanf(fd, "%h %h %h %h\n", desc, a, b, c);
        if (debug) $display("%0d issue tag %0d", cycle, a);
        while (chance(pressure)) begin
          op_valid <= 0;
          @(posedge clk);
        end
        op_valid <= 1;
        op_desc <= desc;
        op_tag <= a[2:0];
        op_skip <= b[0];
        op_seq <= c[16:0];
        @(negedge clk);
        while (!op_ready) @(negedge clk);
        outstanding = outstanding + 1;
        @(posedge clk);
        op_start_cycle = cycle;
      end else if (cmd != "op" && cmd != "ret" && op_valid) begin
        op_valid <= 0;
        @(posedge clk);
      end
      if (cmd == "op") begin
      end else if (cmd == "ret") begin
        r = $fscanf(fd, "%h %h\n", a, b);
        ret_expect_tag.push_back(a);
        ret_expect_fault.push_back(b);
      end else if (cmd == "wait") begin
        if (debug) $display("%0d wait", cycle);
        wait_retired();
        op_cycles = cycle - op_start_cycle;
      end else if (cmd == "spmw") begin
        r = $fscanf(fd, "%h %h\n", a, data);
        spm_mem[a[12:0]] = data;
      end else if (cmd == "dramw") begin
        r = $fscanf(fd, "%h %h\n", a, data);
        dram[a] = data;
      end else if (cmd == "wnote") begin
        r = $fscanf(fd, "%h %h %h %h\n", a, b, c, d);
        wnote_valid <= 1;
        wnote_spm_base <= a[12:0];
        wnote_spm_len <= b[12:0];
        wnote_dram_base <= c[39:0];
        wnote_dram_bytes <= d[31:0];
        @(posedge clk);
        wnote_valid <= 0;
      end else if (cmd == "check") begin
        r = $fscanf(fd, "%h %h\n", a, data);
        checks = checks + 1;
        if (spm_mem[a[12:0]] !== data) begin
          errors = errors + 1;
          if (errors < 20) $display("FAIL word %h: got %h\n  want %h", a[12:0], spm_mem[a[12:0]], data);
        end
      end else if (cmd == "abort") begin
        r = $fscanf(fd, "%h\n", a);
        repeat (a) @(posedge clk);
        abort <= 1;
        @(posedge clk);
        while (!idle) @(posedge clk);
        abort <= 0;
        ret_expect_tag.delete();
        ret_expect_fault.delete();
        outstanding = 0;
        job_start <= 1;
        @(posedge clk);
        job_start <= 0;
      end else if (cmd == "reset") begin
        r = $fscanf(fd, "%h\n", a);
        repeat (a) @(posedge clk);
        rst_n <= 0;
        ret_expect_tag.delete();
        ret_expect_fault.delete();
        outstanding = 0;
        repeat (3) @(posedge clk);
        rst_n <= 1;
      end else if (cmd == "end") begin
        break;
      end
    end
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    string dir;
    integer guard;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/smp/case1";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("pressure=%d", pressure));
    void'($value$plusargs("latency=%d", fill_latency));
    void'($value$plusargs("jitter=%d", fill_jitter));
    if ($test$plusargs("perf")) perf = 1;
    void'($value$plusargs("hash_k=%d", hash_k));
    void'($value$plusargs("fill_gap=%d", fill_gap));
    void'($value$plusargs("min_overlap=%d", min_overlap));
    void'($value$plusargs("min_follow=%d", min_follow));
    void'($value$plusargs("min_rate=%f", min_rate));
    void'($value$plusargs("max_fills=%d", max_fills));
    if ($test$plusargs("debug")) debug = 1;
    load_files(dir);
    repeat (4) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    job_start <= 1;
    @(posedge clk);
    job_start <= 0;
    run(dir);
    if (sl_data.size() != 0) begin
      errors = errors + 1;
      $display("FAIL %0d slices never sent", sl_data.size());
    end
    if (ret_expect_tag.size() != 0) begin
      errors = errors + 1;
      $display("FAIL %0d retires missing", ret_expect_tag.size());
    end
    // One operation is timed from its issue. A stream of operations is timed from the first retire to
    // the last, so that the first batch's own hash, which nothing hides, is left out.
    if (perf) begin
      real rate;
      longint measured;
      measured = slices_seen;
      if (retires > 1) begin
        op_cycles = last_retire_cycle - first_retire_cycle;
        measured = last_retire_slices - first_retire_slices;
      end
      rate = real'(measured) / real'(op_cycles);
      $display("smp throughput: %0d slices in %0d cycles over %0d operations, %0d fills, %f slices per cycle",
               measured, op_cycles, retires, fills, rate);
      if (rate < min_rate) begin
        errors = errors + 1;
        $display("FAIL throughput below %f slices per cycle", min_rate);
      end
    end
    if (min_overlap > 0) begin
      checks = checks + 1;
      $display("smp: %0d cycles of loading under a running operation", overlap_cycles);
      if (overlap_cycles < min_overlap) begin
        errors = errors + 1;
        $display("FAIL no operation loaded while another ran");
      end
    end
    if (min_follow > 0) begin
      checks = checks + 1;
      $display("smp: %0d cycles of two operations running", follow_cycles);
      if (follow_cycles < min_follow) begin
        errors = errors + 1;
        $display("FAIL no operation followed another into the pipeline");
      end
    end
    if (max_fills >= 0) begin
      checks = checks + 1;
      $display("smp: %0d fills", fills);
      if (fills > max_fills) begin
        errors = errors + 1;
        $display("FAIL %0d fills, at most %0d expected", fills, max_fills);
      end
    end
    if (debug)
      $display("profile: %0d combines, %0d shared, %0d reads, %0d head waits (%0d info full, %0d on fills), %0d writes, %0d tail, %0d between, %0d credit",
               prof_combine, prof_shared, prof_reads, prof_head_wait, prof_info_full, prof_pending, prof_writes,
               prof_tail, prof_between, prof_credit);
    $display("smp: %0d checks, %0d mismatches", checks, errors);
    if (errors != 0 || checks == 0) $fatal(1, "smp test failed");
    $finish;
  end

  initial begin
    integer guard;
    guard = 0;
    while (guard < 500000) begin
      @(posedge clk);
      guard = guard + 1;
    end
    $display("FAIL watchdog: %0d outstanding, %0d retired, %0d of %0d windows sent, %0d slices left, ctl %0d run %0d gen %0d idle %0d",
             outstanding, retires, windows_sent, lookups_done, sl_data.size(), dut.u_ctl.state, dut.u_ctl.run_state,
             dut.u_gen.state, idle);
    $fatal(1, "timeout");
  end

endmodule
