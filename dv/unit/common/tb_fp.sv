// Testbench for the FP operators against precomputed vectors.
module tb_fp;

  `include "bw_fp.vh"

  localparam MAX_VECTORS = 90000;
  localparam [31:0] ONE = 32'h3F80_0000;
  localparam [31:0] GELU_SCALE = 32'h3FD9_DB23;

  typedef enum int {
    OP_ADD,
    OP_MUL,
    OP_MAC,
    OP_H2F,
    OP_F2H,
    OP_I2F,
    OP_CMP,
    OP_RECIP,
    OP_RSQRT,
    OP_EXP,
    OP_SIGMOID,
    OP_GELU,
    OP_COUNT
  } op_t;

  string op_names[OP_COUNT] = '{
      "add",
      "mul",
      "mac",
      "h2f",
      "f2h",
      "i2f",
      "cmp",
      "recip",
      "rsqrt",
      "exp",
      "sigmoid",
      "gelu"
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en = 1'b0;
  logic [OP_COUNT-1:0] in_valid = '0;
  logic [31:0] a = '0;
  logic [31:0] b = '0;
  logic [31:0] c = '0;

  always #5 clk = !clk;

  // PIPELINED OPERATORS
  wire add_valid, mul_valid, mac_valid, i2f_valid, recip_valid, rsqrt_valid, exp_valid;
  wire [31:0] add_y, mul_y, mac_y, i2f_y, recip_y, rsqrt_y, exp_y;

  bw_fp32_add u_add (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_ADD]), .a(a), .b(b),
      .out_valid(add_valid), .y(add_y));
  bw_fp32_mul u_mul (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_MUL]), .a(a), .b(b),
      .out_valid(mul_valid), .y(mul_y));
  bw_fp16_mac u_mac (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_MAC]), .a(a[15:0]), .b(b[15:0]),
      .c(c), .out_valid(mac_valid), .y(mac_y));
  bw_int32_to_fp32 u_i2f (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_I2F]), .a(a),
      .out_valid(i2f_valid), .y(i2f_y));

  // VARIANTS CHECKED AGAINST THE OPERATORS ABOVE
  // The multiply-add with deferred rounding takes c, wherever it can, as its predecessor with a
  // pending increment (on about half of the operands), and must give the same value once its own
  // increment is made. The conversion with its shift in a stage of its own must give the same
  // results one enabled cycle later.
  wire c_pred = (c[30:0] != 31'd0) && !((c[30:23] == 8'hFF) && (c[22:0] != 23'd0)) &&
                (a[1] ^ b[1] ^ c[1]);
  wire [31:0] c_defer = c_pred ? {c[31], c[30:0] - 31'd1} : c;
  wire defer_valid, defer_up, i2f_split_valid;
  wire [31:0] defer_y, i2f_split_y;

  bw_fp16_mac_core #(.DEFER_ROUND(1)) u_mac_defer (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_MAC]), .a(a[15:0]), .b(b[15:0]),
      .c(c_defer), .c_up(c_pred), .out_valid(defer_valid), .y(defer_y), .y_up(defer_up));

  bw_int32_to_fp32 #(.SHIFT_STAGE(1)) u_i2f_split (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_I2F]), .a(a),
      .out_valid(i2f_split_valid), .y(i2f_split_y));

  int variant_checked = 0;
  int variant_failed = 0;
  logic [31:0] i2f_results[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      i2f_results.delete();
    end else if (en) begin
      if (defer_valid !== mac_valid) begin
        variant_failed++;
        $display("MISMATCH mac deferred valid %b against %b", defer_valid, mac_valid);
      end else if (mac_valid) begin
        variant_checked++;
        if ({defer_y[31], defer_y[30:0] + {30'd0, defer_up}} !== mac_y) begin
          variant_failed++;
          if (variant_failed <= 5)
            $display("MISMATCH mac deferred got %08h up %b expected %08h", defer_y, defer_up, mac_y);
        end
      end
      if (i2f_valid) i2f_results.push_back(i2f_y);
      if (i2f_split_valid) begin
        variant_checked++;
        if (i2f_results.size() == 0 || i2f_results.pop_front() !== i2f_split_y) begin
          variant_failed++;
          if (variant_failed <= 5) $display("MISMATCH i2f split got %08h", i2f_split_y);
        end
      end
    end
  end
  bw_fp32_recip u_recip (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_RECIP]), .a(a),
      .out_valid(recip_valid), .y(recip_y));
  bw_fp32_rsqrt u_rsqrt (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_RSQRT]), .a(a),
      .out_valid(rsqrt_valid), .y(rsqrt_y));
  bw_fp32_exp u_exp (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_EXP]), .a(a),
      .out_valid(exp_valid), .y(exp_y));

  // SIGMOID CHAIN
  wire sig_exp_valid, sig_add_valid, sigmoid_valid;
  wire [31:0] sig_exp_y, sig_add_y, sigmoid_y;

  bw_fp32_exp u_sig_exp (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_SIGMOID]), .a(a ^ 32'h8000_0000),
      .out_valid(sig_exp_valid), .y(sig_exp_y));
  bw_fp32_add u_sig_add (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(sig_exp_valid), .a(ONE), .b(sig_exp_y),
      .out_valid(sig_add_valid), .y(sig_add_y));
  bw_fp32_recip u_sig_recip (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(sig_add_valid), .a(sig_add_y),
      .out_valid(sigmoid_valid), .y(sigmoid_y));

  // GELU CHAIN
  wire g_scale_valid, g_exp_valid, g_add_valid, g_recip_valid, gelu_valid;
  wire [31:0] g_scale_y, g_exp_y, g_add_y, g_recip_y, gelu_y;
  logic [31:0] gelu_x_queue[$];
  logic [31:0] gelu_x;

  always_comb gelu_x = (gelu_x_queue.size() != 0) ? gelu_x_queue[0] : 32'd0;

  bw_fp32_mul u_g_scale (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(in_valid[OP_GELU]), .a(GELU_SCALE), .b(a),
      .out_valid(g_scale_valid), .y(g_scale_y));
  bw_fp32_exp u_g_exp (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(g_scale_valid), .a(g_scale_y ^ 32'h8000_0000),
      .out_valid(g_exp_valid), .y(g_exp_y));
  bw_fp32_add u_g_add (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(g_exp_valid), .a(ONE), .b(g_exp_y),
      .out_valid(g_add_valid), .y(g_add_y));
  bw_fp32_recip u_g_recip (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(g_add_valid), .a(g_add_y),
      .out_valid(g_recip_valid), .y(g_recip_y));
  bw_fp32_mul u_g_mul (
      .clk(clk), .rst_n(rst_n), .en(en), .in_valid(g_recip_valid), .a(gelu_x), .b(g_recip_y),
      .out_valid(gelu_valid), .y(gelu_y));

  always @(posedge clk) begin
    if (en && in_valid[OP_GELU]) gelu_x_queue.push_back(a);
    if (en && g_recip_valid) void'(gelu_x_queue.pop_front());
  end

  // COMBINATIONAL OPERATORS
  wire [31:0] h2f_y;
  wire [15:0] f2h_y;
  wire cmp_lt, cmp_eq, cmp_unord;

  bw_fp16_to_fp32 u_h2f (.a(a[15:0]), .y(h2f_y));
  bw_fp32_to_fp16 u_f2h (.a(a), .y(f2h_y));
  bw_fp32_cmp u_cmp (.a(a), .b(b), .lt(cmp_lt), .eq(cmp_eq), .unord(cmp_unord));

  // VECTORS AND CHECKING
  logic [31:0] vec_a[MAX_VECTORS];
  logic [31:0] vec_b[MAX_VECTORS];
  logic [31:0] vec_c[MAX_VECTORS];
  logic [31:0] vec_y[MAX_VECTORS];
  int vec_count;
  int passed = 0;
  int failed = 0;
  int op_failed;
  int checked;
  op_t current;
  logic [31:0] expected_queue[$];
  logic [31:0] input_queue[$];
  string vec_dir;

  function automatic logic result_valid(op_t op);
    case (op)
      OP_ADD: return add_valid;
      OP_MUL: return mul_valid;
      OP_MAC: return mac_valid;
      OP_I2F: return i2f_valid;
      OP_RECIP: return recip_valid;
      OP_RSQRT: return rsqrt_valid;
      OP_EXP: return exp_valid;
      OP_SIGMOID: return sigmoid_valid;
      OP_GELU: return gelu_valid;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] result(op_t op);
    case (op)
      OP_ADD: return add_y;
      OP_MUL: return mul_y;
      OP_MAC: return mac_y;
      OP_RECIP: return recip_y;
      OP_RSQRT: return rsqrt_y;
      OP_EXP: return exp_y;
      OP_SIGMOID: return sigmoid_y;
      OP_GELU: return gelu_y;
      OP_H2F: return h2f_y;
      OP_F2H: return {16'd0, f2h_y};
      OP_I2F: return i2f_y;
      OP_CMP: return {29'd0, cmp_lt, cmp_eq, cmp_unord};
      default: return 32'd0;
    endcase
  endfunction

  task automatic compare(logic [31:0] operand, logic [31:0] got, logic [31:0] expected);
    checked++;
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      op_failed++;
      if (op_failed <= 5)
        $display("MISMATCH %s a=%08h got %08h expected %08h", op_names[current], operand, got,
                 expected);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && en && result_valid(current)) begin
      if (expected_queue.size() == 0) begin
        failed++;
        $display("MISMATCH %s unexpected result %08h", op_names[current], result(current));
      end else begin
        compare(input_queue.pop_front(), result(current), expected_queue.pop_front());
      end
    end
  end

  task automatic load(op_t op);
    int fd;
    int fields;
    fd = $fopen({vec_dir, "/", op_names[op], ".hex"}, "r");
    if (fd == 0) begin
      $display("MISMATCH cannot open vectors for %s", op_names[op]);
      failed++;
      vec_count = 0;
      return;
    end
    vec_count = 0;
    while (!$feof(fd) && vec_count < MAX_VECTORS) begin
      fields = $fscanf(fd, "%h %h %h %h\n", vec_a[vec_count], vec_b[vec_count], vec_c[vec_count],
                       vec_y[vec_count]);
      if (fields == 4) vec_count++;
    end
    $fclose(fd);
  endtask

  task automatic run_pipelined(op_t op, int first = 0, int last = -1);
    int index = first;
    int timeout = 0;
    int stop = (last < 0) ? vec_count : last;
    while (index < stop || (last < 0 && expected_queue.size() != 0)) begin
      @(negedge clk);
      en = ($urandom_range(0, 99) < 80);
      in_valid = '0;
      if (index < stop && $urandom_range(0, 99) < 85) begin
        a = vec_a[index];
        b = vec_b[index];
        c = vec_c[index];
        in_valid[op] = 1'b1;
        if (en) begin
          expected_queue.push_back(vec_y[index]);
          input_queue.push_back(vec_a[index]);
          index++;
        end
      end else begin
        a = $urandom;
        b = $urandom;
        c = $urandom;
      end
      timeout++;
      if (timeout > 4 * vec_count + 1000) begin
        $display("MISMATCH %s timed out with %0d results missing", op_names[op],
                 expected_queue.size());
        failed += expected_queue.size();
        expected_queue.delete();
        input_queue.delete();
      end
    end
    @(negedge clk);
    in_valid = '0;
  endtask

  // Reset in mid traffic drops the work in flight, and the first cycle after
  // reset already takes new operands.
  task automatic run_reset(op_t op);
    current = op;
    op_failed = 0;
    checked = 0;
    load(op);
    run_pipelined(op, 0, 100);
    rst_n = 1'b0;
    @(negedge clk);
    expected_queue.delete();
    input_queue.delete();
    gelu_x_queue.delete();
    @(posedge clk);
    #1 rst_n = 1'b1;
    run_pipelined(op, 100, -1);
    $display("%s after reset: %0d vectors, %0d mismatches", op_names[op], checked, op_failed);
  endtask

  task automatic run_comb(op_t op);
    for (int index = 0; index < vec_count; index++) begin
      a = vec_a[index];
      b = vec_b[index];
      c = vec_c[index];
      #1;
      compare(vec_a[index], result(op), vec_y[index]);
    end
  endtask

  initial begin
    if (!$value$plusargs("vecdir=%s", vec_dir)) vec_dir = ".";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int op = 0; op < OP_COUNT; op++) begin
      current = op_t'(op);
      op_failed = 0;
      checked = 0;
      load(current);
      if (current inside {OP_H2F, OP_F2H, OP_CMP}) run_comb(current);
      else run_pipelined(current);
      if (checked != vec_count) begin
        $display("MISMATCH %s checked %0d of %0d", op_names[op], checked, vec_count);
        failed++;
      end
      $display("%s: %0d vectors, %0d mismatches", op_names[op], checked, op_failed);
    end
    run_reset(OP_ADD);
    run_reset(OP_MAC);
    run_reset(OP_EXP);
    run_reset(OP_GELU);
    $display("variants: %0d results, %0d mismatches", variant_checked, variant_failed);
    if (variant_checked == 0) failed++;
    failed += variant_failed;
    $display("test-common fp: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FP operator mismatches");
    $finish;
  end

endmodule
