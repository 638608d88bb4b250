module tb_vec_fp;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic [31:0] a;
  logic [31:0] exp_ref;
  logic [31:0] exp_vec;
  logic [31:0] root_ref;
  logic [31:0] root_vec;
  logic [31:0] recip_ref;
  logic [31:0] recip_vec;

  `include "bw_fp.vh"
  `include "bw_vec.vh"

  localparam EXP_SKEW = BW_VEC_EXP_LAT - BW_FP32_EXP_LAT;
  localparam ROOT_SKEW = BW_VEC_RSQRT_LAT - BW_FP32_RSQRT_LAT;
  localparam RECIP_SKEW = BW_VEC_RECIP_LAT - BW_FP32_RECIP_LAT;

  // SHARED UNITS AND THE UNIT'S PIPELINED COPIES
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

  // The copies are longer than the shared units, so the shared results are delayed to meet them.
  logic [31:0] exp_pipe  [0:7];
  logic [31:0] root_pipe [0:7];
  logic [31:0] recip_pipe[0:7];
  always_ff @(posedge clk) begin
    exp_pipe[0]   <= exp_ref;
    root_pipe[0]  <= root_ref;
    recip_pipe[0] <= recip_ref;
    for (int k = 1; k < 8; k++) begin
      exp_pipe[k]   <= exp_pipe[k-1];
      root_pipe[k]  <= root_pipe[k-1];
      recip_pipe[k] <= recip_pipe[k-1];
    end
  end
  wire [31:0] exp_late = (EXP_SKEW == 0) ? exp_ref : exp_pipe[EXP_SKEW-1];
  wire [31:0] root_late = (ROOT_SKEW == 0) ? root_ref : root_pipe[ROOT_SKEW-1];
  wire [31:0] recip_late = (RECIP_SKEW == 0) ? recip_ref : recip_pipe[RECIP_SKEW-1];

  function automatic logic [31:0] operand();
    logic [31:0] v;
    v = $urandom;
    case ($urandom_range(
        9
    ))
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
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int i = 0; i < count + 8; i++) begin
      @(negedge clk);
      a = operand();
      if (i >= 8) begin
        checked++;
        if (exp_vec !== exp_late || root_vec !== root_late || recip_vec !== recip_late) begin
          if (errors < 5)
            $display(
                "ERROR: a %08x exp %08x/%08x root %08x/%08x recip %08x/%08x",
                a,
                exp_vec,
                exp_late,
                root_vec,
                root_late,
                recip_vec,
                recip_late
            );
          errors++;
        end
      end
    end
    $display("tb_vec_fp: %0d operands, %0d errors", checked, errors);
    if (errors != 0) $fatal(1, "tb_vec_fp failed");
    $finish;
  end
endmodule
