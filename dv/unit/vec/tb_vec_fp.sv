module tb_vec_fp;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] add_ref;
  logic [31:0] add_vec;
  logic [31:0] mul_ref;
  logic [31:0] mul_vec;
  logic [31:0] exp_ref;
  logic [31:0] exp_vec;
  logic [31:0] root_ref;
  logic [31:0] root_vec;
  logic [31:0] recip_ref;
  logic [31:0] recip_vec;

  // SHARED UNITS AND THE UNIT'S PIPELINED COPIES
  bw_fp32_add u_add_ref (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a),
      .b(b),
      .out_valid(),
      .y(add_ref)
  );
  bw_vec_add u_add_vec (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (add_vec)
  );
  bw_fp32_mul u_mul_ref (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a),
      .b(b),
      .out_valid(),
      .y(mul_ref)
  );
  bw_vec_mul u_mul_vec (
      .clk(clk),
      .a  (a),
      .b  (b),
      .y  (mul_vec)
  );
  bw_fp32_exp u_exp_ref (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a),
      .out_valid(),
      .y(exp_ref)
  );
  bw_vec_exp u_exp_vec (
      .clk(clk),
      .a  (a),
      .y  (exp_vec)
  );
  bw_fp32_rsqrt u_root_ref (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a),
      .out_valid(),
      .y(root_ref)
  );
  bw_vec_rsqrt u_root_vec (
      .clk(clk),
      .a  (a),
      .y  (root_vec)
  );

  bw_fp32_recip u_recip_ref (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b1),
      .a(a),
      .out_valid(),
      .y(recip_ref)
  );
  bw_vec_recip u_recip_vec (
      .clk(clk),
      .a  (a),
      .y  (recip_vec)
  );

  // The copies are one or two cycles longer than the shared units.
  logic [31:0] add_mid;
  logic [31:0] add_late;
  logic [31:0] mul_late;
  logic [31:0] exp_late;
  logic [31:0] root_late;
  logic [31:0] recip_mid;
  logic [31:0] recip_late;
  always_ff @(posedge clk) begin
    recip_mid <= recip_ref;
    recip_late <= recip_mid;
    add_mid   <= add_ref;
    add_late  <= add_mid;
    mul_late  <= mul_ref;
    exp_late  <= exp_ref;
    root_late <= root_ref;
  end

  function automatic logic [31:0] operand();
    logic [31:0] v;
    v = $urandom;
    case ($urandom_range(9))
      0: v[30:23] = 8'hFF;  // infinities and NaNs
      1: v[30:23] = 8'h00;  // zeros and subnormals
      2: v[30:23] = 8'd127 + $urandom_range(8) - 4;
      3: v[22:0] = $urandom_range(3) == 0 ? 23'd0 : {23{1'b1}};
      default: ;
    endcase
    return v;
  endfunction

  int errors = 0;
  int checked = 0;
  int count = 200000;

  initial begin
    void'($value$plusargs("count=%d", count));
    a = '0;
    b = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < count + 8; i++) begin
      @(negedge clk);
      a = operand();
      b = $urandom_range(3) == 0 ? {~a[31], a[30:0]} : operand();
      if (i >= 8) begin
        checked++;
        if (add_vec !== add_late || mul_vec !== mul_late || exp_vec !== exp_late ||
            root_vec !== root_late || recip_vec !== recip_late) begin
          if (errors < 5)
            $display("ERROR: add %08x/%08x mul %08x/%08x exp %08x/%08x root %08x/%08x recip %08x/%08x",
                     add_vec, add_late, mul_vec, mul_late, exp_vec, exp_late, root_vec, root_late,
                     recip_vec, recip_late);
          errors++;
        end
      end
    end
    $display("tb_vec_fp: %0d operand pairs, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "tb_vec_fp failed");
    $finish;
  end
endmodule
