`timescale 1ns / 1ps
module tb_wr;

  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam logic [39:0] WIN_BASE = 40'hAB_0000_0000;
  localparam int WIN_BEATS = 16384;
  localparam int SLV_LO = 'h7F000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  string dir;
  int seed = 1;
  int lat_min = 10;
  int lat_max = 300;
  int stall_pct = 20;
  int failures = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic [BW_JOB_W-1:0] job_cfg = '0;
  logic job_start = 1'b0;
  logic abort = 1'b0;
  logic idle;
  logic wr_in_valid = 1'b0;
  logic wr_in_ready;
  logic [1:0] wr_in_kind = '0;
  logic [BW_GREC_W-1:0] wr_in_rec = '0;
  logic [16:0] wr_in_pix = '0;
  logic [31:0] wr_in_aux = '0;
  logic wr_flush_done;
  logic [1:0] wr_flush_resp;
  logic wr_aw_valid;
  logic wr_aw_ready;
  logic [39:0] wr_aw_addr;
  logic [3:0] wr_aw_len;
  logic wr_w_valid;
  logic wr_w_ready;
  logic [255:0] wr_w_data;
  logic [31:0] wr_w_strb;
  logic wr_w_last;
  logic wr_b_valid;
  logic [1:0] wr_b_resp;
  logic perf_record;

  bw_wr dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .job_start(job_start),
      .abort(abort),
      .idle(idle),
      .wr_in_valid(wr_in_valid),
      .wr_in_ready(wr_in_ready),
      .wr_in_kind(wr_in_kind),
      .wr_in_rec(wr_in_rec),
      .wr_in_pix(wr_in_pix),
      .wr_in_aux(wr_in_aux),
      .wr_flush_done(wr_flush_done),
      .wr_flush_resp(wr_flush_resp),
      .wr_aw_valid(wr_aw_valid),
      .wr_aw_ready(wr_aw_ready),
      .wr_aw_addr(wr_aw_addr),
      .wr_aw_len(wr_aw_len),
      .wr_w_valid(wr_w_valid),
      .wr_w_ready(wr_w_ready),
      .wr_w_data(wr_w_data),
      .wr_w_strb(wr_w_strb),
      .wr_w_last(wr_w_last),
      .wr_b_valid(wr_b_valid),
      .wr_b_resp(wr_b_resp),
      .perf_record(perf_record)
  );

  // WRITE SLAVE
  // Bursts as the DMA passes them: address first, data in address order,
  // responses in order after a random latency.
  logic [255:0] mem[WIN_BEATS];
  typedef struct packed {
    logic [39:0] addr;
    logic [3:0] len;
  } aw_t;
  aw_t aws[$];
  longint b_due[$];
  logic [1:0] b_resp_q[$];
  int beat = 0;
  logic [1:0] burst_resp = 2'b00;
  int full_bursts = 0;
  logic [31:0] burst_strb_and = '1;
  int bursts = 0;
  int outstanding = 0;

  function automatic logic [1:0] resp_of(input logic [39:0] addr);
    longint off = longint'(addr) - longint'(WIN_BASE);
    if (off < 0 || off >= WIN_BEATS * 32) return 2'b11;
    if (off >= SLV_LO) return 2'b10;
    return 2'b00;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_aw_ready <= 1'b0;
      wr_w_ready <= 1'b0;
      wr_b_valid <= 1'b0;
    end else begin
      if (wr_aw_valid && wr_aw_ready) begin
        aw_t a;
        a.addr = wr_aw_addr;
        a.len = wr_aw_len;
        aws.push_back(a);
        outstanding++;
        if (wr_aw_addr[4:0] != 0 || (wr_aw_addr[11:0] + 32 * (wr_aw_len + 1)) > 4096) begin
          $display("ERROR: bad burst %h len %0d", wr_aw_addr, wr_aw_len);
          failures++;
        end
      end
      if (wr_w_valid && wr_w_ready) begin
        if (aws.size() == 0) begin
          $display("ERROR: write data before address");
          failures++;
        end else begin
          logic [39:0] a;
          logic [1:0] r;
          a = aws[0].addr + 40'(32 * beat);
          r = resp_of(a);
          if (r == 2'b00) begin
            for (int i = 0; i < 32; i++)
            if (wr_w_strb[i]) mem[(a-WIN_BASE)>>5][8*i+:8] = wr_w_data[8*i+:8];
          end
          burst_strb_and = burst_strb_and & wr_w_strb;
          if (wr_w_last != (beat == int'(aws[0].len))) begin
            $display("ERROR: wlast wrong at beat %0d", beat);
            failures++;
          end
          if (wr_w_last) begin
            if (aws[0].len == 4'd15 && aws[0].addr[8:0] == 0 && burst_strb_and == '1)
              full_bursts++;
            else if ($test$plusargs("trace"))
              $display("%0d partial burst %h len %0d", cycle, aws[0].addr, aws[0].len);
            bursts++;
            b_due.push_back(cycle + longint'($urandom_range(lat_max, lat_min)));
            b_resp_q.push_back(burst_resp | r);
            void'(aws.pop_front());
            beat = 0;
            burst_resp = 2'b00;
            burst_strb_and = '1;
          end else begin
            beat++;
            burst_resp = burst_resp | r;
          end
        end
      end
      wr_b_valid <= 1'b0;
      if (b_due.size() != 0 && b_due[0] <= cycle) begin
        wr_b_valid <= 1'b1;
        wr_b_resp <= b_resp_q.pop_front();
        void'(b_due.pop_front());
        outstanding--;
      end
      wr_aw_ready <= ($urandom_range(99) >= stall_pct);
      // The DMA passes data only for a burst whose address it has sent.
      wr_w_ready <= ($urandom_range(99) >= stall_pct) && (aws.size() != 0);
    end
  end

  // CASE DATA
  logic [39:0] cfg[7];
  logic [1139:0] items[8192];
  logic [3:0] flush_exp[256];
  logic [255:0] mem_exp[WIN_BEATS];
  logic [31:0] mem_care[WIN_BEATS];
  int flushes = 0;
  int item_index;

  always @(posedge clk) begin
    if (rst_n && wr_flush_done) begin
      checks++;
      if (wr_flush_resp != flush_exp[flushes][1:0]) begin
        $display("ERROR: flush %0d response %0d, expected %0d", flushes, wr_flush_resp,
                 flush_exp[flushes]);
        failures++;
      end
      checks++;
      if (outstanding != 0 || aws.size() != 0) begin
        $display("ERROR: flush %0d answered with %0d writes outstanding", flushes, outstanding);
        failures++;
      end
      flushes++;
    end
  end

  task automatic drive_items();
    for (item_index = 0; item_index < int'(cfg[4]); item_index++) begin
      if ($urandom_range(3) == 0) repeat ($urandom_range(4)) @(negedge clk);
      wr_in_valid = 1'b1;
      wr_in_kind = items[item_index][1138:1137];
      wr_in_pix = items[item_index][1136:1120];
      wr_in_aux = items[item_index][1119:1088];
      wr_in_rec = items[item_index][1087:0];
      #0.5;
      while (!wr_in_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      wr_in_valid = 1'b0;
    end
  endtask

  // ABORT IN MID-TRAFFIC
  int abort_at = 0;
  initial begin
    int waited;
    if ($value$plusargs("abort_at=%d", abort_at)) begin
      wait (cycle == abort_at);
      @(negedge clk);
      abort = 1'b1;
      waited = 0;
      @(negedge clk);
      while (!idle && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      checks++;
      if (!idle) begin
        $display("ERROR: no idle within 20000 cycles of abort");
        failures++;
      end
      checks++;
      if (aws.size() != 0 || beat != 0 || outstanding != 0) begin
        $display("ERROR: idle with %0d bursts open and %0d responses due", aws.size(), outstanding);
        failures++;
      end
      $display("abort at cycle %0d: idle after %0d cycles, %0d bursts sent", abort_at, waited,
               bursts);
      $display("wr: %0d passed, %0d failed", checks - failures, failures);
      $finish;
    end
  end

  initial begin
    repeat (2000000) @(posedge clk);
    $display("ERROR: timeout at item %0d, %0d flushes", item_index, flushes);
    $display("wr: %0d passed, %0d failed", checks - failures, failures + 1);
    $finish;
  end

  initial begin
    int bad;
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "no +case");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($urandom(seed));
    $readmemh({dir, "/cfg.hex"}, cfg);
    $readmemh({dir, "/items.hex"}, items);
    $readmemh({dir, "/flush.hex"}, flush_exp);
    $readmemh({dir, "/mem_exp.hex"}, mem_exp);
    $readmemh({dir, "/mem_care.hex"}, mem_care);
    for (int w = 0; w < WIN_BEATS; w++) mem[w] = '0;
    job_cfg[BW_JOB_SH_DEG+:2] = cfg[0][1:0];
    job_cfg[BW_JOB_REC_BASE+:40] = cfg[1];
    job_cfg[BW_JOB_TILE_TAB_BASE+:40] = cfg[2];
    job_cfg[BW_JOB_PIX_TAB_BASE+:40] = cfg[3];

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;

    drive_items();
    while (flushes < int'(cfg[5]) || !idle) @(posedge clk);
    repeat (5) @(posedge clk);

    bad = 0;
    for (int w = 0; w < WIN_BEATS; w++) begin
      for (int b = 0; b < 32; b++) begin
        if (mem_care[w][b] && mem[w][8*b+:8] !== mem_exp[w][8*b+:8]) begin
          if (bad < 10)
            $display("byte %h: %h expected %h", WIN_BASE + 40'(32 * w + b), mem[w][8*b+:8],
                     mem_exp[w][8*b+:8]);
          bad++;
        end
      end
    end
    checks++;
    if (bad != 0) begin
      $display("ERROR: %0d bytes differ", bad);
      failures++;
    end
    checks++;
    if (full_bursts < int'(cfg[6])) begin
      $display("ERROR: %0d full 512-byte bursts, at least %0d expected from the records",
               full_bursts, cfg[6]);
      failures++;
    end
    $display("case %s seed %0d: %0d bursts, %0d full 512-byte bursts (%0d record blocks), %0d cycles",
             dir, seed, bursts, full_bursts, cfg[6], cycle);
    $display("wr: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
