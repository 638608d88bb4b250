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
          code = $fscanf(fd, "%h %h", item_word, expect_word);
          items[count] = item_word;
          expect_rec[count] = expect_word;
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
  reg           gin_valid = 1'b0;
  wire          gin_ready;
  reg  [  79:0] gin_item;
  wire          gout_valid;
  reg           gout_ready;
  wire [1087:0] gout_rec;
  wire [  16:0] gout_pix;
  wire          gout_fault;
  wire          spm_req_valid;
  reg           spm_req_ready;
  wire          spm_req_write;
  wire [  12:0] spm_req_addr;
  wire [ 511:0] spm_req_wdata;
  wire [  63:0] spm_req_wstrb;
  wire          spm_rsp_valid;
  wire [ 511:0] spm_rsp_data;
  wire          perf_gauss;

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
    if (!rst_n || (gin_valid && gin_ready) || (gout_valid && gout_ready)) quiet <= 0;
    else quiet <= quiet + 1;
    if (quiet == 5000) begin
      $display("FAIL no progress for 5000 cycles");
      $display("tb_ggu: %0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // SCRATCHPAD MODEL
  reg [511:0] spm[0:8191];
  reg [RD_LAT-1:0] rd_valid_pipe = '0;
  reg [511:0] rd_data_pipe[0:RD_LAT-1];
  integer k;

  always @(posedge clk) begin
    spm_req_ready <= ($urandom_range(99) < ready_pct);
    gout_ready <= ($urandom_range(99) < ready_pct);
    rd_valid_pipe <= rst_n ? {rd_valid_pipe[RD_LAT-2:0], 1'b0} : {RD_LAT{1'b0}};
    for (k = RD_LAT - 1; k > 0; k = k - 1) rd_data_pipe[k] <= rd_data_pipe[k-1];
    if (rst_n && spm_req_valid && spm_req_ready) begin
      if (spm_req_write) begin
        failed = failed + 1;
        $display("FAIL the Gaussian unit wrote the scratchpad");
      end
      rd_valid_pipe[0] <= 1'b1;
      rd_data_pipe[0]  <= spm[spm_req_addr];
    end
  end

  assign spm_rsp_valid = rd_valid_pipe[RD_LAT-1];
  assign spm_rsp_data  = rd_data_pipe[RD_LAT-1];

  // RESULT CHECK
  integer received = 0;
  integer expected_next = 0;
  bit checking = 1'b1;
  integer stray = 0;

  always @(posedge clk) begin
    if (rst_n && gout_valid && gout_ready) begin
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      if (perf_mode) begin
        // the rate run repeats one item and checks only the count
      end else if (!checking) begin
        stray = stray + 1;
      end else if ({gout_fault, gout_pix, gout_rec} !== expect_rec[expected_next]) begin
        failed = failed + 1;
        if (failed <= 10) $display("FAIL item %0d", expected_next);
      end else begin
        passed = passed + 1;
      end
      expected_next = expected_next + 1;
    end
  end

  // DRIVER
  task automatic send(input integer index);
    reg [ITEM_W-1:0] item;
    reg [12:0] row;
    begin
      item = items[index];
      row = 13'h0100 + 13'(2 * (index % 1024));
      spm[row] = item[67+:512];
      spm[row+1] = item[579+:512];
      @(negedge clk);
      gin_item  = {item[50+:17], row, item[18+:32], item[9+:9], item[0+:9]};
      gin_valid = 1'b1;
      @(posedge clk);
      while (!gin_ready) @(posedge clk);
      @(negedge clk);
      gin_valid = 1'b0;
    end
  endtask

  // Rate runs hold gin_valid high and present the next item right after each
  // acceptance.
  task automatic stream(input integer index);
    reg [ITEM_W-1:0] item;
    reg [12:0] row;
    begin
      item = items[index];
      row = 13'h0100 + 13'(2 * (index % 1024));
      spm[row] = item[67+:512];
      spm[row+1] = item[579+:512];
      @(negedge clk);
      gin_item  = {item[50+:17], row, item[18+:32], item[9+:9], item[0+:9]};
      gin_valid = 1'b1;
      @(posedge clk);
      while (!gin_ready) @(posedge clk);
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
      while (sent < count && item_job[sent] == job) begin
        if (perf_mode) stream(sent);
        else send(sent);
        sent = sent + 1;
      end
      if (perf_mode) begin
        @(negedge clk);
        gin_valid = 1'b0;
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
        gin_valid = 1'b0;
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
        if (gout_valid) begin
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
