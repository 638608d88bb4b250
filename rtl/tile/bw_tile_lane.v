// One probe lane of the soft-assignment engine: register file and FP32 operators.
module bw_tile_lane (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          clear,      // start of an L0 or L1 tile
    input  wire          cmd_valid,
    input  wire [   2:0] cmd_op,
    input  wire [   6:0] cmd_dst,
    input  wire [   6:0] cmd_a,
    input  wire [   6:0] cmd_b,
    input  wire [   6:0] cmd_c,
    input  wire          cmd_neg_a,
    input  wire          cmd_abs_a,
    input  wire          cmd_neg_b,
    input  wire [   5:0] cmd_attr,
    input  wire [  31:0] bcast0,
    input  wire [  31:0] bcast1,
    input  wire [  31:0] bcast2,
    input  wire [   4:0] pixel_x,
    input  wire [   4:0] pixel_y,
    input  wire          coord_we,
    input  wire [   4:0] coord_x,
    input  wire [   4:0] coord_y,
    input  wire          ext_we,
    input  wire [   5:0] ext_sel,
    input  wire [  31:0] ext_data,
    input  wire          rec_we,     // probe record from the Gaussian unit
    input  wire [1087:0] rec_data,
    input  wire [   6:0] rd_sel,
    input  wire [   5:0] rd_attr,
    output reg  [  31:0] rd_data,
    output wire          busy
);

  `include "bw_tile.vh"

  localparam [31:0] FP32_ONE = 32'h3F80_0000;

  // STORAGE
  reg [31:0] regs[0:63];
  reg [31:0] accum[0:48];  // representative opacity and SH
  reg [15:0] sh[0:47];
  reg [4:0] probe_x;
  reg [4:0] probe_y;
  integer k;

  // SPATIAL TERM
  wire signed [5:0] dx = $signed({1'b0, pixel_x}) - $signed({1'b0, probe_x});
  wire signed [5:0] dy = $signed({1'b0, pixel_y}) - $signed({1'b0, probe_y});
  wire [11:0] dist2 = dx * dx + dy * dy;
  wire [31:0] dist2_f;

  bw_int32_to_fp32 u_dist2 (
      .a({20'd0, dist2}),
      .y(dist2_f)
  );

  // OWN ATTRIBUTES
  wire [31:0] sh_wide[0:47];

  genvar j;
  generate
    for (j = 0; j < 48; j = j + 1) begin : g_widen
      bw_fp16_to_fp32 u_widen (
          .a(sh[j]),
          .y(sh_wide[j])
      );
    end
  endgenerate

  wire [31:0] own_cmd = (cmd_attr == 6'd0) ? regs[BW_TL_OPACITY[5:0]] : sh_wide[cmd_attr-6'd1];
  wire [31:0] own_rd = (rd_attr == 6'd0) ? regs[BW_TL_OPACITY[5:0]] : sh_wide[rd_attr-6'd1];
  reg  [31:0] raw_a;
  reg  [31:0] raw_b;
  reg  [31:0] op_c;

  always @(*) begin
    case (cmd_a)
      BW_TL_SRC_B0:   raw_a = bcast0;
      BW_TL_SRC_B1:   raw_a = bcast1;
      BW_TL_SRC_B2:   raw_a = bcast2;
      BW_TL_SRC_DIST: raw_a = dist2_f;
      BW_TL_SRC_OWN:  raw_a = own_cmd;
      BW_TL_SRC_ACC:  raw_a = accum[cmd_attr];
      BW_TL_SRC_ZERO: raw_a = 32'd0;
      BW_TL_SRC_ONE:  raw_a = FP32_ONE;
      default:        raw_a = regs[cmd_a[5:0]];
    endcase
    case (cmd_b)
      BW_TL_SRC_B0:   raw_b = bcast0;
      BW_TL_SRC_B1:   raw_b = bcast1;
      BW_TL_SRC_B2:   raw_b = bcast2;
      BW_TL_SRC_DIST: raw_b = dist2_f;
      BW_TL_SRC_OWN:  raw_b = own_cmd;
      BW_TL_SRC_ACC:  raw_b = accum[cmd_attr];
      BW_TL_SRC_ZERO: raw_b = 32'd0;
      BW_TL_SRC_ONE:  raw_b = FP32_ONE;
      default:        raw_b = regs[cmd_b[5:0]];
    endcase
    case (cmd_c)
      BW_TL_SRC_ACC:  op_c = accum[cmd_attr];
      BW_TL_SRC_ZERO: op_c = 32'd0;
      default:        op_c = regs[cmd_c[5:0]];
    endcase
  end

  always @(*) begin
    case (rd_sel)
      BW_TL_SRC_OWN: rd_data = own_rd;
      BW_TL_SRC_ACC: rd_data = accum[rd_attr];
      default:       rd_data = regs[rd_sel[5:0]];
    endcase
  end

  wire [31:0] op_a = {(cmd_abs_a ? 1'b0 : raw_a[31]) ^ cmd_neg_a, raw_a[30:0]};
  wire [31:0] op_b = {raw_b[31] ^ cmd_neg_b, raw_b[30:0]};

  // OPERATORS
  wire add_valid;
  wire mul_valid;
  wire madd_valid;
  wire exp_valid;
  wire recip_valid;
  wire [31:0] add_y;
  wire [31:0] mul_y;
  wire [31:0] madd_y;
  wire [31:0] exp_y;
  wire [31:0] recip_y;

  bw_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (cmd_valid && cmd_op == BW_TL_ADD),
      .a        (op_a),
      .b        (op_b),
      .out_valid(add_valid),
      .y        (add_y)
  );

  bw_fp32_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (cmd_valid && cmd_op == BW_TL_MUL),
      .a        (op_a),
      .b        (op_b),
      .out_valid(mul_valid),
      .y        (mul_y)
  );

  bw_fp32_madd u_madd (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (cmd_valid && cmd_op == BW_TL_MADD),
      .a        (op_a),
      .b        (op_b),
      .c        (op_c),
      .out_valid(madd_valid),
      .y        (madd_y)
  );

  bw_fp32_exp u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (cmd_valid && cmd_op == BW_TL_EXP),
      .a        (op_a),
      .out_valid(exp_valid),
      .y        (exp_y)
  );

  bw_fp32_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (cmd_valid && cmd_op == BW_TL_RECIP),
      .a        (op_a),
      .out_valid(recip_valid),
      .y        (recip_y)
  );

  // DESTINATION TAGS
  // Each operator has its own tag line of its own latency, so results of
  // different operators may land in the same cycle on different registers.
  reg [12:0] add_tag[0:1];
  reg [12:0] mul_tag[0:1];
  reg [12:0] madd_tag[0:3];
  reg [12:0] exp_tag[0:5];
  reg [12:0] recip_tag[0:5];
  wire [12:0] new_tag = {cmd_attr, cmd_dst};
  reg [5:0] pending;

  always @(posedge clk) begin
    add_tag[0]   <= new_tag;
    mul_tag[0]   <= new_tag;
    madd_tag[0]  <= new_tag;
    exp_tag[0]   <= new_tag;
    recip_tag[0] <= new_tag;
    add_tag[1]   <= add_tag[0];
    mul_tag[1]   <= mul_tag[0];
    for (k = 1; k < 4; k = k + 1) madd_tag[k] <= madd_tag[k-1];
    for (k = 1; k < 6; k = k + 1) begin
      exp_tag[k]   <= exp_tag[k-1];
      recip_tag[k] <= recip_tag[k-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pending <= 6'd0;
    else
      pending <= pending + {5'd0, cmd_valid && cmd_op != BW_TL_INIT} - {5'd0, add_valid} - {5'd0, mul_valid} -
          {5'd0, madd_valid} - {5'd0, exp_valid} - {5'd0, recip_valid};
  end

  assign busy = (pending != 6'd0);

  // WRITE BACK
  task automatic write_result;
    input [12:0] tag;
    input [31:0] value;
    begin
      if (tag[6]) accum[tag[12:7]] <= value;
      else regs[tag[5:0]] <= value;
    end
  endtask

  always @(posedge clk) begin
    if (clear) begin
      for (k = 0; k < 64; k = k + 1) regs[k] <= 32'd0;
      for (k = 0; k < 48; k = k + 1) sh[k] <= 16'd0;
      regs[BW_TL_W[5:0]] <= FP32_ONE;
    end else begin
      if (ext_we) regs[ext_sel] <= ext_data;
      if (rec_we) begin
        for (k = 0; k < 10; k = k + 1) regs[BW_TL_P0[5:0]+k[5:0]] <= rec_data[32*k+:32];
        for (k = 0; k < 48; k = k + 1) sh[k] <= rec_data[320+16*k+:16];
      end
      if (cmd_valid && cmd_op == BW_TL_INIT) begin
        accum[0] <= regs[BW_TL_OPACITY[5:0]];
        for (k = 1; k < 49; k = k + 1) accum[k] <= sh_wide[k-1];
      end
      if (add_valid) write_result(add_tag[1], add_y);
      if (mul_valid) write_result(mul_tag[1], mul_y);
      if (madd_valid) write_result(madd_tag[3], madd_y);
      if (exp_valid) write_result(exp_tag[5], exp_y);
      if (recip_valid) write_result(recip_tag[5], recip_y);
    end
  end

  always @(posedge clk) begin
    if (coord_we) begin
      probe_x <= coord_x;
      probe_y <= coord_y;
    end
  end

endmodule
