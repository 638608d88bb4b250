`timescale 1ns / 1ps
module tb_dma;

  localparam logic [39:0] WIN_BASE = 40'h12_3450_0000;
  localparam int WIN_BEATS = 8192;
  localparam int SPM_WORDS = 7168;
  localparam int SPM_LAT = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  string dir;
  int seed = 1;
  int lat_min = 60;
  int lat_max = 400;
  int stall_pct = 20;
  int spm_stall_pct = 20;
  int reorder_pct = 100;
  bit interleave = 1'b0;
  int failures = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 20000 == 0) begin
      $display("cycle %0d: issued %0d retired %0d", cycle, issued, retired);
      $fflush();
    end
  end

  // DUT SIGNALS
  logic abort = 1'b0;
  logic idle;
  logic op_valid = 1'b0;
  logic op_ready;
  logic [255:0] op_desc = '0;
  logic [2:0] op_tag = '0;
  logic op_skip = 1'b0;
  logic ret_valid;
  logic [2:0] ret_tag;
  logic [4:0] ret_fault;
  logic [5:0] axi_awid;
  logic [39:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awvalid;
  logic axi_awready;
  logic [255:0] axi_wdata;
  logic [31:0] axi_wstrb;
  logic axi_wlast;
  logic axi_wvalid;
  logic axi_wready;
  logic [5:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_bvalid;
  logic axi_bready;
  logic [5:0] axi_arid;
  logic [39:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arvalid;
  logic axi_arready;
  logic [5:0] axi_rid;
  logic [255:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;
  logic axi_rvalid;
  logic axi_rready;
  logic fetch_req_valid = 1'b0;
  logic fetch_req_ready;
  logic [39:0] fetch_req_addr = '0;
  logic [4:0] fetch_req_beats = '0;
  logic fetch_rsp_valid;
  logic fetch_rsp_ready = 1'b0;
  logic [255:0] fetch_rsp_data;
  logic [1:0] fetch_rsp_resp;
  logic fetch_rsp_last;
  logic fill_req_valid = 1'b0;
  logic fill_req_ready;
  logic [39:0] fill_req_addr = '0;
  logic [12:0] fill_req_spm = '0;
  logic fill_done_valid;
  logic [1:0] fill_done_resp;
  logic wr_aw_valid = 1'b0;
  logic wr_aw_ready;
  logic [39:0] wr_aw_addr = '0;
  logic [3:0] wr_aw_len = '0;
  logic wr_w_valid = 1'b0;
  logic wr_w_ready;
  logic [255:0] wr_w_data = '0;
  logic [31:0] wr_w_strb = '0;
  logic wr_w_last = 1'b0;
  logic wr_b_valid;
  logic [1:0] wr_b_resp;
  logic hyp_wr_valid;
  logic [8:0] hyp_wr_addr;
  logic [255:0] hyp_wr_data;
  logic spm_req_valid;
  logic spm_req_ready;
  logic spm_req_write;
  logic [12:0] spm_req_addr;
  logic [511:0] spm_req_wdata;
  logic [63:0] spm_req_wstrb;
  logic spm_rsp_valid;
  logic [511:0] spm_rsp_data;
  logic perf_rd_beat;
  logic perf_wr_beat;

  bw_dma dut (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .idle(idle),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .ret_valid(ret_valid),
      .ret_tag(ret_tag),
      .ret_fault(ret_fault),
      .axi_awid(axi_awid),
      .axi_awaddr(axi_awaddr),
      .axi_awlen(axi_awlen),
      .axi_awsize(axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot(axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata(axi_wdata),
      .axi_wstrb(axi_wstrb),
      .axi_wlast(axi_wlast),
      .axi_wvalid(axi_wvalid),
      .axi_wready(axi_wready),
      .axi_bid(axi_bid),
      .axi_bresp(axi_bresp),
      .axi_bvalid(axi_bvalid),
      .axi_bready(axi_bready),
      .axi_arid(axi_arid),
      .axi_araddr(axi_araddr),
      .axi_arlen(axi_arlen),
      .axi_arsize(axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot(axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid(axi_rid),
      .axi_rdata(axi_rdata),
      .axi_rresp(axi_rresp),
      .axi_rlast(axi_rlast),
      .axi_rvalid(axi_rvalid),
      .axi_rready(axi_rready),
      .fetch_req_valid(fetch_req_valid),
      .fetch_req_ready(fetch_req_ready),
      .fetch_req_addr(fetch_req_addr),
      .fetch_req_beats(fetch_req_beats),
      .fetch_rsp_valid(fetch_rsp_valid),
      .fetch_rsp_ready(fetch_rsp_ready),
      .fetch_rsp_data(fetch_rsp_data),
      .fetch_rsp_resp(fetch_rsp_resp),
      .fetch_rsp_last(fetch_rsp_last),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_addr(fill_req_addr),
      .fill_req_spm(fill_req_spm),
      .fill_done_valid(fill_done_valid),
      .fill_done_resp(fill_done_resp),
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
      .hyp_wr_valid(hyp_wr_valid),
      .hyp_wr_addr(hyp_wr_addr),
      .hyp_wr_data(hyp_wr_data),
      .spm_req_valid(spm_req_valid),
      .spm_req_ready(spm_req_ready),
      .spm_req_write(spm_req_write),
      .spm_req_addr(spm_req_addr),
      .spm_req_wdata(spm_req_wdata),
      .spm_req_wstrb(spm_req_wstrb),
      .spm_rsp_valid(spm_rsp_valid),
      .spm_rsp_data(spm_rsp_data),
      .perf_rd_beat(perf_rd_beat),
      .perf_wr_beat(perf_wr_beat)
  );

  // MEMORY MODEL
  int mem_errors;
  int max_reads;
  int max_writes;
  int read_beats;
  int write_beats;

  dma_axi_mem #(
      .WIN_BASE(WIN_BASE),
      .WIN_BEATS(WIN_BEATS)
  ) mem (
      .clk(clk),
      .rst_n(rst_n),
      .lat_min(lat_min),
      .lat_max(lat_max),
      .stall_pct(stall_pct),
      .reorder_pct(reorder_pct),
      .interleave(interleave),
      .awid(axi_awid),
      .awaddr(axi_awaddr),
      .awlen(axi_awlen),
      .awsize(axi_awsize),
      .awburst(axi_awburst),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .wdata(axi_wdata),
      .wstrb(axi_wstrb),
      .wlast(axi_wlast),
      .wvalid(axi_wvalid),
      .wready(axi_wready),
      .bid(axi_bid),
      .bresp(axi_bresp),
      .bvalid(axi_bvalid),
      .bready(axi_bready),
      .arid(axi_arid),
      .araddr(axi_araddr),
      .arlen(axi_arlen),
      .arsize(axi_arsize),
      .arburst(axi_arburst),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .rid(axi_rid),
      .rdata(axi_rdata),
      .rresp(axi_rresp),
      .rlast(axi_rlast),
      .rvalid(axi_rvalid),
      .rready(axi_rready),
      .errors(mem_errors),
      .max_reads(max_reads),
      .max_writes(max_writes),
      .read_beats(read_beats),
      .write_beats(write_beats)
  );

  // SCRATCHPAD MODEL
  logic [511:0] spm[SPM_WORDS];
  logic [SPM_LAT-1:0] rsp_pipe;
  logic [511:0] rsp_data_pipe[SPM_LAT];
  assign spm_rsp_valid = rsp_pipe[SPM_LAT-1];
  assign spm_rsp_data = rsp_data_pipe[SPM_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spm_req_ready <= 1'b0;
      rsp_pipe <= '0;
    end else begin
      rsp_pipe <= {rsp_pipe[SPM_LAT-2:0], spm_req_valid && spm_req_ready && !spm_req_write};
      for (int i = SPM_LAT - 1; i > 0; i--) rsp_data_pipe[i] <= rsp_data_pipe[i-1];
      if (spm_req_valid && spm_req_ready) begin
        if (spm_req_addr >= SPM_WORDS) begin
          $display("ERROR: ", "scratchpad address %0d outside the scratchpad", spm_req_addr);
          failures++;
        end else if (spm_req_write) begin
          for (int b = 0; b < 64; b++)
          if (spm_req_wstrb[b]) spm[spm_req_addr][8*b+:8] = spm_req_wdata[8*b+:8];
        end else begin
          rsp_data_pipe[0] <= spm[spm_req_addr];
        end
      end
      spm_req_ready <= ($urandom_range(99) >= spm_stall_pct);
    end
  end

  // TABLE MODEL
  logic [255:0] table_words[512];
  always @(posedge clk) begin
    if (rst_n && hyp_wr_valid) table_words[hyp_wr_addr] <= hyp_wr_data;
  end

  // CASE DATA
  logic [267:0] ops[$];
  logic [31:0] counts[6];
  logic [267:0] ops_mem[256];
  logic [47:0] fetch_req_mem[64];
  logic [263:0] fetch_rsp_mem[1024];
  logic [59:0] fill_req_mem[64];
  logic [51:0] wr_aw_mem[64];
  logic [291:0] wr_w_mem[1024];
  logic [255:0] dram_exp[WIN_BEATS];
  logic [31:0] dram_care[WIN_BEATS];
  logic [511:0] spm_exp[SPM_WORDS];
  logic [63:0] spm_care[SPM_WORDS];
  logic [255:0] table_exp[512];
  logic [99:0] regions[256];
  logic [255:0] op_aborted = '0;
  int aborted = 0;

  task automatic fail(input string msg);
    $display("ERROR: ", "%s", msg);
    failures++;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // Stimulus changes at the falling edge and ready is sampled half a cycle
  // later, so no driver races the rising edge.
  task automatic gap_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // OPERATION ISSUE AND RETIRE
  int tag_op[8];
  logic [7:0] tag_busy = '0;
  int stream_q[4][$];
  int retired = 0;
  int issued = 0;
  bit hol = 1'b0;
  longint short_done = 0;

  int op_index;
  task automatic issue_ops();
    for (op_index = 0; op_index < counts[0]; op_index++) begin
      int tag;
      gap_cycles($urandom_range(3));
      while (tag_busy == 8'hff) @(negedge clk);
      tag = 0;
      while (tag_busy[tag]) tag++;
      tag_busy[tag] = 1'b1;
      tag_op[tag] = op_index;
      stream_q[ops_mem[op_index][104:103]].push_back(op_index);
      op_valid = 1'b1;
      op_desc = ops_mem[op_index][255:0];
      op_skip = ops_mem[op_index][256];
      op_tag = 3'(tag);
      #0.5;
      while (!op_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      op_valid = 1'b0;
      issued++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && ret_valid) begin
      int i;
      int s;
      checks++;
      if (!tag_busy[ret_tag]) begin
        fail($sformatf("retire of idle tag %0d", ret_tag));
      end else begin
        i = tag_op[ret_tag];
        s = ops_mem[i][104:103];
        if (stream_q[s].size() == 0 || stream_q[s][0] != i) begin
          fail($sformatf("operation %0d retired out of order on stream %0d", i, s));
        end else begin
          void'(stream_q[s].pop_front());
        end
        // The first operation is the long load of a head-of-line run, and
        // every load of the other stream must retire ahead of it.
        if (hol) begin
          checks++;
          if (i == 0 && retired != counts[0] - 1)
            fail($sformatf("long load retired with %0d short loads still open", counts[0] - 1 - retired));
          if (i == 0) $display("head of line: long load retired at cycle %0d, short loads by cycle %0d",
                               cycle, short_done);
          else short_done = cycle;
        end
        if (ret_fault != ops_mem[i][264:260]) begin
          fail($sformatf("operation %0d fault %b, expected %b", i, ret_fault, ops_mem[i][264:260]));
        end
        tag_busy[ret_tag] = 1'b0;
        retired++;
      end
    end
  end

  // FETCH STREAM
  int fetch_beats_seen = 0;
  int fetch_index;
  task automatic drive_fetches();
    for (fetch_index = 0; fetch_index < counts[1]; fetch_index++) begin
      gap_cycles($urandom_range(20));
      fetch_req_valid = 1'b1;
      fetch_req_addr = fetch_req_mem[fetch_index][47:8];
      fetch_req_beats = fetch_req_mem[fetch_index][4:0];
      #0.5;
      while (!fetch_req_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      fetch_req_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && fetch_rsp_valid && fetch_rsp_ready) begin
      logic [259:0] e;
      e = fetch_rsp_mem[fetch_beats_seen];
      checks++;
      if (fetch_rsp_resp != e[258:257] || fetch_rsp_last != e[256] ||
          (e[259] && fetch_rsp_data != e[255:0]))
        fail($sformatf("fetch beat %0d wrong", fetch_beats_seen));
      fetch_beats_seen++;
    end
    fetch_rsp_ready <= ($urandom_range(99) >= stall_pct);
  end

  // FILL STREAM
  int fills_done = 0;
  int fill_index;
  task automatic drive_fills();
    for (fill_index = 0; fill_index < counts[3]; fill_index++) begin
      gap_cycles($urandom_range(30));
      fill_req_valid = 1'b1;
      fill_req_addr = fill_req_mem[fill_index][55:16];
      fill_req_spm = fill_req_mem[fill_index][12:0];
      #0.5;
      while (!fill_req_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      fill_req_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && fill_done_valid) begin
      checks++;
      if (fill_done_resp != fill_req_mem[fills_done][57:56])
        fail($sformatf("fill %0d response %0d", fills_done, fill_done_resp));
      fills_done++;
    end
  end

  // RECORD STREAM
  int wr_done = 0;
  int aw_index;
  task automatic drive_wr_aw();
    for (aw_index = 0; aw_index < counts[4]; aw_index++) begin
      gap_cycles($urandom_range(10));
      wr_aw_valid = 1'b1;
      wr_aw_addr = wr_aw_mem[aw_index][47:8];
      wr_aw_len = wr_aw_mem[aw_index][3:0];
      #0.5;
      while (!wr_aw_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      wr_aw_valid = 1'b0;
    end
  endtask

  int w_index;
  task automatic drive_wr_w();
    for (w_index = 0; w_index < counts[5]; w_index++) begin
      if ($urandom_range(3) == 0) gap_cycles($urandom_range(3));
      wr_w_valid = 1'b1;
      wr_w_data = wr_w_mem[w_index][255:0];
      wr_w_strb = wr_w_mem[w_index][287:256];
      wr_w_last = wr_w_mem[w_index][288];
      #0.5;

      while (!wr_w_ready) begin
        @(negedge clk);
        #0.5;
      end
      @(negedge clk);
      wr_w_valid = 1'b0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && wr_b_valid) begin
      checks++;
      if (wr_b_resp != wr_aw_mem[wr_done][49:48])
        fail($sformatf("record burst %0d response %0d", wr_done, wr_b_resp));
      wr_done++;
    end
  end

  // STREAMING RATE
  longint first_r = -1;
  longint last_r = 0;
  longint first_w = -1;
  longint last_w = 0;
  int beats_r = 0;
  int beats_w = 0;
  always @(posedge clk) begin
    if (rst_n && axi_rvalid && axi_rready) begin
      if (first_r < 0) first_r = cycle;
      last_r = cycle;
      beats_r++;
    end
    if (rst_n && axi_wvalid && axi_wready) begin
      if (first_w < 0) first_w = cycle;
      last_w = cycle;
      beats_w++;
    end
  end

  task automatic check_rates();
    int min_rd;
    int min_wr;
    real rate_r;
    real rate_w;
    rate_r = (beats_r > 1) ? real'(beats_r - 1) / real'(last_r - first_r) : 0.0;
    rate_w = (beats_w > 1) ? real'(beats_w - 1) / real'(last_w - first_w) : 0.0;
    $display("read %0d beats at %0.3f beats per cycle, write %0d beats at %0.3f beats per cycle",
             beats_r, rate_r, beats_w, rate_w);
    if ($value$plusargs("min_rd_rate=%d", min_rd)) begin
      checks++;
      if (rate_r * 100.0 < real'(min_rd)) fail($sformatf("read rate below 0.%0d", min_rd));
    end
    if ($value$plusargs("min_wr_rate=%d", min_wr)) begin
      checks++;
      if (rate_w * 100.0 < real'(min_wr)) fail($sformatf("write rate below 0.%0d", min_wr));
    end
  endtask

  // ABORT AND RESET IN MID-TRAFFIC
  int abort_at = 0;
  int reset_at = 0;
  initial begin
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    if (abort_at > 0) begin
      int waited;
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
      if (!idle) fail("no idle within 20000 cycles of abort");
      checks++;
      if (!mem.quiet()) fail("bursts still open at idle after abort");

      // Operations issued and not retired are dropped, and their destinations
      // leave the comparison. The one being presented has not been issued.
      for (int t = 0; t < 8; t++) begin
        if (tag_busy[t] && !(op_valid && op_tag == 3'(t))) begin
          op_aborted[tag_op[t]] = 1'b1;
          tag_busy[t] = 1'b0;
          aborted++;
        end
      end
      for (int q = 0; q < 4; q++) begin
        int keep[$];
        keep.delete();
        foreach (stream_q[q][k]) if (!op_aborted[stream_q[q][k]]) keep.push_back(stream_q[q][k]);
        stream_q[q] = keep;
      end
      $display("abort at cycle %0d: idle after %0d cycles, %0d operations dropped, %0d retired",
               abort_at, waited, aborted, retired);
      abort = 1'b0;
    end
    if (reset_at > 0) begin
      wait (cycle == reset_at);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      checks++;
      if (!idle || axi_arvalid || axi_awvalid || axi_wvalid || spm_req_valid)
        fail("not idle in the first cycle after reset");
      @(negedge clk);
      checks++;
      if (!idle || !axi_rready || !axi_bready) fail("not ready one cycle after reset");
      $display("reset at cycle %0d: idle in the first cycle after release", reset_at);
      $display("dma: %0d passed, %0d failed", checks - failures, failures);
      $finish;
    end
  end

  // FINAL COMPARISON
  task automatic compare();
    int bad;
    logic skip_table;
    skip_table = 1'b0;
    for (int i = 0; i < counts[0]; i++) begin
      if (op_aborted[i]) begin
        for (int a = regions[i][99:68]; a < regions[i][67:36]; a++) dram_care[a>>5][a&31] = 1'b0;
        for (int w = regions[i][35:20]; w < regions[i][19:4]; w++) spm_care[w] = '0;
        if (regions[i][3:0] != 0) skip_table = 1'b1;
      end
    end
    bad = 0;
    for (int w = 0; w < WIN_BEATS; w++) begin
      for (int b = 0; b < 32; b++) begin
        if (dram_care[w][b] && mem.mem[w][8*b+:8] !== dram_exp[w][8*b+:8]) begin
          if (bad < 10)
            $display("dram byte %h: %h expected %h", WIN_BASE + 40'(32 * w + b),
                     mem.mem[w][8*b+:8], dram_exp[w][8*b+:8]);
          bad++;
        end
      end
    end
    checks++;
    if (bad != 0) fail($sformatf("%0d system memory bytes differ", bad));
    bad = 0;
    for (int w = 0; w < SPM_WORDS; w++) begin
      for (int b = 0; b < 64; b++) begin
        if (spm_care[w][b] && spm[w][8*b+:8] !== spm_exp[w][8*b+:8]) begin
          if (bad < 10)
            $display("spm word %0d byte %0d: %h expected %h", w, b, spm[w][8*b+:8],
                     spm_exp[w][8*b+:8]);
          bad++;
        end
      end
    end
    checks++;
    if (bad != 0) fail($sformatf("%0d scratchpad bytes differ", bad));
    bad = 0;
    for (int w = 0; w < 512; w++) begin
      if (!skip_table && table_words[w] !== table_exp[w]) begin
        if (bad < 4) $display("table word %0d: %h expected %h", w, table_words[w], table_exp[w]);
        bad++;
      end
    end
    checks++;
    if (bad != 0) fail($sformatf("%0d table words differ", bad));
  endtask

  initial begin
    wait_cycles(600000);
    $display("ERROR: timeout: issued %0d retired %0d, fetch %0d, fills %0d, wr %0d, idle %b", issued,
             retired, fetch_beats_seen, fills_done, wr_done, idle);
    $display("dma: %0d passed, %0d failed", checks - failures, failures + 1);
    $finish;
  end

  initial begin
    if (!$value$plusargs("case=%s", dir)) $fatal(1, "no +case");
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("spm_stall=%d", spm_stall_pct));
    void'($value$plusargs("reorder=%d", reorder_pct));
    interleave = $test$plusargs("interleave");
    hol = $test$plusargs("hol");
    void'($urandom(seed));
    $readmemh({dir, "/counts.hex"}, counts);
    $readmemh({dir, "/ops.hex"}, ops_mem);
    $readmemh({dir, "/fetch_req.hex"}, fetch_req_mem);
    $readmemh({dir, "/fetch_rsp.hex"}, fetch_rsp_mem);
    $readmemh({dir, "/fill_req.hex"}, fill_req_mem);
    $readmemh({dir, "/wr_aw.hex"}, wr_aw_mem);
    $readmemh({dir, "/wr_w.hex"}, wr_w_mem);
    $readmemh({dir, "/dram_init.hex"}, mem.mem);
    $readmemh({dir, "/dram_exp.hex"}, dram_exp);
    $readmemh({dir, "/dram_care.hex"}, dram_care);
    $readmemh({dir, "/spm_init.hex"}, spm);
    $readmemh({dir, "/spm_exp.hex"}, spm_exp);
    $readmemh({dir, "/spm_care.hex"}, spm_care);
    $readmemh({dir, "/table_exp.hex"}, table_exp);
    $readmemh({dir, "/regions.hex"}, regions);
    for (int w = 0; w < 512; w++) table_words[w] = '0;

    wait_cycles(5);
    rst_n <= 1'b1;
    @(negedge clk);

    fork
      issue_ops();
      drive_fetches();
      drive_fills();
      drive_wr_aw();
      drive_wr_w();
    join

    fork
      begin
        while (retired + aborted < counts[0] || fetch_beats_seen < counts[2] || fills_done < counts[3] ||
               wr_done < counts[4] || !idle)
          @(posedge clk);
      end
      begin
        wait_cycles(400000);
        fail($sformatf("timeout: retired %0d of %0d, fetch %0d of %0d, fills %0d of %0d, wr %0d of %0d, idle %b",
                       retired, counts[0], fetch_beats_seen, counts[2], fills_done, counts[3],
                       wr_done, counts[4], idle));
      end
    join_any
    disable fork;

    wait_cycles(10);
    compare();
    check_rates();
    checks++;
    if (mem_errors != 0) fail($sformatf("%0d memory model errors", mem_errors));
    $display("case %s seed %0d latency %0d..%0d: %0d reads, %0d writes outstanding at most, %0d cycles",
             dir, seed, lat_min, lat_max, max_reads, max_writes, cycle);
    $display("dma: %0d passed, %0d failed", checks - failures, failures);
    $finish;
  end

endmodule
