// Testbench for FIFOs, the register slice, the minimum tree, popcount and the RAM wrappers.
module tb_lib;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int in_rate = 70;
  int out_rate = 70;

  always #5 clk = !clk;
  always @(posedge clk) cycle++;

  task automatic check(logic condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("MISMATCH cycle %0d: %s", cycle, message);
    end
  endtask

  // STREAM DUTS
  localparam SMALL_W = 8;
  localparam SMALL_DEPTH = 5;
  localparam BIG_W = 80;
  localparam BIG_DEPTH = 64;
  localparam SLICE_W = 16;

  logic small_in_valid = 1'b0, big_in_valid = 1'b0, slice_in_valid = 1'b0;
  logic small_out_ready = 1'b0, big_out_ready = 1'b0, slice_out_ready = 1'b0;
  logic [SMALL_W-1:0] small_in_data = '0;
  logic [BIG_W-1:0] big_in_data = '0;
  logic [SLICE_W-1:0] slice_in_data = '0;
  wire small_in_ready, big_in_ready, slice_in_ready;
  wire small_out_valid, big_out_valid, slice_out_valid;
  wire [SMALL_W-1:0] small_out_data;
  wire [BIG_W-1:0] big_out_data;
  wire [SLICE_W-1:0] slice_out_data;
  wire [$clog2(SMALL_DEPTH+1)-1:0] small_count;
  wire [$clog2(BIG_DEPTH+1)-1:0] big_count;

  bw_fifo #(
      .W    (SMALL_W),
      .DEPTH(SMALL_DEPTH)
  ) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (small_in_valid),
      .in_ready (small_in_ready),
      .in_data  (small_in_data),
      .out_valid(small_out_valid),
      .out_ready(small_out_ready),
      .out_data (small_out_data),
      .count    (small_count)
  );

  bw_fifo #(
      .W    (BIG_W),
      .DEPTH(BIG_DEPTH)
  ) u_big (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (big_in_valid),
      .in_ready (big_in_ready),
      .in_data  (big_in_data),
      .out_valid(big_out_valid),
      .out_ready(big_out_ready),
      .out_data (big_out_data),
      .count    (big_count)
  );

  bw_reg_slice #(
      .W(SLICE_W)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_ready (slice_in_ready),
      .in_data  (slice_in_data),
      .out_valid(slice_out_valid),
      .out_ready(slice_out_ready),
      .out_data (slice_out_data)
  );

  // STREAM SCOREBOARDS
  logic [SMALL_W-1:0] small_queue[$];
  logic [BIG_W-1:0] big_queue[$];
  logic [SLICE_W-1:0] slice_queue[$];
  int small_seen = 0, big_seen = 0, slice_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!small_in_ready && !big_in_ready && !slice_in_ready, "ready in reset");
      small_queue.delete();
      big_queue.delete();
      slice_queue.delete();
    end else begin
      check(small_count == small_queue.size(), "small FIFO count");
      check(big_count == big_queue.size(), "big FIFO count");
      check(small_out_valid == (small_queue.size() != 0), "small FIFO fall-through");
      if (small_in_valid && small_in_ready) small_queue.push_back(small_in_data);
      if (big_in_valid && big_in_ready) big_queue.push_back(big_in_data);
      if (slice_in_valid && slice_in_ready) slice_queue.push_back(slice_in_data);
      if (small_out_valid && small_out_ready) begin
        check(small_queue.size() != 0 && small_out_data == small_queue.pop_front(), "small FIFO order");
        small_seen++;
      end
      if (big_out_valid && big_out_ready) begin
        check(big_queue.size() != 0 && big_out_data == big_queue.pop_front(), "big FIFO order");
        big_seen++;
      end
      if (slice_out_valid && slice_out_ready) begin
        check(slice_queue.size() != 0 && slice_out_data == slice_queue.pop_front(), "slice order");
        slice_seen++;
      end
    end
  end

  // Inputs follow the handshake rule: held until accepted.
  always @(negedge clk) begin
    if (!small_in_valid || small_in_ready_q) begin
      small_in_valid = ($urandom_range(0, 99) < in_rate);
      small_in_data = SMALL_W'($urandom);
    end
    if (!big_in_valid || big_in_ready_q) begin
      big_in_valid = ($urandom_range(0, 99) < in_rate);
      big_in_data = {$urandom, $urandom, $urandom};
    end
    if (!slice_in_valid || slice_in_ready_q) begin
      slice_in_valid = ($urandom_range(0, 99) < in_rate);
      slice_in_data = SLICE_W'($urandom);
    end
    small_out_ready = ($urandom_range(0, 99) < out_rate);
    big_out_ready = ($urandom_range(0, 99) < out_rate);
    slice_out_ready = ($urandom_range(0, 99) < out_rate);
  end

  logic small_in_ready_q = 1'b0, big_in_ready_q = 1'b0, slice_in_ready_q = 1'b0;
  always @(posedge clk) begin
    small_in_ready_q <= small_in_ready && small_in_valid;
    big_in_ready_q <= big_in_ready && big_in_valid;
    slice_in_ready_q <= slice_in_ready && slice_in_valid;
  end

  // MINIMUM TREES
  logic en = 1'b1;
  logic tree_in_valid = 1'b0;
  logic [64*6-1:0] wide_vals = '0;
  logic [5*4-1:0] odd_vals = '0;
  logic [2*8-1:0] pair_vals = '0;
  wire wide_valid, odd_valid, pair_valid;
  wire [5:0] wide_min;
  wire [3:0] odd_min;
  wire [7:0] pair_min;
  wire [5:0] wide_idx;
  wire [2:0] odd_idx;
  wire [0:0] pair_idx;

  bw_min_tree #(
      .N(64),
      .DW(6),
      .STAGES(2)
  ) u_wide (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(tree_in_valid),
      .in_vals(wide_vals),
      .out_valid(wide_valid),
      .out_min(wide_min),
      .out_idx(wide_idx)
  );

  bw_min_tree #(
      .N(5),
      .DW(4),
      .STAGES(5)
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(tree_in_valid),
      .in_vals(odd_vals),
      .out_valid(odd_valid),
      .out_min(odd_min),
      .out_idx(odd_idx)
  );

  bw_min_tree #(
      .N(2),
      .DW(8),
      .STAGES(0)
  ) u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(tree_in_valid),
      .in_vals(pair_vals),
      .out_valid(pair_valid),
      .out_min(pair_min),
      .out_idx(pair_idx)
  );

  function automatic int minimum_index(logic [1023:0] values, int count, int width);
    int best = 0;
    for (int i = 1; i < count; i++) begin
      if (((values >> (i * width)) & ((1 << width) - 1)) < ((values >> (best * width)) & ((1 << width) - 1)))
        best = i;
    end
    return best;
  endfunction

  int wide_expected[$], odd_expected[$];

  task automatic run_trees(int count);
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      en = ($urandom_range(0, 99) < 75);
      tree_in_valid = ($urandom_range(0, 99) < 80);
      for (int i = 0; i < 64; i++) wide_vals[i*6+:6] = 6'($urandom_range(n % 3 == 0 ? 60 : 0, 63));
      for (int i = 0; i < 5; i++) odd_vals[i*4+:4] = 4'($urandom_range(n % 2 ? 12 : 0, 15));
      pair_vals = {8'($urandom_range(0, 3)), 8'($urandom_range(0, 3))};
      #1;
      check(pair_idx == minimum_index(1024'(pair_vals), 2, 8), "pair tree index");
      check(pair_min == pair_vals[pair_idx*8+:8], "pair tree minimum");
      check(pair_valid == tree_in_valid, "pair tree valid");
      if (en && tree_in_valid) begin
        wide_expected.push_back(minimum_index(1024'(wide_vals), 64, 6));
        wide_expected.push_back(0);
        odd_expected.push_back(minimum_index(1024'(odd_vals), 5, 4));
      end
    end
    @(negedge clk);
    tree_in_valid = 1'b0;
    en = 1'b1;
    repeat (8) @(negedge clk);
  endtask

  logic [64*6-1:0] wide_history[$];
  logic [5*4-1:0] odd_history[$];

  always @(posedge clk) begin
    if (rst_n && en && tree_in_valid) begin
      wide_history.push_back(wide_vals);
      odd_history.push_back(odd_vals);
    end
    if (rst_n && en && wide_valid) begin
      logic [64*6-1:0] values;
      int index;
      values = wide_history.pop_front();
      index = minimum_index(1024'(values), 64, 6);
      check(wide_idx == index && wide_min == values[index*6+:6], "wide tree result");
    end
    if (rst_n && en && odd_valid) begin
      logic [5*4-1:0] values;
      int index;
      values = odd_history.pop_front();
      index = minimum_index(1024'(values), 5, 4);
      check(odd_idx == index && odd_min == values[index*4+:4], "odd tree result");
    end
  end

  // POPCOUNT
  logic [31:0] pop_in = '0;
  logic [16:0] pop_odd_in = '0;
  wire [5:0] pop_count;
  wire [4:0] pop_odd_count;

  bw_popcount #(.W(32)) u_pop (
      .in   (pop_in),
      .count(pop_count)
  );
  bw_popcount #(.W(17)) u_pop_odd (
      .in   (pop_odd_in),
      .count(pop_odd_count)
  );

  // RAM WRAPPERS
  localparam RAM_DEPTH = 512;
  localparam RAM_WIDTH = 512;
  logic sp_ce = 1'b0, sp_we = 1'b0;
  logic [8:0] sp_addr = '0;
  logic [RAM_WIDTH-1:0] sp_wdata = '0;
  wire [RAM_WIDTH-1:0] sp_rdata;
  wire [RAM_WIDTH-1:0] bank_rdata;
  logic tp_wr_en = 1'b0, tp_rd_en = 1'b0;
  logic [8:0] tp_wr_addr = '0, tp_rd_addr = '0;
  logic [RAM_WIDTH-1:0] tp_wr_data = '0;
  wire [RAM_WIDTH-1:0] tp_rd_data;

  bw_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_sp (
      .clk  (clk),
      .ce   (sp_ce),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  // Same shape as a scratchpad bank, one row of macros.
  bw_ram_sp #(
      .DEPTH(256),
      .WIDTH(RAM_WIDTH)
  ) u_bank (
      .clk  (clk),
      .ce   (sp_ce && !sp_addr[8]),
      .we   (sp_we),
      .addr (sp_addr[7:0]),
      .wdata(sp_wdata),
      .rdata(bank_rdata)
  );

  bw_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_tp (
      .clk    (clk),
      .wr_en  (tp_wr_en),
      .wr_addr(tp_wr_addr),
      .wr_data(tp_wr_data),
      .rd_en  (tp_rd_en),
      .rd_addr(tp_rd_addr),
      .rd_data(tp_rd_data)
  );

  function automatic logic [RAM_WIDTH-1:0] random_word();
    logic [RAM_WIDTH-1:0] word;
    for (int i = 0; i < RAM_WIDTH / 32; i++) word[i*32+:32] = $urandom;
    return word;
  endfunction

  task automatic run_rams(int count);
    logic [RAM_WIDTH-1:0] sp_model[RAM_DEPTH];
    logic [RAM_WIDTH-1:0] tp_model[RAM_DEPTH];
    logic [RAM_WIDTH-1:0] sp_expected, tp_expected;
    logic sp_pending = 1'b0, tp_pending = 1'b0, bank_pending = 1'b0;
    for (int i = 0; i < RAM_DEPTH; i++) begin
      @(negedge clk);
      sp_ce = 1'b1;
      sp_we = 1'b1;
      sp_addr = 9'(i);
      sp_wdata = random_word();
      sp_model[i] = sp_wdata;
      tp_wr_en = 1'b1;
      tp_rd_en = 1'b0;
      tp_wr_addr = 9'(i);
      tp_wr_data = random_word();
      tp_model[i] = tp_wr_data;
    end
    for (int n = 0; n < count; n++) begin
      @(negedge clk);
      if (sp_pending) check(sp_rdata == sp_expected, "single-port read data");
      if (bank_pending) check(bank_rdata == sp_expected, "bank-shaped read data");
      if (tp_pending) check(tp_rd_data == tp_expected, "two-port read data");
      sp_ce = ($urandom_range(0, 99) < 80);
      sp_we = $urandom_range(0, 1);
      sp_addr = 9'($urandom);
      sp_wdata = random_word();
      sp_pending = sp_ce && !sp_we;
      bank_pending = sp_pending && !sp_addr[8];
      if (sp_pending) sp_expected = sp_model[sp_addr];
      if (sp_ce && sp_we) sp_model[sp_addr] = sp_wdata;
      tp_wr_en = $urandom_range(0, 1);
      tp_rd_en = $urandom_range(0, 1);
      tp_wr_addr = 9'($urandom);
      tp_rd_addr = ($urandom_range(0, 3) == 0) ? tp_wr_addr : 9'($urandom);
      tp_wr_data = random_word();
      tp_pending = tp_rd_en;
      if (tp_rd_en) tp_expected = tp_model[tp_rd_addr];
      if (tp_wr_en) tp_model[tp_wr_addr] = tp_wr_data;
    end
    @(negedge clk);
    sp_ce = 1'b0;
    tp_wr_en = 1'b0;
    tp_rd_en = 1'b0;
  endtask

  // SEQUENCE
  // Reset falls after time zero so that the asynchronous reset sees an edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (5000) @(negedge clk);
    in_rate = 95;
    out_rate = 30;
    repeat (3000) @(negedge clk);
    in_rate = 30;
    out_rate = 95;
    repeat (3000) @(negedge clk);
    in_rate = 100;
    out_rate = 100;
    repeat (2000) @(negedge clk);

    // reset in mid traffic, then traffic from the first cycle after it
    in_rate = 80;
    out_rate = 60;
    repeat (500) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3000) @(negedge clk);
    in_rate = 0;
    out_rate = 100;
    repeat (200) @(negedge clk);
    check(small_seen > 3000 && big_seen > 3000 && slice_seen > 3000, "stream traffic volume");
    check(small_queue.size() == 0 && big_queue.size() == 0 && slice_queue.size() == 0,
          "streams drained");

    run_trees(5000);
    check(wide_history.size() == 0 && odd_history.size() == 0, "trees drained");

    for (int n = 0; n < 2000; n++) begin
      pop_in = $urandom;
      pop_odd_in = 17'($urandom);
      #1;
      check(pop_count == $countones(pop_in), "popcount 32");
      check(pop_odd_count == $countones(pop_odd_in), "popcount 17");
    end

    run_rams(20000);

    $display("test-common lib: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "library mismatches");
    $finish;
  end

endmodule
