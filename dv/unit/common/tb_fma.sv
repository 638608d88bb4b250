// Testbench for the FP32 fused multiply-add against precomputed vectors.
module tb_fma;

  `include "bw_fp.vh"

  localparam RESET_VECTORS = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic in_valid = 1'b0;
  logic [31:0] a = '0;
  logic [31:0] b = '0;
  logic [31:0] c = '0;
  wire out_valid;
  wire [31:0] y;

  always #5 clk = !clk;

  bw_fp32_fma u_fma (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (in_valid),
      .a        (a),
      .b        (b),
      .c        (c),
      .out_valid(out_valid),
      .y        (y)
  );

  // EXPECTED RESULTS
  typedef struct {
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] y;
    longint      issued;
  } entry_t;

  entry_t pending[$];
  longint enabled_cycles = 0;
  int passed = 0;
  int failed = 0;
  int checked = 0;
  int issued = 0;
  string vec_file;
  int en_percent = 75;
  int valid_percent = 85;

  function automatic void fail(string message);
    failed++;
    if (failed <= 10) $display("MISMATCH %s", message);
  endfunction

  entry_t head;

  always @(posedge clk) begin
    if (rst_n && en) begin
      enabled_cycles <= enabled_cycles + 1;
      if (out_valid) begin
        if (pending.size() == 0) begin
          fail($sformatf("result %08h with nothing in flight", y));
        end else begin
          head = pending.pop_front();
          checked++;
          if (enabled_cycles - head.issued != BW_FP32_FMA_LAT)
            fail($sformatf("a=%08h b=%08h c=%08h after %0d enabled cycles", head.a, head.b, head.c,
                           enabled_cycles - head.issued));
          else if (y !== head.y)
            fail($sformatf("a=%08h b=%08h c=%08h got %08h expected %08h", head.a, head.b, head.c,
                           y, head.y));
          else passed++;
        end
      end
    end
  end

  // The pipe holds its outputs while en is low.
  logic [31:0] held_y;
  logic held_valid;
  logic was_stalled = 1'b0;

  always @(posedge clk) begin
    if (rst_n && was_stalled && (y !== held_y || out_valid !== held_valid))
      fail($sformatf("outputs moved during a stall: %08h to %08h", held_y, y));
    was_stalled <= rst_n && !en;
    held_y <= y;
    held_valid <= out_valid;
  end

  // STIMULUS
  // Operands change every cycle, also while en is low or in_valid is low, so
  // that a held stage that took new data shows up as a mismatch.
  task automatic drive(input int fd, input int limit);
    entry_t next;
    logic [31:0] next_a, next_b, next_c, next_y;
    int fields;
    bit have = 0;
    while (1) begin
      if (!have && (limit < 0 || issued < limit)) begin
        fields = $fscanf(fd, "%h %h %h %h\n", next_a, next_b, next_c, next_y);
        have = (fields == 4);
        next = '{a: next_a, b: next_b, c: next_c, y: next_y, issued: 0};
      end
      if (!have) break;
      @(negedge clk);
      en = ($urandom_range(0, 99) < en_percent);
      if ($urandom_range(0, 99) < valid_percent) begin
        in_valid = 1'b1;
        a = next.a;
        b = next.b;
        c = next.c;
        if (en) begin
          next.issued = enabled_cycles;
          pending.push_back(next);
          issued++;
          have = 0;
        end
      end else begin
        in_valid = 1'b0;
        a = $urandom;
        b = $urandom;
        c = $urandom;
      end
    end
  endtask

  task automatic drain();
    int wait_cycles = 0;
    while (pending.size() != 0 && wait_cycles < 1000) begin
      @(negedge clk);
      in_valid = 1'b0;
      a = $urandom;
      en = ($urandom_range(0, 99) < en_percent);
      wait_cycles++;
    end
    if (pending.size() != 0) fail($sformatf("%0d results never came out", pending.size()));
    pending.delete();
  endtask

  function automatic int open_vectors();
    int fd = $fopen(vec_file, "r");
    if (fd == 0) fail($sformatf("cannot open %s", vec_file));
    return fd;
  endfunction

  initial begin
    int fd;
    int total;
    if (!$value$plusargs("vectors=%s", vec_file)) vec_file = "fma.hex";
    void'($value$plusargs("en_percent=%d", en_percent));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Reset in mid traffic drops the work in flight, and the first cycle after
    // reset already takes new operands.
    fd = open_vectors();
    if (fd != 0) begin
      drive(fd, RESET_VECTORS);
      rst_n = 1'b0;
      @(negedge clk);
      pending.delete();
      @(posedge clk);
      #1 rst_n = 1'b1;
      $fclose(fd);
    end
    total = checked;
    issued = 0;

    fd = open_vectors();
    if (fd != 0) begin
      drive(fd, -1);
      drain();
      $fclose(fd);
    end
    if (issued < 1000) fail($sformatf("only %0d vectors read from %s", issued, vec_file));
    if (checked - total != issued) fail($sformatf("checked %0d of %0d", checked - total, issued));
    $display("fma: %0d vectors, %0d enabled cycles", issued, enabled_cycles);
    $display("test-common fma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FMA mismatches");
    $finish;
  end

endmodule
