// Testbench of the conversion core: file-driven items, in-order checks, rate.
module tb_ggu_core;

  parameter PIPES = 32;
  parameter HAS_SH23 = 1;

  localparam ITEM_W = 1091;
  localparam EXP_W = 1106;
  localparam MAX_ITEMS = 20000;
  localparam MAX_JOBS = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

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
  reg  [   1:0] in_valid;
  wire          in_ready;
  reg  [2181:0] in_item;
  wire [   1:0] out_valid;
  reg           out_ready;
  wire [2175:0] out_rec;
  wire [2879:0] out_sh;
  wire [  33:0] out_pix;
  wire [   1:0] out_fault;
  wire          busy;
  reg           flush;

  bw_ggu_core #(
      .PIPES   (PIPES),
      .HAS_SH23(HAS_SH23)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .job_cfg  (job_cfg),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_item  (in_item),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_rec  (out_rec),
      .out_sh   (out_sh),
      .out_pix  (out_pix),
      .out_fault(out_fault),
      .busy     (busy)
  );

  // RESULT CHECK
  integer received = 0;
  integer passed = 0;
  integer failed = 0;
  integer dump_fd = 0;
  integer first_out = -1;
  integer last_out = 0;
  integer cycle = 0;
  bit perf_mode = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check_one(input [1087:0] rec, input [1439:0] sh, input [16:0] pix,
                           input fault);
    reg [EXP_W-1:0] got;
    begin
      got = {fault, pix, rec};
      if (dump_fd != 0) $fdisplay(dump_fd, "%0d %h", received, got);
      if (!perf_mode) begin
        if (received >= count) begin
          failed = failed + 1;
          $display("FAIL extra result %0d", received);
        end else if (got !== expect_rec[received]) begin
          failed = failed + 1;
          if (failed <= 10) begin
            $display("FAIL item %0d job %0d", received, item_job[received]);
            $display("  got  %h", got);
            $display("  want %h", expect_rec[received]);
          end
        end else if (sh !== expect_sh[received][1535:96]) begin
          failed = failed + 1;
          if (failed <= 10) begin
            $display("FAIL item %0d job %0d, FP32 SH", received, item_job[received]);
            $display("  got  %h", sh);
            $display("  want %h", expect_sh[received][1535:96]);
          end
        end else begin
          passed = passed + 1;
        end
      end
      if (first_out < 0) first_out = cycle;
      last_out = cycle;
      received = received + 1;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && out_ready) begin
      if (out_valid[0]) check_one(out_rec[1087:0], out_sh[1439:0], out_pix[16:0], out_fault[0]);
      if (out_valid[1])
        check_one(out_rec[2175:1088], out_sh[2879:1440], out_pix[33:17], out_fault[1]);
    end
  end

  // BACKPRESSURE
  integer ready_pct = 100;
  integer gap_pct = 0;

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < ready_pct);
  end

  // DRIVER
  integer sent;
  integer job;
  integer seed;
  integer perf_count;
  string  path;
  string  dump_path;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if ($value$plusargs("dump=%s", dump_path)) dump_fd = $fopen(dump_path, "w");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 0;
    perf_mode = $test$plusargs("perf");
    load(path);
    in_valid = 2'b00;
    in_item  = '0;
    flush    = 1'b0;
    job_cfg  = cfgs[0];
    out_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    sent = 0;
    for (job = 0; job < jobs; job = job + 1) begin
      while (received < sent) @(posedge clk);
      job_cfg <= cfgs[job];
      repeat (3) @(posedge clk);
      while (sent < count && item_job[sent] == job) begin
        @(negedge clk);
        in_valid = 2'b00;
        if ($urandom_range(99) >= gap_pct) begin
          in_item[ITEM_W-1:0] = items[sent];
          in_valid[0] = 1'b1;
          if (sent + 1 < count && item_job[sent+1] == job && $urandom_range(99) >= gap_pct) begin
            in_item[2*ITEM_W-1:ITEM_W] = items[sent+1];
            in_valid[1] = 1'b1;
          end
        end
        @(posedge clk);
        while (in_valid != 2'b00 && !in_ready) @(posedge clk);
        if (in_valid[0]) sent = sent + 1;
        if (in_valid[1]) sent = sent + 1;
      end
      @(negedge clk);
      in_valid = 2'b00;
    end
    begin : drain
      integer wait_cycles;
      wait_cycles = 0;
      while (received < sent && wait_cycles < 20000) begin
        @(posedge clk);
        wait_cycles = wait_cycles + 1;
      end
    end
    repeat (40) @(posedge clk);
    if (received != count) begin
      failed = failed + 1;
      $display("FAIL received %0d of %0d results", received, count);
    end
    if (busy) begin
      failed = failed + 1;
      $display("FAIL core still busy after the last result");
    end
    if (perf_mode) begin
      perf_count = received;
      $display("ggu-rate: %0d Gaussians in %0d cycles from first to last result, %0.3f per cycle",
               perf_count, last_out - first_out + 1, (perf_count - 2.0) / (last_out - first_out));
      if ((perf_count - 2.0) / (last_out - first_out) < 1.8) begin
        $display("FAIL rate below 1.8 Gaussians per cycle");
        failed = failed + 1;
      end else begin
        passed = passed + 1;
      end
    end
    if (dump_fd != 0) $fclose(dump_fd);
    $display("tb_ggu_core: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
