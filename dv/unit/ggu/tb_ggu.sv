// Testbench of the Gaussian unit with a scratchpad model, backpressure and abort.
module tb_ggu;

  parameter PIPES = 2;

  localparam ITEM_W = 1091;
  localparam EXP_W = 1106;
  localparam MAX_ITEMS = 4000;
  localparam MAX_JOBS = 64;
  localparam RD_LAT = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  integer passed = 0;
  integer failed = 0;
  integer ready_pct = 100;
  bit     perf_mode = 0;
  integer cycle = 0;
  integer first_out = -1;
  integer last_out = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS FILE
  reg [2585:0] cfgs[0:MAX_JOBS-1];
  reg [ITEM_W-1:0] items[0:MAX_ITEMS-1];
  reg [EXP_W-1:0] expect_rec[0:MAX_ITEMS-1];
  reg [1535:0] expect_sh[0:MAX_ITEMS-1];  // FP32 SH, coefficient j at 32 j
  integer item_job[0:MAX_ITEMS-1];
  integer jobs = 0;
  integer count = 0;

  task automatic load(input string path);
    integer fd;
    integer code;
    string kind;
    reg [2585:0] cfg_word;
    reg [ITEM_W-1:0] item_word;
    reg [EXP_W-1:0] expect_word;
    reg [1535:0] sh_word;
    begin
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      forever begin
        code = $fscanf(fd, "%s", kind);
        if (code != 1 || kind == "E") break;
        if (kind == "C") begin
          code = $fscanf(fd, "%h", cfg_word);
          cfgs[jobs] = cfg_word;
          jobs = jobs + 1;
        end else begin
          code = $fscanf(fd, "%h %h %h", item_word, expect_word, sh_word);
          items[count] = item_word;
          expect_rec[count] = expect_word;
          expect_sh[count] = sh_word;
          item_job[count] = jobs - 1;
          count = count + 1;
        end
      end
      $fclose(fd);
    end
  endtask

  // DUT
  reg  [2585:0] job_cfg;
  reg           abort = 1'b0;
  wire          idle;
  reg  [   1:0] gin_valid = 2'b00;
  wire [   1:0] gin_ready;
  reg  [ 159:0] gin_item;
  wire [   1:0] gout_valid;
  reg  [   1:0] gout_ready;
  wire [2175:0] gout_rec;
  wire [3071:0] gout_sh;
  wire [  33:0] gout_pix;
  wire [   1:0] gout_fault;
  wire [   3:0] spm_req_valid;
  reg  [   3:0] spm_req_ready;
  wire [   3:0] spm_req_write;
  wire [  51:0] spm_req_addr;
  wire [2047:0] spm_req_wdata;
  wire [ 255:0] spm_req_wstrb;
  wire [   3:0] spm_rsp_valid;
  wire [2047:0] spm_rsp_data;
  wire [   1:0] perf_gauss;

  bw_ggu #(
      .PIPES(PIPES)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .abort        (abort),
      .idle         (idle),
      .gin_valid    (gin_valid),
      .gin_ready    (gin_ready),
      .gin_item     (gin_item),
      .gout_valid   (gout_valid),
      .gout_ready   (gout_ready),
      .gout_rec     (gout_rec),
      .gout_sh      (gout_sh),
      .gout_pix     (gout_pix),
      .gout_fault   (gout_fault),
      .spm_req_valid(spm_req_valid),
      .spm_req_ready(spm_req_ready),
      .spm_req_write(spm_req_write),
      .spm_req_addr (spm_req_addr),
      .spm_req_wdata(spm_req_wdata),
      .spm_req_wstrb(spm_req_wstrb),
      .spm_rsp_valid(spm_rsp_valid),
      .spm_rsp_data (spm_rsp_data),
      .perf_gauss   (perf_gauss)
  );

  // WATCHDOG
  // A unit that stops taking items or giving results ends the run as a failure.
  integer quiet = 0;

  always @(posedge clk) begin
    if (!rst_n || |(gin_valid & gin_ready) || |(gout_valid & gout_ready)) quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet == 5000) begin
      $display("FAIL no progress for 5000 cycles");
      $display("tb_ggu: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // SCRATCHPAD MODEL
  // One read lane per tile-region bank, each with its own backpressure.
  reg [511:0] spm[0:8191];
  integer k;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      reg [RD_LAT-1:0] rd_valid_pipe = '0;
      reg [511:0] rd_data_pipe[0:RD_LAT-1];
      wire [12:0] addr = spm_req_addr[13*lane+:13];

      always @(posedge clk) begin
        spm_req_ready[lane] <= ($urandom_range(99) < ready_pct);
        rd_valid_pipe <= rst_n ? {rd_valid_pipe[RD_LAT-2:0], 1'b0} : {RD_LAT{1'b0}};
        for (k = RD_LAT - 1; k > 0; k = k - 1) rd_data_pipe[k] <= rd_data_pipe[k-1];
        if (rst_n && spm_req_valid[lane] && spm_req_ready[lane]) begin
          if (spm_req_write[lane]) begin
            failed = failed + 1;
            $display("FAIL the Gaussian unit wrote the scratchpad");
          end
          if (addr[1:0] != lane) begin
            failed = failed + 1;
            $display("FAIL lane %0d read word %h", lane, addr);
          end
          rd_valid_pipe[0] <= 1'b1;
          rd_data_pipe[0]  <= spm[addr];
        end
      end

      assign spm_rsp_valid[lane] = rd_valid_pipe[RD_LAT-1];
      assign spm_rsp_data[512*lane+:512] = rd_data_pipe[RD_LAT-1];
    end
  endgenerate

  always @(posedge clk) begin
    gout_ready[0] <= ($urandom_range(99) < ready_pct);
    gout_ready[1] <= ($urandom_range(99) < ready_pct);
  end

  // RESULT CHECK
  integer received = 0;
  integer expected_next = 0;
  bit checking = 1'b1;
  integer stray = 0;

  task automatic take(input integer out);
    if (first_out < 0) first_out = cycle;
    last_out = cycle;
    if (perf_mode) begin
      // the rate run repeats one item and checks only the count
    end else if (!checking) begin
      stray = stray + 1;
    end else if ({gout_fault[out], gout_pix[17*out+:17], gout_rec[1088*out+:1088]}
                 !== expect_rec[expected_next]) begin
      failed = failed + 1;
      if (failed <= 10) $display("FAIL item %0d", expected_next);
    end else if (gout_sh[1536*out+:1536] !== expect_sh[expected_next]) begin
      failed = failed + 1;
      if (failed <= 10) $display("FAIL item %0d, FP32 SH", expected_next);
    end else begin
      passed = passed + 1;
    end
    expected_next = expected_next + 1;
  endtask

  // Lane 1 is taken only together with lane 0.
  always @(posedge clk) begin
    if (rst_n && gout_valid[0] && gout_ready[0]) begin
      take(0);
      if (gout_valid[1] && gout_ready[1]) take(1);
    end
  end

  // DRIVER
  function automatic [79:0] gin_word(input integer index);
    reg [ITEM_W-1:0] item;
    reg [12:0] row;
    begin
      item = items[index];
      row = 13'h0100 + 13'(2 * (index % 1024));
      spm[row] = item[67+:512];
      spm[row+1] = item[579+:512];
      gin_word = {item[50+:17], row, item[18+:32], item[9+:9], item[0+:9]};
    end
  endfunction

  task automatic send(input integer index);
    begin
      @(negedge clk);
      gin_item  = {80'd0, gin_word(index)};
      gin_valid = 2'b01;
      @(posedge clk);
      while (!gin_ready[0]) @(posedge clk);
      @(negedge clk);
      gin_valid = 2'b00;
    end
  endtask

  // Rate runs present two items a cycle and move on by what was taken.
  task automatic stream(input integer first, input integer last);
    integer next;
    begin
      next = first;
      while (next < last) begin
        @(negedge clk);
        gin_item[0+:80] = gin_word(next);
        gin_valid = 2'b01;
        if (next + 1 < last) begin
          gin_item[80+:80] = gin_word(next + 1);
          gin_valid = 2'b11;
        end
        @(posedge clk);
        next = next + (gin_valid[0] && gin_ready[0]) + (gin_valid[1] && gin_ready[1] && gin_ready[0]);
      end
      @(negedge clk);
      gin_valid = 2'b00;
    end
  endtask

  integer sent;
  integer job;
  integer seed;
  string  path;
  integer wait_cycles;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    perf_mode = $test$plusargs("perf");
    load(path);
    job_cfg  = cfgs[0];
    gin_item = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    sent = 0;
    for (job = 0; job < jobs; job = job + 1) begin
      while (expected_next < sent) @(posedge clk);
      job_cfg = cfgs[job];
      repeat (3) @(posedge clk);
      if (perf_mode) begin
        integer last;
        last = sent;
        while (last < count && item_job[last] == job) last = last + 1;
        stream(sent, last);
        sent = last;
      end else begin
        while (sent < count && item_job[sent] == job) begin
          send(sent);
          sent = sent + 1;
        end
      end

      // abort in mid-traffic after the second job, then resume cleanly
      if (job == 1) begin
        while (expected_next < sent) @(posedge clk);
        checking = 1'b0;
        fork
          begin
            integer junk;
            for (junk = 0; junk < 6; junk = junk + 1) send(junk);
          end
          begin
            repeat (7) @(posedge clk);
          end
        join_any
        @(negedge clk);
        abort = 1'b1;
        gin_valid = 2'b00;
        disable fork;
        wait_cycles = 0;
        while (!idle && wait_cycles < 1000) begin
          @(posedge clk);
          wait_cycles = wait_cycles + 1;
        end
        @(negedge clk);
        abort = 1'b0;
        if (!idle) begin
          failed = failed + 1;
          $display("FAIL not idle after abort");
        end
        repeat (5) @(posedge clk);
        if (stray != 0) $display("note: %0d results taken before the abort", stray);
        expected_next = sent;
        checking = 1'b1;
        if (|gout_valid) begin
          failed = failed + 1;
          $display("FAIL result left over after abort");
        end
      end
    end
    wait_cycles = 0;
    while (expected_next < count && wait_cycles < 50000) begin
      @(posedge clk);
      wait_cycles = wait_cycles + 1;
    end
    repeat (20) @(posedge clk);
    if (expected_next != count) begin
      failed = failed + 1;
      $display("FAIL %0d results of %0d", expected_next, count);
    end
    if (!idle) begin
      failed = failed + 1;
      $display("FAIL not idle at the end");
    end
    if (perf_mode) begin
      $display(
          "ggu-port-rate: %0d Gaussians in %0d cycles from first to last result, %0.3f per cycle",
          expected_next, last_out - first_out + 1, (expected_next - 1.0) / (last_out - first_out));
      if ((expected_next - 1.0) / (last_out - first_out) < 1.8) begin
        $display("FAIL rate at the unit ports below 1.8 Gaussians per cycle");
        failed = failed + 1;
      end else begin
        passed = passed + 1;
      end
    end
    $display("tb_ggu: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
