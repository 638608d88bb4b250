module tb_mx;

  parameter int DIM = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic abort;
  logic idle;
  logic op_valid;
  logic op_ready;
  logic [255:0] op_desc;
  logic [2:0] op_tag;
  logic op_skip;
  logic ret_valid;
  logic [2:0] ret_tag;
  logic [4:0] ret_fault;
  logic [1:0] req_valid, req_ready, req_write, rsp_valid;
  logic [25:0] req_addr;
  logic [1023:0] req_wdata, rsp_data;
  logic [127:0] req_wstrb;
  logic perf_active;
  logic [3:0] wring_full;
  logic [3:0] wring_rel;

  bw_mx #(
      .DIM(DIM)
  ) dut (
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
      .spma_req_valid(req_valid[0]),
      .spma_req_ready(req_ready[0]),
      .spma_req_write(req_write[0]),
      .spma_req_addr(req_addr[12:0]),
      .spma_req_wdata(req_wdata[511:0]),
      .spma_req_wstrb(req_wstrb[63:0]),
      .spma_rsp_valid(rsp_valid[0]),
      .spma_rsp_data(rsp_data[511:0]),
      .spmb_req_valid(req_valid[1]),
      .spmb_req_ready(req_ready[1]),
      .spmb_req_write(req_write[1]),
      .spmb_req_addr(req_addr[25:13]),
      .spmb_req_wdata(req_wdata[1023:512]),
      .spmb_req_wstrb(req_wstrb[127:64]),
      .spmb_rsp_valid(rsp_valid[1]),
      .spmb_rsp_data(rsp_data[1023:512]),
      .wring_full(wring_full),
      .wring_open(1'b0),
      .wring_rel(wring_rel),
      .perf_active(perf_active)
  );

  spm_model #(
      .LANES(2)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_write(req_write),
      .req_addr(req_addr),
      .req_wdata(req_wdata),
      .req_wstrb(req_wstrb),
      .rsp_valid(rsp_valid),
      .rsp_data(rsp_data)
  );

  // OPERATION LIST
  logic [259:0] ops[0:63];  // {skip, tag, desc}
  int n_ops;
  int abort_at;
  int gap_pct;
  int timeout;
  int stall_limit;
  longint last_progress;
  longint cycle;
  longint active;
  longint first_issue;
  longint last_retire;
  int retired;
  int errors;
  int rfile;
  string case_dir;

  int debug = 0;
  initial void'($value$plusargs("debug=%d", debug));
  always_ff @(posedge clk) begin
    if (debug > 0 && cycle % debug == 0)
      $display(
          "%0d st %0d done %0d m %0d af %0d bf %0d busy %0d%0d%0d%0d",
          cycle,
          dut.state,
          dut.u_issue.iw_done,
          dut.u_issue.group_m,
          dut.a_filled,
          dut.b_filled,
          dut.afetch_busy,
          dut.bfetch_busy,
          dut.drain_busy,
          dut.cap_busy
      );
    cycle <= cycle + 1;
    if (perf_active) active <= active + 1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && ret_valid) begin
      $fdisplay(rfile, "%0d %0d", ret_tag, ret_fault);
      retired <= retired + 1;
      last_retire <= cycle;
    end
  end

  // RING FEEDER
  // Stands in for the command processor and the ring loads. A released slot is overwritten with
  // NaN words at once, so a read after the release shows in the outputs, and the next chunk is
  // written after a random delay and only then reported loaded. In a cold ring every slot starts
  // empty and the first chunk comes a few hundred cycles in, so the first ring CONV waits for it.
  localparam int FEED_WORDS = 16384;
  logic [511:0] ring_feed[0:FEED_WORDS-1];
  int ring_base;
  int ring_q;
  int ring_chunks;
  int ring_next;
  int ring_wait;
  int ring_delay;
  int ring_releases;
  int ring_preload;  // chunks in the ring before the first ring CONV
  logic ring_on;
  logic [3:0] ring_free;
  int ring_drop[4];  // cycles until a released slot reads as not full

  initial begin
    int fd;
    string dir;
    ring_on = 1'b0;
    ring_preload = 4;
    ring_delay = 10;
    if ($value$plusargs("seed=%d", ring_delay)) ring_delay = 10 + (ring_delay % 5) * 60;
    void'($value$plusargs("ring_delay=%d", ring_delay));
    if ($value$plusargs("case=%s", dir)) begin
      fd = $fopen({dir, "/ring.txt"}, "r");
      if (fd != 0) begin
        void'($fscanf(fd, "%d %d %d %d", ring_base, ring_q, ring_chunks, ring_preload));
        $fclose(fd);
        if (ring_chunks * ring_q > FEED_WORDS) $fatal(1, "ring feed too long");
        if (ring_chunks > 0) $readmemh({dir, "/ring_feed.hex"}, ring_feed);
        ring_on = 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      wring_full <= (ring_preload == 0) ? 4'h0 : 4'hF;
      ring_free <= (ring_preload == 0) ? 4'hF : 4'h0;
      ring_next = ring_preload;
      ring_wait = (ring_preload == 0) ? 300 + $urandom_range(200) : 0;
      ring_releases = 0;
      for (int q = 0; q < 4; q++) ring_drop[q] = -1;
    end else begin
      for (int q = 0; q < 4; q++) begin
        if (wring_rel[q]) begin
          if (!ring_on || !wring_full[q]) begin
            $display("ERROR: release of slot %0d, ring %0d, full %b", q, ring_on, wring_full);
            errors++;
          end
          for (int i = 0; i < ring_q; i++) u_spm.poke(ring_base + q * ring_q + i, {32{16'h7E01}});
          ring_drop[q] = $urandom_range(2);
          ring_releases++;
        end
        // The command processor sees a release a cycle or two late, so full stays up that long.
        if (ring_drop[q] == 0) begin
          wring_full[q] <= 1'b0;
          ring_free[q] <= 1'b1;
          ring_drop[q] = -1;
        end else if (ring_drop[q] > 0) begin
          ring_drop[q]--;
        end
      end
      if (ring_on && ring_next < ring_preload + ring_chunks && ring_free[ring_next%4]) begin
        if (ring_wait > 0) begin
          ring_wait--;
        end else begin
          for (int i = 0; i < ring_q; i++)
          u_spm.poke(ring_base + (ring_next % 4) * ring_q + i,
                     ring_feed[(ring_next-ring_preload)*ring_q+i]);
          wring_full[ring_next%4] <= 1'b1;
          ring_free[ring_next%4]  <= 1'b0;
          ring_next++;
          ring_wait = $urandom_range(ring_delay);
        end
      end
    end
  end

  // WATCHDOG
  // A unit that retires nothing for stall_limit cycles has hung, and the run stops there rather
  // than at the overall limit, which a hang before the last issue would never reach.
  always_ff @(posedge clk) begin
    if (!rst_n || ret_valid) last_progress <= cycle;
    else if (cycle - last_progress > stall_limit) begin
      $display("ERROR: no retire for %0d cycles, %0d retired", stall_limit, retired);
      $fatal(1, "tb_mx hung");
    end
  end

  // Operations issued before an abort are dropped, so the list restarts after the marker.
  initial begin
    int fd;
    string line;
    cycle = 0;
    active = 0;
    retired = 0;
    errors = 0;
    first_issue = -1;
    abort = 1'b0;
    op_valid = 1'b0;
    op_desc = '0;
    op_tag = '0;
    op_skip = 1'b0;
    abort_at = -1;
    gap_pct = 0;
    timeout = 400000;
    stall_limit = 200000;
    void'($value$plusargs("stall_limit=%d", stall_limit));
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("timeout=%d", timeout));
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    $readmemh({case_dir, "/ops.hex"}, ops);
    fd = $fopen({case_dir, "/nops.txt"}, "r");
    void'($fscanf(fd, "%d", n_ops));
    $fclose(fd);
    rfile = $fopen({case_dir, "/ret.txt"}, "w");

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Inputs change and ready is sampled at the falling edge, away from the DUT's edge.
    for (int i = 0; i < n_ops; i++) begin
      @(negedge clk);
      while ($urandom_range(99) < gap_pct) @(negedge clk);
      op_valid = 1'b1;
      op_desc  = ops[i][255:0];
      op_tag   = ops[i][258:256];
      op_skip  = ops[i][259];
      while (!op_ready) @(negedge clk);
      @(negedge clk);
      if (first_issue < 0) first_issue = cycle;
      op_valid = 1'b0;
      if (i == 0 && abort_at >= 0) begin
        repeat (abort_at) @(posedge clk);
        @(negedge clk);
        abort = 1'b1;
        repeat (3) @(negedge clk);
        while (!idle) @(negedge clk);
        repeat (2) @(negedge clk);
        abort = 1'b0;
        @(posedge clk);
      end
    end

    while (retired < n_ops - ((abort_at >= 0) ? 1 : 0) && cycle < timeout) @(posedge clk);
    if (cycle >= timeout) begin
      $display("ERROR: timeout with %0d of %0d retired", retired, n_ops);
      errors++;
    end
    repeat (20) @(posedge clk);
    if (!idle) begin
      $display("ERROR: not idle at the end");
      errors++;
    end
    $fclose(rfile);
    if (ring_on && ring_next != ring_preload + ring_chunks) begin
      $display("ERROR: %0d of %0d ring chunks loaded", ring_next - ring_preload, ring_chunks);
      errors++;
    end
    if (ring_on)
      $display("ring: %0d chunks loaded, %0d releases", ring_next - ring_preload, ring_releases);
    u_spm.dump({case_dir, "/mem_out.hex"});
    $display("active %0d cycles %0d", active, last_retire - first_issue);
    $display("tb_mx: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_mx failed");
    $finish;
  end

endmodule
