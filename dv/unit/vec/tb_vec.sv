module tb_vec;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [2585:0] job_cfg;
  logic abort;
  logic idle;
  logic op_valid;
  logic op_ready;
  logic [255:0] op_desc;
  logic [2:0] op_tag;
  logic op_skip;
  logic [16:0] op_seq;
  logic ret_valid;
  logic [2:0] ret_tag;
  logic [4:0] ret_fault;
  logic [2:0] req_valid, req_ready, req_write, rsp_valid;  // read lanes a and b, write lane
  logic [38:0] req_addr;
  logic [1535:0] req_wdata, rsp_data;
  logic [191:0] req_wstrb;
  logic commit_valid;
  logic commit_ready;
  logic [16:0] commit_seq;
  logic [31:0] commit_depth;
  logic commit_null;

  bw_vec dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_cfg(job_cfg),
      .abort(abort),
      .idle(idle),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_desc(op_desc),
      .op_tag(op_tag),
      .op_skip(op_skip),
      .op_seq(op_seq),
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
      .spmw_req_valid(req_valid[2]),
      .spmw_req_ready(req_ready[2]),
      .spmw_req_write(req_write[2]),
      .spmw_req_addr(req_addr[38:26]),
      .spmw_req_wdata(req_wdata[1535:1024]),
      .spmw_req_wstrb(req_wstrb[191:128]),
      .spmw_rsp_valid(rsp_valid[2]),
      .spmw_rsp_data(rsp_data[1535:1024]),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq(commit_seq),
      .commit_depth(commit_depth),
      .commit_null(commit_null)
  );

  spm_model #(
      .LANES(3)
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

  // COMMIT SINK WITH RANDOM BACKPRESSURE
  int commit_stall;
  int cfile;
  int rfile;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_ready <= 1'b0;
    else commit_ready <= ($urandom_range(99) >= commit_stall);
  end

  always_ff @(posedge clk) begin
    if (rst_n && commit_valid && commit_ready)
      $fdisplay(cfile, "%0d %08x %0d", commit_seq, commit_depth, commit_null);
  end

  // OPERATION LIST
  logic [276:0] ops[0:63];  // {seq, skip, tag, desc}
  int n_ops;
  int abort_at;
  int gap_pct;
  int timeout;
  longint cycle;
  int retired;
  int errors;
  string case_dir;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && ret_valid) begin
      $fdisplay(rfile, "%0d %0d", ret_tag, ret_fault);
      $display("retire %0d at cycle %0d", ret_tag, cycle);
      retired <= retired + 1;
    end
  end

  initial begin
    int fd;
    logic [31:0] base, step, eps;
    cycle = 0;
    retired = 0;
    errors = 0;
    abort = 1'b0;
    op_valid = 1'b0;
    op_desc = '0;
    op_tag = '0;
    op_skip = 1'b0;
    op_seq = '0;
    job_cfg = '0;
    abort_at = -1;
    gap_pct = 0;
    commit_stall = 0;
    timeout = 2000000;
    void'($value$plusargs("abort_at=%d", abort_at));
    void'($value$plusargs("gap=%d", gap_pct));
    void'($value$plusargs("commit_stall=%d", commit_stall));
    void'($value$plusargs("timeout=%d", timeout));
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    $readmemh({case_dir, "/ops.hex"}, ops);
    fd = $fopen({case_dir, "/nops.txt"}, "r");
    void'($fscanf(fd, "%d", n_ops));
    $fclose(fd);
    fd = $fopen({case_dir, "/job.txt"}, "r");
    void'($fscanf(fd, "%h %h %h", base, step, eps));
    $fclose(fd);
    job_cfg[66+:32] = base;
    job_cfg[98+:32] = step;
    job_cfg[354+:32] = eps;
    rfile = $fopen({case_dir, "/ret.txt"}, "w");
    cfile = $fopen({case_dir, "/commit.txt"}, "w");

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
      op_seq   = ops[i][276:260];
      while (!op_ready) @(negedge clk);
      @(negedge clk);
      op_valid = 1'b0;
      if (i == 0 && abort_at >= 0) begin
        repeat (abort_at) @(negedge clk);
        if (retired != 0) begin
          $display("ERROR: operation 0 retired before the abort at cycle %0d", abort_at);
          errors++;
        end
        abort = 1'b1;
        repeat (3) @(negedge clk);
        while (!idle) @(negedge clk);
        repeat (2) @(negedge clk);
        abort = 1'b0;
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
    $fclose(cfile);
    u_spm.dump({case_dir, "/mem_out.hex"});
    $display("cycles %0d", cycle);
    $display("tb_vec: %0d errors", errors);
    if (errors != 0) $fatal(1, "tb_vec failed");
    $finish;
  end

endmodule
