// One probe lane of the soft-assignment engine: pixel stream and tile-level operators.
module bw_tile_lane (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          clear,        // start of an L0 or L1 tile
    input  wire          level1,
    // tile-level commands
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
    // probe capture
    input  wire          coord_we,
    input  wire [   4:0] coord_x,
    input  wire [   4:0] coord_y,
    input  wire          depth_we,
    input  wire [  31:0] depth_data,
    input  wire          rec_we,       // probe record from the Gaussian unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1087:0] rec_data,     // position, covariance and opacity only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [1535:0] rec_sh,       // FP32 SH before the record's rounding
    // pixel stream
    input  wire [  31:0] stat_var,
    input  wire [  31:0] scale_x,
    input  wire [  31:0] scale_f,
    input  wire          kernel_go,
    input  wire          flush,        // pixels in flight are dropped
    input  wire          spatial_go,   // a pixel enters
    input  wire [   4:0] spatial_x,
    input  wire [   4:0] spatial_y,
    input  wire [  31:0] kernel_dist,
    output wire          z_ready,
    output reg  [  31:0] z,
    input  wire          exp_go,
    input  wire [   2:0] exp_slot,
    input  wire [  31:0] z_min,
    output wire          k_ready,
    output reg  [  31:0] k,
    input  wire          weight_go,
    input  wire [   3:0] weight_slot,
    input  wire [  31:0] norm,
    output wire          r_ready,
    output reg  [  31:0] r,
    output wire          y_ready,
    output reg  [  31:0] y,
    input  wire          moment_go,
    input  wire [   3:0] moment_slot,
    input  wire [  95:0] world,
    output wire          mix_next,     // the mixing products start on the next cycle
    input  wire [   3:0] mix_slot,
    output wire [  31:0] mix_own,
    input  wire          mix_valid,
    input  wire [   3:0] mix_index,
    input  wire [  31:0] mix_r,
    // read-out
    input  wire [   6:0] rd_sel,
    input  wire [   5:0] rd_attr,
    output reg  [  31:0] rd_data,      // registered, one cycle after rd_sel and rd_attr
    output wire          busy
);

  `include "bw_fp.vh"
  `include "bw_tile.vh"

  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  // Every operator takes its operands from a register of its own, so the
  // latencies below count one cycle more than the library's.
  localparam ML = BW_FP32_MUL_LAT + 1;
  localparam AL = BW_FP32_ADD_LAT + 1;
  localparam EL = BW_FP32_EXP_LAT + 1;
  localparam DL = BW_FP32_FMA_LAT + 1;
  localparam RL = BW_FP32_RECIP_LAT + 1;

  // Stream offsets from each stage's go pulse.
  localparam S_SPATIAL = 2;
  localparam S_SCALE = S_SPATIAL + ML + 1;
  localparam S_SPAN = S_SCALE + ML;
  localparam K_OFFSET = DL + 1;
  localparam K_SPAN = K_OFFSET + DL + 1;
  localparam E_EXP = AL + 1;
  localparam E_SPAN = E_EXP + EL + 1;
  localparam R_DEPTH = ML + 1;
  localparam R_SPAN = R_DEPTH + ML + 1;
  localparam M_PRODUCT = AL + 1;
  localparam M_ACCUM = AL + ML + 2;
  localparam M_FIRST = M_ACCUM + 6;  // first moments after the second
  localparam M_MIX = M_ACCUM + 6;
  localparam M_SPAN = M_FIRST + 3;

  // STORAGE
  reg [31:0] regs[0:63];
  reg [31:0] accum[0:48];  // representative opacity and SH
  reg [31:0] sh[0:47];
  reg [4:0] probe_x;
  reg [4:0] probe_y;
  integer i;

  // OWN ATTRIBUTES
  wire [31:0] own_cmd = (cmd_attr == 6'd0) ? regs[BW_TL_OPACITY[5:0]] : sh[cmd_attr-6'd1];
  wire [31:0] own_rd = (rd_attr == 6'd0) ? regs[BW_TL_OPACITY[5:0]] : sh[rd_attr-6'd1];

  always @(posedge clk) begin
    case (rd_sel)
      BW_TL_SRC_OWN: rd_data <= own_rd;
      BW_TL_SRC_ACC: rd_data <= accum[rd_attr];
      default:       rd_data <= regs[rd_sel[5:0]];
    endcase
  end

  // COMMAND OPERANDS
  reg [31:0] raw_a;
  reg [31:0] raw_b;
  reg [31:0] cmd_opc;

  always @(*) begin
    case (cmd_a)
      BW_TL_SRC_B0:   raw_a = bcast0;
      BW_TL_SRC_B1:   raw_a = bcast1;
      BW_TL_SRC_OWN:  raw_a = own_cmd;
      BW_TL_SRC_ACC:  raw_a = accum[cmd_attr];
      BW_TL_SRC_ZERO: raw_a = 32'd0;
      BW_TL_SRC_ONE:  raw_a = FP32_ONE;
      default:        raw_a = regs[cmd_a[5:0]];
    endcase
    case (cmd_b)
      BW_TL_SRC_B0:   raw_b = bcast0;
      BW_TL_SRC_B1:   raw_b = bcast1;
      BW_TL_SRC_OWN:  raw_b = own_cmd;
      BW_TL_SRC_ACC:  raw_b = accum[cmd_attr];
      BW_TL_SRC_ZERO: raw_b = 32'd0;
      BW_TL_SRC_ONE:  raw_b = FP32_ONE;
      default:        raw_b = regs[cmd_b[5:0]];
    endcase
    case (cmd_c)
      BW_TL_SRC_ACC:  cmd_opc = accum[cmd_attr];
      BW_TL_SRC_ZERO: cmd_opc = 32'd0;
      default:        cmd_opc = regs[cmd_c[5:0]];
    endcase
  end

  wire [31:0] cmd_opa = {(cmd_abs_a ? 1'b0 : raw_a[31]) ^ cmd_neg_a, raw_a[30:0]};
  wire [31:0] cmd_opb = {raw_b[31] ^ cmd_neg_b, raw_b[30:0]};
  wire [12:0] cmd_tag = {cmd_attr, cmd_dst};

  // SPATIAL TERM
  // The spatial term of a pixel needs only its coordinates, so it is formed
  // when the pixel enters and waits in a ring until the pixel's distance is
  // out. A pixel's distance takes longer than eight frames at no size.
  reg [S_SPAN:0] spatial_t;
  reg [4:0] spatial_px;
  reg [4:0] spatial_py;
  reg [31:0] spatial_n;
  reg [31:0] spatial_a;
  reg [31:0] spatial_ring[0:7];
  reg [2:0] spatial_wr;
  reg [2:0] spatial_rd;

  wire signed [5:0] dx = $signed({1'b0, spatial_px}) - $signed({1'b0, probe_x});
  wire signed [5:0] dy = $signed({1'b0, spatial_py}) - $signed({1'b0, probe_y});
  wire [11:0] dist2 = dx * dx + dy * dy;
  reg [31:0] dist2_f;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [34:0] dist2_shift;  // fraction bits only
  /* verilator lint_on UNUSEDSIGNAL */

  // The squared pixel distance is below 2^11, so its FP32 value is exact.
  always @(*) begin
    dist2_f = 32'd0;
    dist2_shift = 35'd0;
    for (i = 0; i < 12; i = i + 1) begin
      if (dist2[i]) begin
        dist2_shift = {dist2, 23'd0} >> i;
        dist2_f = {1'b0, 8'd127 + i[7:0], dist2_shift[22:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (spatial_go) begin
      spatial_px <= spatial_x;
      spatial_py <= spatial_y;
    end
    if (spatial_t[0]) spatial_n <= dist2_f;
  end

  wire kmul_go = spatial_t[S_SPATIAL-1] || spatial_t[S_SCALE-1];
  wire [31:0] kmul_a = spatial_t[S_SPATIAL-1] ? stat_var : spatial_a;
  wire [31:0] kmul_b = spatial_t[S_SPATIAL-1] ? spatial_n : scale_x;
  wire kmul_valid;
  wire [31:0] kmul_y;
  reg kmul_go_q;
  reg [31:0] kmul_a_q;
  reg [31:0] kmul_b_q;

  always @(posedge clk) begin
    kmul_a_q <= kmul_a;
    kmul_b_q <= kmul_b;
  end

  // KERNEL STAGE
  // The feature term is fused into the spatial term, and the L1 offset is
  // added on the same operator as e times one, which rounds once like an add.
  reg [K_SPAN:0] kernel_t;
  reg [31:0] kernel_e;
  reg [31:0] kernel_z;
  wire kfma_go = kernel_go || (level1 && kernel_t[K_OFFSET-1]);
  wire [31:0] kfma_a = kernel_go ? kernel_dist : kernel_e;
  wire [31:0] kfma_b = kernel_go ? scale_f : FP32_ONE;
  wire [31:0] kfma_c = kernel_go ? spatial_ring[spatial_rd] : regs[BW_TL_U[5:0]];
  wire kfma_valid;
  wire [31:0] kfma_y;
  reg kfma_go_q;
  reg [31:0] kfma_a_q;
  reg [31:0] kfma_b_q;
  reg [31:0] kfma_c_q;

  always @(posedge clk) begin
    kfma_a_q <= kfma_a;
    kfma_b_q <= kfma_b;
    kfma_c_q <= kfma_c;
  end

  bw_fp32_mul u_kernel_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (kmul_go_q),
      .a        (kmul_a_q),
      .b        (kmul_b_q),
      .out_valid(kmul_valid),
      .y        (kmul_y)
  );

  bw_fp32_fma u_kernel_fma (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (kfma_go_q),
      .a        (kfma_a_q),
      .b        (kfma_b_q),
      .c        (kfma_c_q),
      .out_valid(kfma_valid),
      .y        (kfma_y)
  );

  always @(posedge clk) begin
    if (kmul_valid && spatial_t[S_SPATIAL+ML-1]) spatial_a <= kmul_y;
    if (kmul_valid && spatial_t[S_SCALE+ML-1]) spatial_ring[spatial_wr] <= kmul_y;
    if (kfma_valid && kernel_t[DL-1]) kernel_e <= kfma_y;
    if (kernel_t[K_OFFSET+DL-1]) kernel_z <= level1 ? kfma_y : kernel_e;
  end

  // z is held for the scan and the exponential, so the next pixel's kernel
  // can finish while they still read it.
  always @(posedge clk) begin
    if (kernel_t[K_SPAN]) z <= kernel_z;
  end

  assign z_ready = kernel_t[K_SPAN];

  // EXPONENTIAL STAGE
  reg [E_SPAN:0] exp_t;
  // The exponential outlasts a short frame, so up to two pixels are inside
  // it and their slots queue in order.
  reg [2:0] exp_slots[0:3];
  reg [1:0] exp_slot_wr;
  reg [1:0] exp_slot_rd;
  reg [31:0] shifted;
  reg [31:0] k_ring[0:7];
  wire eadd_valid;
  wire [31:0] eadd_y;
  wire exp_valid;
  wire [31:0] exp_y;

  reg eadd_go_q;
  reg exp_go_q;
  reg [31:0] eadd_a_q;
  reg [31:0] eadd_b_q;
  reg [31:0] exp_a_q;

  always @(posedge clk) begin
    eadd_a_q <= z;
    eadd_b_q <= {~z_min[31], z_min[30:0]};
    exp_a_q  <= {~shifted[31], shifted[30:0]};
  end

  bw_fp32_add u_shift_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (eadd_go_q),
      .a        (eadd_a_q),
      .b        (eadd_b_q),
      .out_valid(eadd_valid),
      .y        (eadd_y)
  );

  bw_fp32_exp u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (exp_go_q),
      .a        (exp_a_q),
      .out_valid(exp_valid),
      .y        (exp_y)
  );

  always @(posedge clk) begin
    if (exp_go) exp_slots[exp_slot_wr] <= exp_slot;
    if (eadd_valid) shifted <= eadd_y;
    if (exp_valid) begin
      k <= exp_y;
      k_ring[exp_slots[exp_slot_rd]] <= exp_y;
    end
  end

  assign k_ready = exp_t[E_SPAN-1];

  // WEIGHT STAGE
  reg [R_SPAN:0] weight_t;
  wire wmul_go = weight_go || weight_t[R_DEPTH-1];
  wire wmul_valid;
  wire [31:0] wmul_y;
  reg [31:0] r_ring[0:15];  // pixels between their weights and their mixing products
  reg [3:0] weight_slot_q;

  reg wmul_go_q;
  reg [31:0] wmul_a_q;
  reg [31:0] wmul_b_q;

  always @(posedge clk) begin
    wmul_a_q <= weight_go ? k_ring[weight_slot[2:0]] : r;
    wmul_b_q <= weight_go ? norm : regs[BW_TL_DP[5:0]];
  end

  bw_fp32_mul u_weight_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (wmul_go_q),
      .a        (wmul_a_q),
      .b        (wmul_b_q),
      .out_valid(wmul_valid),
      .y        (wmul_y)
  );

  always @(posedge clk) begin
    if (weight_go) weight_slot_q <= weight_slot;
    if (wmul_valid && weight_t[ML-1]) begin
      r <= wmul_y;
      r_ring[weight_slot_q] <= wmul_y;
    end
    if (wmul_valid && weight_t[R_DEPTH+ML-1]) y <= wmul_y;
  end

  assign r_ready = weight_t[ML];
  assign y_ready = weight_t[R_SPAN-1];

  // MOMENT STAGE
  // The moment stage shares the adder, multiplier and multiply-add with the
  // tile-level commands, which never run while pixels are in flight.
  reg [M_SPAN:0] moment_t;
  reg [95:0] moment_world;
  reg [31:0] moment_r;
  reg [2:0] moment_index;  // delta, product and accumulation step
  reg [2:0] pair_a;
  reg [2:0] pair_b;
  reg [2:0] pair_q;
  reg fma_s;
  reg add_s;
  reg mul_s;
  reg [31:0] add_sa;
  reg [31:0] add_sb;
  reg [6:0] add_sd;
  reg [31:0] mul_sa;
  reg [31:0] mul_sb;
  reg [6:0] mul_sd;
  reg [31:0] fma_sa;
  reg [31:0] fma_sb;
  reg [31:0] fma_sc;
  reg [6:0] fma_sd;
  integer m;

  // Small fixed views of the register file for the stream operands, so
  // their multiplexers stay a few entries wide.
  wire [31:0] delta[0:7];
  wire [31:0] product[0:7];
  wire [31:0] second[0:7];
  wire [31:0] mixing[0:15];

  genvar j;
  generate
    for (j = 0; j < 16; j = j + 1) begin : g_view
      if (j < 8) begin : g_small
        assign delta[j]   = (j < 3) ? regs[BW_TL_DL0[5:0]+j] : 32'd0;
        assign product[j] = (j < 3) ? regs[BW_TL_T0[5:0]+j] : 32'd0;
        assign second[j]  = (j < 6) ? regs[BW_TL_Q0[5:0]+j] : 32'd0;
      end
      assign mixing[j] = (j < BW_TILE_PROBES) ? regs[BW_TL_N0[5:0]+j] : 32'd0;
    end
  endgenerate

  always @(*) begin
    add_s = 1'b0;
    add_sa = 32'd0;
    add_sb = 32'd0;
    add_sd = BW_TL_W;
    moment_index = 3'd0;
    for (m = 0; m < 3; m = m + 1) begin
      if (moment_go && m == 0 || m > 0 && moment_t[m-1]) begin
        add_s  = 1'b1;
        add_sa = moment_go ? world[31:0] : moment_world[32*m+:32];
        add_sb = {~regs[BW_TL_P0[5:0]+m[5:0]][31], regs[BW_TL_P0[5:0]+m[5:0]][30:0]};
        add_sd = BW_TL_DL0 + m[6:0];
      end
      if (moment_t[M_PRODUCT-1+m]) moment_index = m[2:0];
    end
    if (moment_t[2]) begin
      add_s  = 1'b1;
      add_sa = regs[BW_TL_W[5:0]];
      add_sb = moment_r;
      add_sd = BW_TL_W;
    end
    mul_s  = |moment_t[M_PRODUCT+1:M_PRODUCT-1];
    mul_sa = moment_r;
    mul_sb = delta[moment_index];
    mul_sd = BW_TL_T0 + {4'd0, moment_index};
    pair_a = 3'd0;
    pair_b = 3'd0;
    pair_q = 3'd0;
    fma_s  = 1'b0;
    for (m = 0; m < 6; m = m + 1) begin
      if (moment_t[M_ACCUM-1+m]) begin
        fma_s  = 1'b1;
        pair_a = (m < 3) ? 3'd0 : (m < 5) ? 3'd1 : 3'd2;
        pair_b = (m < 3) ? m[2:0] : (m < 5) ? m[2:0] - 3'd2 : 3'd2;
        pair_q = m[2:0];
      end
    end
    fma_sa = product[pair_a];
    fma_sb = delta[pair_b];
    fma_sc = second[pair_q];
    fma_sd = BW_TL_Q0 + {4'd0, pair_q};

    // The first moments add t times one on the multiply-add, which rounds
    // the exact product and then the sum, so the adder stays free for the
    // next pixel's offsets.
    for (m = 0; m < 3; m = m + 1) begin
      if (moment_t[M_FIRST-1+m]) begin
        fma_s  = 1'b1;
        fma_sa = product[m];
        fma_sb = FP32_ONE;
        fma_sc = regs[BW_TL_M0[5:0]+m[5:0]];
        fma_sd = BW_TL_M0 + m[6:0];
      end
    end
  end

  // The mixing products can outlast the next pixel's moment_go, so they read
  // the weight from the ring at the slot that comes with them.
  always @(posedge clk) begin
    if (moment_go) begin
      moment_world <= world;
      moment_r     <= r_ring[moment_slot];
    end
  end

  assign mix_own  = r_ring[mix_slot];

  assign mix_next = moment_t[M_MIX-2];

  // SHARED OPERATORS
  wire add_go = add_s || (cmd_valid && cmd_op == BW_TL_ADD);
  wire mul_go = mul_s || (cmd_valid && cmd_op == BW_TL_MUL);
  wire fma_go = fma_s || (cmd_valid && cmd_op == BW_TL_FMA);
  wire add_valid;
  wire mul_valid;
  wire fma_valid;
  wire recip_valid;
  wire [31:0] add_y;
  wire [31:0] mul_y;
  wire [31:0] fma_y;
  wire [31:0] recip_y;

  reg add_go_q;
  reg mul_go_q;
  reg fma_go_q;
  reg recip_go_q;
  reg [31:0] add_a_q;
  reg [31:0] add_b_q;
  reg [31:0] mul_a_q;
  reg [31:0] mul_b_q;
  reg [31:0] fma_a_q;
  reg [31:0] fma_b_q;
  reg [31:0] fma_c_q;
  reg [31:0] recip_a_q;

  always @(posedge clk) begin
    add_a_q   <= add_s ? add_sa : cmd_opa;
    add_b_q   <= add_s ? add_sb : cmd_opb;
    mul_a_q   <= mul_s ? mul_sa : cmd_opa;
    mul_b_q   <= mul_s ? mul_sb : cmd_opb;
    fma_a_q   <= fma_s ? fma_sa : cmd_opa;
    fma_b_q   <= fma_s ? fma_sb : cmd_opb;
    fma_c_q   <= fma_s ? fma_sc : cmd_opc;
    recip_a_q <= cmd_opa;
  end

  bw_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (add_go_q),
      .a        (add_a_q),
      .b        (add_b_q),
      .out_valid(add_valid),
      .y        (add_y)
  );

  bw_fp32_mul u_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (mul_go_q),
      .a        (mul_a_q),
      .b        (mul_b_q),
      .out_valid(mul_valid),
      .y        (mul_y)
  );

  bw_fp32_fma u_fma (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (fma_go_q),
      .a        (fma_a_q),
      .b        (fma_b_q),
      .c        (fma_c_q),
      .out_valid(fma_valid),
      .y        (fma_y)
  );

  // MIXING PRODUCTS
  // The mixing products have a multiply-add of their own, so they overlap
  // the next pixel's moments.
  reg mix_go_q;
  reg [31:0] mix_a_q;
  reg [31:0] mix_b_q;
  reg [31:0] mix_c_q;
  reg [6:0] mix_tag[0:DL-1];
  wire mix_done;
  wire [31:0] mix_y;

  always @(posedge clk) begin
    mix_a_q <= mix_own;
    mix_b_q <= mix_r;
    mix_c_q <= mixing[mix_index];
    mix_tag[0] <= BW_TL_N0 + {3'd0, mix_index};
    for (i = 1; i < DL; i = i + 1) mix_tag[i] <= mix_tag[i-1];
  end

  bw_fp32_fma u_mix (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (mix_go_q),
      .a        (mix_a_q),
      .b        (mix_b_q),
      .c        (mix_c_q),
      .out_valid(mix_done),
      .y        (mix_y)
  );

  bw_fp32_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (recip_go_q),
      .a        (recip_a_q),
      .out_valid(recip_valid),
      .y        (recip_y)
  );

  // DESTINATION TAGS
  reg [12:0] add_tag  [0:AL-1];
  reg [12:0] mul_tag  [0:ML-1];
  reg [12:0] fma_tag  [0:DL-1];
  reg [12:0] recip_tag[0:RL-1];

  always @(posedge clk) begin
    add_tag[0]   <= add_s ? {6'd0, add_sd} : cmd_tag;
    mul_tag[0]   <= mul_s ? {6'd0, mul_sd} : cmd_tag;
    fma_tag[0]   <= fma_s ? {6'd0, fma_sd} : cmd_tag;
    recip_tag[0] <= cmd_tag;
    for (i = 1; i < AL; i = i + 1) add_tag[i] <= add_tag[i-1];
    for (i = 1; i < ML; i = i + 1) mul_tag[i] <= mul_tag[i-1];
    for (i = 1; i < DL; i = i + 1) fma_tag[i] <= fma_tag[i-1];
    for (i = 1; i < RL; i = i + 1) recip_tag[i] <= recip_tag[i-1];
  end

  // STAGE TIMING AND OCCUPANCY
  reg [5:0] pending;
  wire [2:0] issued = {2'd0, add_go} + {2'd0, mul_go} + {2'd0, fma_go} + {2'd0, mix_valid};
  wire [2:0] retired = {2'd0, add_valid} + {2'd0, mul_valid} + {2'd0, fma_valid} + {2'd0, mix_done};
  wire recip_go = cmd_valid && cmd_op == BW_TL_RECIP;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_slot_wr <= 2'd0;
      exp_slot_rd <= 2'd0;
      kmul_go_q <= 1'b0;
      kfma_go_q <= 1'b0;
      spatial_wr <= 3'd0;
      spatial_rd <= 3'd0;
      eadd_go_q <= 1'b0;
      exp_go_q <= 1'b0;
      wmul_go_q <= 1'b0;
      add_go_q <= 1'b0;
      mul_go_q <= 1'b0;
      fma_go_q <= 1'b0;
      recip_go_q <= 1'b0;
      mix_go_q <= 1'b0;
    end else begin
      if (exp_go) exp_slot_wr <= exp_slot_wr + 2'd1;
      if (exp_valid) exp_slot_rd <= exp_slot_rd + 2'd1;
      kmul_go_q <= kmul_go;
      kfma_go_q <= kfma_go;
      if (flush) begin
        spatial_wr <= 3'd0;
        spatial_rd <= 3'd0;
      end else begin
        if (kmul_valid && spatial_t[S_SCALE+ML-1]) spatial_wr <= spatial_wr + 3'd1;
        if (kernel_go) spatial_rd <= spatial_rd + 3'd1;
      end
      eadd_go_q  <= exp_go;
      exp_go_q   <= exp_t[E_EXP-1];
      wmul_go_q  <= wmul_go;
      add_go_q   <= add_go;
      mul_go_q   <= mul_go;
      fma_go_q   <= fma_go;
      recip_go_q <= recip_go;
      mix_go_q   <= mix_valid;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending  <= 6'd0;
      kernel_t <= {(K_SPAN + 1) {1'b0}};
      spatial_t <= {(S_SPAN + 1) {1'b0}};
      exp_t    <= {(E_SPAN + 1) {1'b0}};
      weight_t <= {(R_SPAN + 1) {1'b0}};
      moment_t <= {(M_SPAN + 1) {1'b0}};
    end else begin
      pending  <= pending + {3'd0, issued} + {5'd0, recip_go} - {3'd0, retired} - {5'd0, recip_valid};
      kernel_t <= {kernel_t[K_SPAN-1:0], kernel_go};
      spatial_t <= flush ? {(S_SPAN + 1) {1'b0}} : {spatial_t[S_SPAN-1:0], spatial_go};
      exp_t <= {exp_t[E_SPAN-1:0], exp_go};
      weight_t <= {weight_t[R_SPAN-1:0], weight_go};
      moment_t <= {moment_t[M_SPAN-1:0], moment_go};
    end
  end

  assign busy = (pending != 6'd0) || (|spatial_t) || (|kernel_t) || (|exp_t) || (|weight_t) || (|moment_t);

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
      for (i = 0; i < 64; i = i + 1) regs[i] <= 32'd0;
      for (i = 0; i < 48; i = i + 1) sh[i] <= 32'd0;
      regs[BW_TL_W[5:0]] <= FP32_ONE;
    end else begin
      if (depth_we) regs[BW_TL_DP[5:0]] <= depth_data;
      if (rec_we) begin
        for (i = 0; i < 10; i = i + 1) regs[BW_TL_P0[5:0]+i[5:0]] <= rec_data[32*i+:32];
        for (i = 0; i < 48; i = i + 1) sh[i] <= rec_sh[32*i+:32];
      end
      if (cmd_valid && cmd_op == BW_TL_INIT) begin
        accum[0] <= regs[BW_TL_OPACITY[5:0]];
        for (i = 1; i < 49; i = i + 1) accum[i] <= sh[i-1];
      end
      if (add_valid) write_result(add_tag[AL-1], add_y);
      if (mul_valid) write_result(mul_tag[ML-1], mul_y);
      if (fma_valid) write_result(fma_tag[DL-1], fma_y);
      if (mix_done) regs[mix_tag[DL-1][5:0]] <= mix_y;
      if (recip_valid) write_result(recip_tag[RL-1], recip_y);
    end
  end

  always @(posedge clk) begin
    if (coord_we) begin
      probe_x <= coord_x;
      probe_y <= coord_y;
    end
  end

endmodule
