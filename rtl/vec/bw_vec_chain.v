// Operator chain of the vector unit: every beat passes every stage, bypassed or not.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_vec_chain #(
    parameter TW = 1,
    parameter SLOTS = 32
) (
    input wire clk,
    input wire rst_n,
    input wire flush,
    input wire in_valid,
    input wire [TW-1:0] in_tag,
    input wire [1023:0] in_x,
    input wire [511:0] hyp_index,  // FP32 hypothesis indices of the beat, beside in_x
    input wire [32*SLOTS-1:0] sa_lo,
    input wire [32*SLOTS-1:0] sa_hi,
    input wire [32*SLOTS-1:0] sb_lo,
    input wire [32*SLOTS-1:0] sb_hi,
    input wire [1023:0] vreg,
    input wire [31:0] inv_c,
    input wire [31:0] inv_n,
    input wire [31:0] invd_base,
    input wire [31:0] invd_step,
    input wire [31:0] epsilon,
    input wire param_we,
    input wire [2:0] param_addr,
    input wire [1:0] param_quarter,
    input wire [511:0] param_data,
    input wire [1023:0] acc_old,
    input wire [31:0] acc_use,  // lanes whose addend is the accumulator
    output wire pre_valid,  // a beat enters the last multiply-add next cycle
    output wire [TW-1:0] pre_tag,
    output wire [1023:0] f3_a,
    output wire [1023:0] sum_y,
    output wire out_valid,
    output wire [TW-1:0] out_tag,
    output reg [1023:0] out_y,
    output reg short_valid,  // a beat that used no stage
    output reg [TW-1:0] short_tag,
    output reg [1023:0] short_y,
    output wire busy
);

  `include "bw_fp.vh"
  `include "bw_vec.vh"

  localparam LAST = BW_VEC_CHAIN_LAT;
  localparam C_E = BW_VEC_FMA_LAT;
  localparam C_A2 = C_E + BW_VEC_EXP_LAT;
  localparam C_R = C_A2 + BW_VEC_LANES_ADD_LAT;
  localparam C_M2 = C_R + BW_VEC_ROOT_LAT;
  localparam C_F3 = C_M2 + BW_VEC_MUL_LAT;
  localparam C_O = C_F3 + BW_VEC_FMA_LAT;

  // TAG AND VALID PIPELINE
  // A beat that uses no stage and accumulates nothing leaves by its own port one cycle after it
  // enters, beside the chain's exit.
  reg [TW-1:0] tag_pipe[0:LAST];
  reg [LAST:0] valid_pipe;
  wire in_short = in_tag[BW_VEC_C_SHORT];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= {(LAST + 1) {1'b0}};
    else if (flush) valid_pipe <= {(LAST + 1) {1'b0}};
    else valid_pipe <= {valid_pipe[LAST-1:0], in_valid && !in_short};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) short_valid <= 1'b0;
    else if (flush) short_valid <= 1'b0;
    else short_valid <= in_valid && in_short;
  end

  always @(posedge clk) begin
    tag_pipe[0] <= in_tag;
    for (k = 1; k <= LAST; k = k + 1) tag_pipe[k] <= tag_pipe[k-1];
    short_tag <= in_tag;
    short_y   <= in_tag[BW_VEC_C_RELU] ? relu(in_x) : in_x;
  end

  assign pre_valid = valid_pipe[C_F3-1];
  assign pre_tag = tag_pipe[C_F3-1];
  assign out_valid = valid_pipe[LAST];
  assign out_tag = tag_pipe[LAST];
  assign busy = (|valid_pipe) || short_valid;

  function [1023:0] relu(input [1023:0] v);
    integer i;
    reg [31:0] lane;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        lane = v[i*32+:32];
        if ((lane[30:23] == 8'hFF) && (lane[22:0] != 23'd0)) relu[i*32+:32] = BW_FP32_QNAN;
        else if (lane[31]) relu[i*32+:32] = 32'd0;
        else relu[i*32+:32] = lane;
      end
    end
  endfunction

  function [1023:0] broadcast(input [31:0] v);
    broadcast = {32{v}};
  endfunction

  function [1023:0] negate(input [1023:0] v);
    integer i;
    begin
      negate = v;
      for (i = 0; i < 32; i = i + 1) negate[i*32+31] = ~v[i*32+31];
    end
  endfunction

  function [31:0] slot(input [32*SLOTS-1:0] all, input [BW_VEC_JW-1:0] j);
    slot = all[j*32+:32];
  endfunction

  function [1023:0] halves(input [31:0] lo, input [31:0] hi);
    halves = {{16{hi}}, {16{lo}}};
  endfunction

  // INPUT REGISTERS
  // The operands of the first multiply-add are selected ahead of their registers, so the
  // multiply-add reads registers alone.
  wire [2:0] in_m1 = in_tag[BW_VEC_C_M1+:3];
  wire [2:0] in_a1 = in_tag[BW_VEC_C_A1+:3];
  wire in_neg = (in_tag[BW_VEC_C_E+:2] == BW_VEC_E_NEG);
  wire [BW_VEC_JW-1:0] in_j = in_tag[BW_VEC_T_J+:BW_VEC_JW];
  wire [31:0] sa_lo_in = slot(sa_lo, in_j);
  wire [31:0] sa_hi_in = slot(sa_hi, in_j);
  reg [31:0] f1_b_in;
  reg [1023:0] f1_c_in;

  always @(*) begin
    case (in_m1)
      BW_VEC_M1_GELU: f1_b_in = BW_VEC_GELU_SCALE;
      BW_VEC_M1_INVC: f1_b_in = inv_c;
      BW_VEC_M1_INVN: f1_b_in = inv_n;
      BW_VEC_M1_STEP: f1_b_in = invd_step;
      default: f1_b_in = BW_VEC_ONE;
    endcase
    f1_b_in[31] = f1_b_in[31] ^ in_neg;
    case (in_a1)
      BW_VEC_A1_SUBA: f1_c_in = negate(halves(sa_lo_in, sa_hi_in));
      BW_VEC_A1_BASE: f1_c_in = broadcast(invd_base);
      BW_VEC_A1_EPS: f1_c_in = broadcast(epsilon);
      BW_VEC_A1_SUBV: f1_c_in = negate(vreg);
      default: f1_c_in = broadcast(BW_VEC_NEG_ZERO);
    endcase
  end

  reg [1023:0] x0;
  reg [1023:0] f1_a;
  reg [31:0] f1_b;
  reg [1023:0] f1_c;
  reg [1:0] none0;
  reg [31:0] in_window;

  always @(posedge clk) begin
    x0 <= in_x;
    f1_a <= (in_m1 == BW_VEC_M1_STEP) ? {hyp_index, hyp_index} : in_x;
    f1_b <= f1_b_in;
    f1_c <= f1_c_in;
    none0 <= {sa_hi_in == BW_VEC_NEG_INF, sa_lo_in == BW_VEC_NEG_INF};
  end

  integer l;
  always @(*) begin
    for (l = 0; l < 32; l = l + 1) in_window[l] = (x0[l*32+:32] != BW_VEC_NEG_INF);
  end

  wire [31:0] window_e;

  bw_vec_delay #(
      .W(32),
      .N(C_A2)
  ) u_window (
      .clk(clk),
      .d  (in_window),
      .q  (window_e)
  );

  // No score in window leaves the maximum at -inf, and the whole pixel is written as +0.
  wire [1:0] none_m2;

  bw_vec_delay #(
      .W(2),
      .N(C_M2)
  ) u_none (
      .clk(clk),
      .d  (none0),
      .q  (none_m2)
  );

  genvar g;

  // FIRST MULTIPLY-ADD
  // A step with no first multiply or add runs x 1 + (-0), which returns x, and the sigmoid's
  // negation rides on the sign of that 1, so the exponential reads the multiply-add alone.
  wire [1023:0] f1_y;
  wire [1023:0] x0_e;

  bw_vec_lanes_fma u_f1 (
      .clk(clk),
      .rst_n(rst_n),
      .a(f1_a),
      .b(broadcast(f1_b)),
      .c(f1_c),
      .y(f1_y)
  );

  bw_vec_delay #(
      .W(1024),
      .N(C_E)
  ) u_x0_e (
      .clk(clk),
      .d  (x0),
      .q  (x0_e)
  );

  wire [BW_VEC_CFG_W-1:0] cfg_e = tag_pipe[C_E][BW_VEC_CFG_W-1:0];
  wire f1_on = (cfg_e[BW_VEC_C_M1+:3] != BW_VEC_M1_BYP) ||
      (cfg_e[BW_VEC_C_A1+:3] != BW_VEC_A1_BYP) || (cfg_e[BW_VEC_C_E+:2] != BW_VEC_E_BYP);
  wire [1023:0] v_e = f1_on ? f1_y : x0_e;
  wire [1023:0] keep_e = cfg_e[BW_VEC_C_KEEP] ? v_e : x0_e;
  wire [1023:0] keep_m2_early;

  bw_vec_delay #(
      .W(1024),
      .N(C_M2 - 1 - C_E)
  ) u_keep (
      .clk(clk),
      .d  (keep_e),
      .q  (keep_m2_early)
  );

  // EXPONENTIAL
  wire [1023:0] e_y;
  wire [1023:0] a1_bypass;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_exp
      bw_vec_lanes_exp u_exp (
          .clk(clk),
          .rst_n(rst_n),
          .a(f1_y[g*512+:512]),
          .y(e_y[g*512+:512])
      );
    end
  endgenerate

  bw_vec_delay #(
      .W(1024),
      .N(BW_VEC_EXP_LAT)
  ) u_a1_bypass (
      .clk(clk),
      .d  (v_e),
      .q  (a1_bypass)
  );

  reg [1023:0] v_a2;
  always @(*) begin
    v_a2 = (tag_pipe[C_A2][BW_VEC_C_E+:2] == BW_VEC_E_BYP) ? a1_bypass : e_y;
    if (tag_pipe[C_A2][BW_VEC_C_ZWIN]) begin
      for (l = 0; l < 32; l = l + 1) if (!window_e[l]) v_a2[l*32+:32] = 32'd0;
    end
  end

  // ONE PLUS
  // Only the sigmoid adds one, always to an exponential, so the adder reads the exponential alone.
  wire [1023:0] a2_sum;
  wire [1023:0] e_bypass;

  bw_vec_lanes_add u_a2 (
      .clk(clk),
      .rst_n(rst_n),
      .a(e_y),
      .b(broadcast(BW_VEC_ONE)),
      .y(a2_sum)
  );

  bw_vec_delay #(
      .W(1024),
      .N(BW_VEC_LANES_ADD_LAT)
  ) u_e_bypass (
      .clk(clk),
      .d  (v_a2),
      .q  (e_bypass)
  );

  wire [1023:0] v_r = tag_pipe[C_R][BW_VEC_C_A2] ? a2_sum : e_bypass;

  // RECIPROCAL AND ROOT
  // The shorter of the two results waits for the longer, so both leave the stage together.
  localparam RECIP_WAIT = BW_VEC_ROOT_LAT - BW_FP32_RECIP_LAT;
  localparam ROOT_WAIT = BW_VEC_ROOT_LAT - BW_FP32_RSQRT_LAT;

  wire [1023:0] recip_y;
  wire [1023:0] r_y;
  wire [  31:0] root_y;
  wire [  31:0] root_y_late;
  wire [1023:0] a2_bypass;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_recip
      bw_vec_lanes_recip u_recip (
          .clk(clk),
          .rst_n(rst_n),
          .a(v_r[g*512+:512]),
          .y(recip_y[g*512+:512])
      );
    end

    if (RECIP_WAIT > 0) begin : g_recip_wait
      bw_vec_delay #(
          .W(1024),
          .N(RECIP_WAIT)
      ) u_recip_late (
          .clk(clk),
          .d  (recip_y),
          .q  (r_y)
      );
    end else begin : g_recip_now
      assign r_y = recip_y;
    end

    if (ROOT_WAIT > 0) begin : g_root_wait
      bw_vec_delay #(
          .W(32),
          .N(ROOT_WAIT)
      ) u_root_late (
          .clk(clk),
          .d  (root_y),
          .q  (root_y_late)
      );
    end else begin : g_root_now
      assign root_y_late = root_y;
    end
  endgenerate

  bw_fp32_rsqrt u_rsqrt (
      .clk(clk),
      .rst_n(rst_n),
      .en(1'b1),
      .in_valid(1'b0),
      .a(v_r[31:0]),
      .out_valid(),
      .y(root_y)
  );

  bw_vec_delay #(
      .W(1024),
      .N(BW_VEC_ROOT_LAT)
  ) u_a2_bypass (
      .clk(clk),
      .d  (v_r),
      .q  (a2_bypass)
  );

  // MULTIPLY
  // The selects of both operands are registered a cycle ahead, one copy per byte of each lane, to
  // keep the decode and its fan-out out of the product stage. With one copy per lane, the select
  // drove 32 bits and missed the clock into the multiplier's first stage. A step without a product
  // here multiplies by one, which returns its value, so the last multiply-add reads the multiplier
  // alone.
  localparam SELECT_COPIES = 128;  // one per byte of the 32 lanes
  wire [1:0] r_op_early = tag_pipe[C_M2-1][BW_VEC_C_R+:2];
  wire [1:0] m2_op_early = tag_pipe[C_M2-1][BW_VEC_C_M2+:2];
  wire [BW_VEC_JW-1:0] j_m2_early = tag_pipe[C_M2-1][BW_VEC_T_J+:BW_VEC_JW];
  (* keep *) reg [SELECT_COPIES-1:0] m2_recip;
  (* keep *) reg [SELECT_COPIES-1:0] m2_root;
  reg [1023:0] m2_b;

  always @(posedge clk) begin
    m2_recip <= {SELECT_COPIES{r_op_early == BW_VEC_R_RECIP}};
    m2_root  <= {SELECT_COPIES{r_op_early == BW_VEC_R_RSQRT}};
    case (m2_op_early)
      BW_VEC_M2_KEEP: m2_b <= keep_m2_early;
      BW_VEC_M2_SB: m2_b <= halves(slot(sb_lo, j_m2_early), slot(sb_hi, j_m2_early));
      default: m2_b <= broadcast(BW_VEC_ONE);
    endcase
  end

  reg [1023:0] v_m2;
  always @(*) begin
    for (l = 0; l < SELECT_COPIES; l = l + 1) begin
      if (m2_recip[l]) v_m2[l*8+:8] = r_y[l*8+:8];
      else if (m2_root[l]) v_m2[l*8+:8] = (l < 4) ? root_y_late[(l%4)*8+:8] : 8'd0;
      else v_m2[l*8+:8] = a2_bypass[l*8+:8];
    end
  end

  wire [1023:0] m2_product;
  wire zzero_m2 = tag_pipe[C_M2][BW_VEC_C_ZZERO] && (m2_b[30:0] == 31'd0);
  wire znone_m2 = tag_pipe[C_M2][BW_VEC_C_ZNONE];
  wire [1:0] zero_f3;

  bw_vec_delay #(
      .W(2),
      .N(BW_VEC_MUL_LAT)
  ) u_zero (
      .clk(clk),
      .d  ({zzero_m2 || (znone_m2 && none_m2[1]), zzero_m2 || (znone_m2 && none_m2[0])}),
      .q  (zero_f3)
  );

  bw_vec_lanes_mul u_m2 (
      .clk(clk),
      .rst_n(rst_n),
      .a(v_m2),
      .b(m2_b),
      .y(m2_product)
  );

  wire [1023:0] keep_f3_early;

  bw_vec_delay #(
      .W(1024),
      .N(BW_VEC_MUL_LAT)
  ) u_keep_f3 (
      .clk(clk),
      .d  (keep_m2_early),
      .q  (keep_f3_early)
  );

  // PARAMETERS
  wire [511:0] param_q[0:3];

  generate
    for (g = 0; g < 4; g = g + 1) begin : g_param
      bw_ram_1r1w #(
          .DEPTH(8),
          .WIDTH(512)
      ) u_param (
          .clk    (clk),
          .wr_en  (param_we && (param_quarter == g)),
          .wr_addr(param_addr),
          .wr_data(param_data),
          .rd_en  (valid_pipe[C_F3-2]),
          .rd_addr(tag_pipe[C_F3-2][BW_VEC_T_S+:3]),
          .rd_data(param_q[g])
      );
    end
  endgenerate

  // LAST MULTIPLY-ADD
  // Every operand comes from a register, apart from the accumulator lanes, which the RAM drives.
  // Sums take this multiply-add with a factor of one, and products that the arithmetic fuses into
  // their sum take the kept value as the second factor.
  wire [BW_VEC_CFG_W-1:0] cfg_f3_early = tag_pipe[C_F3-1][BW_VEC_CFG_W-1:0];
  wire [1:0] m3_op_early = cfg_f3_early[BW_VEC_C_M3+:2];
  reg [1023:0] f3_b;
  reg [1023:0] f3_c;

  always @(posedge clk) begin
    case (m3_op_early)
      BW_VEC_M3_GAMMA: f3_b <= {param_q[1], param_q[0]};
      BW_VEC_M3_INVC: f3_b <= broadcast(inv_c);
      BW_VEC_M3_FUSE: f3_b <= keep_f3_early;
      default: f3_b <= broadcast(BW_VEC_ONE);
    endcase
    f3_c <= cfg_f3_early[BW_VEC_C_A3] ? {param_q[3], param_q[2]} : broadcast(BW_VEC_NEG_ZERO);
  end

  reg [1023:0] v_f3;
  reg [1023:0] f3_c_lanes;
  always @(*) begin
    for (l = 0; l < 32; l = l + 1) begin
      v_f3[l*32+:32] = zero_f3[l/16] ? 32'd0 : m2_product[l*32+:32];
      f3_c_lanes[l*32+:32] = acc_use[l] ? acc_old[l*32+:32] : f3_c[l*32+:32];
    end
  end

  wire [1023:0] f3_y;
  wire [1023:0] m3_bypass;

  bw_vec_lanes_fma u_f3 (
      .clk(clk),
      .rst_n(rst_n),
      .a(v_f3),
      .b(f3_b),
      .c(f3_c_lanes),
      .y(f3_y)
  );

  bw_vec_delay #(
      .W(1024),
      .N(BW_VEC_FMA_LAT)
  ) u_m3_bypass (
      .clk(clk),
      .d  (v_f3),
      .q  (m3_bypass)
  );

  assign f3_a  = v_f3;
  assign sum_y = f3_y;

  wire [BW_VEC_CFG_W-1:0] cfg_o = tag_pipe[C_O][BW_VEC_CFG_W-1:0];
  wire [1023:0] v_o = ((cfg_o[BW_VEC_C_M3+:2] != BW_VEC_M3_BYP) || cfg_o[BW_VEC_C_A3]) ? f3_y :
      m3_bypass;

  // OUTPUT REGISTER WITH RELU

  always @(posedge clk) out_y <= tag_pipe[C_O][BW_VEC_C_RELU] ? relu(v_o) : v_o;

endmodule
