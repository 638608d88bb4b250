// Vector unit: NORM, ACTIVATION and REDUCE on 32 FP32 lanes, run by micro-programs.
/* verilator lint_off SYMRSVDWORD */  // abort is a port name of the unit contract
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_vec (
    clk,
    rst_n,
    job_cfg,
    abort,
    idle,
    op_valid,
    op_ready,
    op_desc,
    op_tag,
    op_skip,
    op_seq,
    ret_valid,
    ret_tag,
    ret_fault,
    spm_req_valid,
    spm_req_ready,
    spm_req_write,
    spm_req_addr,
    spm_req_wdata,
    spm_req_wstrb,
    spm_rsp_valid,
    spm_rsp_data,
    commit_valid,
    commit_ready,
    commit_seq,
    commit_depth,
    commit_null
);

  `include "bw_defs.vh"
  `include "bw_job.vh"
  `include "bw_fp.vh"
  `include "bw_vec.vh"

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BW_JOB_W-1:0] job_cfg;  // only the inverse-depth grid and epsilon
  /* verilator lint_on UNUSEDSIGNAL */
  input wire abort;
  output wire idle;
  input wire op_valid;
  output wire op_ready;
  input wire [BW_DESC_W-1:0] op_desc;
  input wire [BW_TAG_W-1:0] op_tag;
  input wire op_skip;
  input wire [BW_SEQ_W-1:0] op_seq;
  output reg ret_valid;
  output reg [BW_TAG_W-1:0] ret_tag;
  output reg [BW_FAULT_W-1:0] ret_fault;
  output wire spm_req_valid;
  input wire spm_req_ready;
  output wire spm_req_write;
  output wire [BW_SPM_AW-1:0] spm_req_addr;
  output wire [BW_SPM_DW-1:0] spm_req_wdata;
  output wire [BW_SPM_SW-1:0] spm_req_wstrb;
  input wire spm_rsp_valid;
  input wire [BW_SPM_DW-1:0] spm_rsp_data;
  output wire commit_valid;
  input wire commit_ready;
  output wire [BW_SEQ_W-1:0] commit_seq;
  output wire [31:0] commit_depth;
  output wire commit_null;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DECODE = 4'd1;
  localparam [3:0] ST_EXEC = 4'd2;
  localparam [3:0] ST_READ = 4'd3;
  localparam [3:0] ST_READ_WAIT = 4'd4;
  localparam [3:0] ST_ALU = 4'd5;
  localparam [3:0] ST_TREE = 4'd6;
  localparam [3:0] ST_WRITE = 4'd7;
  localparam [3:0] ST_COMMIT = 4'd8;
  localparam [3:0] ST_NULLS = 4'd9;
  localparam [3:0] ST_RETIRE = 4'd10;
  localparam [3:0] ST_ABORT = 4'd11;

  // ISSUE QUEUE
  reg alive;
  reg q_valid;
  reg [BW_DESC_W-1:0] q_desc;
  reg [BW_TAG_W-1:0] q_tag;
  reg q_skip;
  reg [BW_SEQ_W-1:0] q_seq;
  reg [3:0] state;
  wire take = (state == ST_IDLE) && q_valid && !abort;

  assign op_ready = alive && !q_valid && !abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive   <= 1'b0;
      q_valid <= 1'b0;
      q_tag   <= {BW_TAG_W{1'b0}};
      q_skip  <= 1'b0;
      q_seq   <= {BW_SEQ_W{1'b0}};
    end else begin
      alive <= 1'b1;
      if (abort) q_valid <= 1'b0;
      else if (op_valid && op_ready) begin
        q_valid <= 1'b1;
        q_tag   <= op_tag;
        q_skip  <= op_skip;
        q_seq   <= op_seq;
      end else if (take) q_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_valid && op_ready) q_desc <= op_desc;
  end

  // DECODE
  wire [BW_DESC_W-1:0] d = q_desc;
  wire [5:0] d_opc = d[BW_I_OPC+:BW_OPC_W];
  wire d_norm = (d_opc == BW_OPC_NORM);
  wire d_act = (d_opc == BW_OPC_ACT);
  wire d_red = (d_opc == BW_OPC_REDUCE);
  wire d_seqf = d[BW_I_SEQF];
  wire [6:0] d_npix = d[BW_I_NPIX+:BW_NPIX_W];
  wire [2:0] a_func = d[BW_VEC_A_FUNC+:3];
  wire [2:0] r_func = d[BW_VEC_R_FUNC+:3];
  wire r_axis = d[BW_VEC_R_AXIS];
  wire [11:0] r_pix = d[BW_VEC_R_PIX+:12];
  wire [3:0] r_cw = d[BW_VEC_R_CW+:4];
  wire norm_bad = (d[BW_VEC_N_RSVD+:10] != 10'd0) || d_seqf;
  wire act_bad = (a_func > 3'd3) || (d[BW_VEC_A_RSVD+:5] != 5'd0) || d_seqf;
  wire red_bad = (r_func > 3'd4) || (d[BW_VEC_R_RSVD+:6] != 6'd0) ||
      (d_seqf && (r_func != 3'd3)) || ((r_func >= 3'd3) && (d_npix == 7'd0)) ||
      ((r_func == 3'd2) && r_axis && (r_pix > 12'd255)) || ((r_func != 3'd3) && r_cw[3]);
  wire d_illegal = d_norm ? norm_bad : (d_act ? act_bad : (d_red ? red_bad : 1'b1));

  reg [7:0] d_entry;
  reg [4:0] d_cw;
  reg [12:0] d_pixels;
  reg d_fmt32;

  always @(*) begin
    d_entry = BW_VEC_P_RELU;
    d_fmt32 = 1'b0;
    d_cw = 5'd1;
    d_pixels = 13'd1;
    if (d_norm) begin
      d_entry = d[BW_VEC_N_MODE] ? BW_VEC_P_BN : BW_VEC_P_LN;
      d_cw = {2'd0, d[BW_VEC_N_CW+:3]} + 5'd1;
      d_pixels = {1'b0, d[BW_VEC_N_PIX+:12]} + 13'd1;
    end else if (d_act) begin
      case (a_func)
        3'd0: d_entry = BW_VEC_P_RELU;
        3'd1: d_entry = BW_VEC_P_GELU;
        3'd2: d_entry = BW_VEC_P_SIGMOID;
        default: d_entry = BW_VEC_P_SOFTMAX;
      endcase
      d_fmt32 = d[BW_VEC_A_F32] || (a_func == 3'd3);
      d_cw = {1'b0, d[BW_VEC_A_CW+:4]} + 5'd1;
      d_pixels = {1'b0, d[BW_VEC_A_PIX+:12]} + 13'd1;
    end else begin
      case ({
        r_func, r_axis
      })
        4'b000_0: d_entry = BW_VEC_P_SUM_C;
        4'b001_0: d_entry = BW_VEC_P_MAX_C;
        4'b010_0: d_entry = BW_VEC_P_MEAN_C;
        4'b000_1: d_entry = BW_VEC_P_SUM_P;
        4'b001_1: d_entry = BW_VEC_P_MAX_P;
        4'b010_1: d_entry = BW_VEC_P_MEAN_P;
        default:  d_entry = (r_func == 3'd3) ? BW_VEC_P_EXPECT : BW_VEC_P_STATS;
      endcase
      d_fmt32 = (r_func == 3'd3);
      d_cw = {1'b0, r_cw} + 5'd1;
      d_pixels = (r_func >= 3'd3) ? {6'd0, d_npix} : {1'b0, r_pix} + 13'd1;
    end
  end

  // OPERATION STATE
  reg [BW_TAG_W-1:0] cur_tag;
  reg cur_skip;
  reg cur_illegal;
  reg cur_seqf;
  reg cur_commits;  // a skipped REDUCE that owes null commits
  reg [BW_SEQ_W-1:0] cur_seq;
  reg cur_fmt32;
  reg cur_neg;
  reg [4:0] cur_cw;
  reg [12:0] cur_pixels;
  reg [2:0] cur_dwords;
  reg [31:0] inv_c;
  reg [31:0] inv_n;
  reg [BW_SPM_AW-1:0] ra_base;
  reg [BW_SPM_AW-1:0] ra_len;
  reg [BW_SPM_AW-1:0] rb_base;
  reg [BW_SPM_AW-1:0] rb_len;
  reg [BW_SPM_AW-1:0] w_base;
  reg [BW_SPM_AW-1:0] w_len;
  reg fault;

  wire [31:0] inv_cw_value;
  wire [31:0] inv_n_value;

  bw_vec_inv_rom u_inv_cw (
      .n({4'd0, cur_cw}),
      .value(inv_cw_value)
  );

  bw_vec_inv_rom u_inv_n (
      .n(cur_pixels[8:0]),
      .value(inv_n_value)
  );

  // MICRO-PROGRAM
  reg [7:0] pc;
  wire [BW_VEC_MI_W-1:0] mi;

  bw_vec_prog u_prog (
      .pc  (pc),
      .word(mi)
  );

  wire [3:0] mi_kind = mi[33:30];
  wire [2:0] mi_op = mi[29:27];
  wire [4:0] mi_a = mi[26:22];
  wire [4:0] mi_b = mi[21:17];
  wire [2:0] mi_dst = mi[16:14];
  wire mi_neg = mi[13];
  wire [2:0] mi_am = mi[12:10];
  wire mi_h = mi[9];
  wire mi_sel = mi[8];
  wire [7:0] mi_target = mi[7:0];

  // REGISTERS
  reg [12:0] pix;
  reg [4:0] word;
  reg [1023:0] reg_x;
  reg [31:0] mask_x;
  reg [1023:0] reg_t;
  reg [1023:0] reg_u;
  reg [1023:0] reg_p;
  reg [1023:0] acc0;
  reg [31:0] acc0_mask;
  reg [1023:0] acc1;
  reg [31:0] acc1_mask;
  reg [1:0] acc_first;
  reg [31:0] s0;
  reg [31:0] s1;
  reg [31:0] s2;
  reg [31:0] s3;
  reg [511:0] out_word;
  reg [15:0] out_mask;
  reg [1023:0] tree_value;
  reg [31:0] tree_mask;
  reg [2:0] tree_level;
  reg tree_issued;
  reg [1023:0] op_a;
  reg [1023:0] op_b;
  reg [2:0] alu_wait;

  // JOB CONSTANTS AND HYPOTHESIS INDICES
  wire [31:0] invd_base = job_cfg[BW_JOB_INVD_BASE+:32];
  wire [31:0] invd_step = job_cfg[BW_JOB_INVD_STEP+:32];
  wire [31:0] epsilon = job_cfg[BW_JOB_EPSILON+:32];
  wire [1023:0] hyp_index;

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_index
      wire [31:0] k = {23'd0, word, 4'd0} + l;
      bw_int32_to_fp32 u_k (
          .a(k),
          .y(hyp_index[l*32+:32])
      );
    end
  endgenerate

  function [1023:0] broadcast(input [31:0] v);
    broadcast = {32{v}};
  endfunction

  function [1023:0] operand(input [4:0] sel);
    case (sel)
      BW_VEC_S_X: operand = reg_x;
      BW_VEC_S_T: operand = reg_t;
      BW_VEC_S_U: operand = reg_u;
      BW_VEC_S_ACC: operand = acc0;
      BW_VEC_S_P: operand = reg_p;
      BW_VEC_S_S0: operand = broadcast(s0);
      BW_VEC_S_S1: operand = broadcast(s1);
      BW_VEC_S_S2: operand = broadcast(s2);
      BW_VEC_S_S3: operand = broadcast(s3);
      BW_VEC_S_ONE: operand = broadcast(BW_VEC_ONE);
      BW_VEC_S_GELU: operand = broadcast(BW_VEC_GELU_SCALE);
      BW_VEC_S_K: operand = hyp_index;
      BW_VEC_S_STEP: operand = broadcast(invd_step);
      BW_VEC_S_BASE: operand = broadcast(invd_base);
      BW_VEC_S_EPS: operand = broadcast(epsilon);
      BW_VEC_S_INVC: operand = broadcast(inv_c);
      BW_VEC_S_INVN: operand = broadcast(inv_n);
      default: operand = {1024{1'b0}};
    endcase
  endfunction

  function [1023:0] negate(input [1023:0] v);
    integer i;
    begin
      negate = v;
      for (i = 0; i < 32; i = i + 1) negate[i*32+31] = ~v[i*32+31];
    end
  endfunction

  // Total order for max: -0 below +0, so the bit pattern maps to a signed key.
  function [31:0] fmax(input [31:0] x, input [31:0] y);
    reg x_nan;
    reg y_nan;
    reg [32:0] kx;
    reg [32:0] ky;
    begin
      x_nan = (x[30:23] == 8'hFF) && (x[22:0] != 23'd0);
      y_nan = (y[30:23] == 8'hFF) && (y[22:0] != 23'd0);
      kx = x[31] ? {1'b0, ~x} : {1'b1, x};
      ky = y[31] ? {1'b0, ~y} : {1'b1, y};
      if (x_nan || y_nan) fmax = BW_FP32_QNAN;
      else fmax = (ky > kx) ? y : x;
    end
  endfunction

  function [1023:0] relu(input [1023:0] v);
    integer i;
    reg [31:0] e;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        e = v[i*32+:32];
        if ((e[30:23] == 8'hFF) && (e[22:0] != 23'd0)) relu[i*32+:32] = BW_FP32_QNAN;
        else if (e[31]) relu[i*32+:32] = 32'd0;
        else relu[i*32+:32] = e;
      end
    end
  endfunction

  // ALU
  wire [1023:0] alu_sum;
  wire [1023:0] alu_product;
  wire [1023:0] alu_exp;
  wire [1023:0] alu_recip;
  wire [  31:0] alu_rsqrt;

  bw_vec_alu u_alu (
      .clk(clk),
      .rst_n(rst_n),
      .a(op_a),
      .b(op_b),
      .sum(alu_sum),
      .product(alu_product),
      .exponential(alu_exp),
      .reciprocal(alu_recip),
      .root(alu_rsqrt)
  );

  reg [1023:0] alu_result;
  reg [2:0] alu_latency;

  always @(*) begin
    case (mi_op)
      BW_VEC_OP_MUL: alu_result = alu_product;
      BW_VEC_OP_EXP: alu_result = alu_exp;
      BW_VEC_OP_RECIP: alu_result = alu_recip;
      BW_VEC_OP_RSQRT: alu_result = {992'd0, alu_rsqrt};
      default: alu_result = alu_sum;
    endcase
    case (mi_op)
      BW_VEC_OP_MUL: alu_latency = BW_FP32_MUL_LAT;
      BW_VEC_OP_EXP: alu_latency = BW_FP32_EXP_LAT;
      BW_VEC_OP_RECIP: alu_latency = BW_FP32_RECIP_LAT;
      BW_VEC_OP_RSQRT: alu_latency = BW_FP32_RSQRT_LAT;
      default: alu_latency = BW_FP32_ADD_LAT;
    endcase
  end

  // MERGE OF A SUM WITH LANE MASKS
  function [1023:0] merge(input [1023:0] sum, input [1023:0] a, input [1023:0] b, input [31:0] ma,
                          input [31:0] mb);
    integer i;
    begin
      for (i = 0; i < 32; i = i + 1) begin
        if (ma[i] && mb[i]) merge[i*32+:32] = sum[i*32+:32];
        else if (ma[i]) merge[i*32+:32] = a[i*32+:32];
        else merge[i*32+:32] = b[i*32+:32];
      end
    end
  endfunction

  // Tree level: lanes 2i and 2i + 1 of the working vector move to lane i of the two operands.
  reg [1023:0] tree_even;
  reg [1023:0] tree_odd;
  reg [31:0] tree_even_mask;
  reg [31:0] tree_odd_mask;
  reg [1023:0] tree_max;
  integer ti;

  always @(*) begin
    tree_even = {1024{1'b0}};
    tree_odd = {1024{1'b0}};
    tree_even_mask = 32'd0;
    tree_odd_mask = 32'd0;
    for (ti = 0; ti < 16; ti = ti + 1) begin
      tree_even[ti*32+:32] = tree_value[(2*ti)*32+:32];
      tree_odd[ti*32+:32] = tree_value[(2*ti+1)*32+:32];
      tree_even_mask[ti] = tree_mask[2*ti];
      tree_odd_mask[ti] = tree_mask[2*ti+1];
    end
    tree_max = {1024{1'b0}};
    for (ti = 0; ti < 16; ti = ti + 1)
    tree_max[ti*32+:32] = fmax(tree_even[ti*32+:32], tree_odd[ti*32+:32]);
  end

  // ADDRESSES
  reg [BW_SPM_AW-1:0] am_base;
  reg [BW_SPM_AW-1:0] am_len;
  reg [19:0] am_offset;
  wire [19:0] pixel_words = pix * cur_cw;

  always @(*) begin
    case (mi_am)
      BW_VEC_AM_GAM: begin
        am_base = rb_base;
        am_len = rb_len;
        am_offset = {14'd0, word, mi_h};
      end
      BW_VEC_AM_BET: begin
        am_base = rb_base;
        am_len = rb_len;
        am_offset = {14'd0, cur_cw, 1'b0} + {14'd0, word, mi_h};
      end
      BW_VEC_AM_DEP: begin
        am_base = rb_base;
        am_len = rb_len;
        am_offset = {15'd0, word};
      end
      BW_VEC_AM_WPS: begin
        am_base = w_base;
        am_len = w_len;
        am_offset = pixel_words + {15'd0, word};
      end
      BW_VEC_AM_W2S: begin
        am_base = w_base;
        am_len = w_len;
        am_offset = {14'd0, word, mi_h};
      end
      default: begin
        am_base = ra_base;
        am_len = ra_len;
        am_offset = pixel_words + {15'd0, word};
      end
    endcase
  end

  wire [19:0] out_offset = {11'd0, pix[12:4]};
  wire [19:0] access_offset = (mi_kind == BW_VEC_K_OUTPIX) ? out_offset :
      ((mi_kind == BW_VEC_K_WRSTATS) ? 20'd0 : am_offset);
  wire [BW_SPM_AW-1:0] access_base = ((mi_kind == BW_VEC_K_OUTPIX) ||
      (mi_kind == BW_VEC_K_WRSTATS)) ? w_base : am_base;
  wire [BW_SPM_AW-1:0] access_len = ((mi_kind == BW_VEC_K_OUTPIX) ||
      (mi_kind == BW_VEC_K_WRSTATS)) ? w_len : am_len;
  wire [19:0] access_top = {7'd0, access_base} + access_offset;
  wire access_ok = (access_offset < {7'd0, access_len}) && (access_top < BW_SPM_WORDS);

  // READ DATA
  wire read_wide = cur_fmt32 || (mi_am != BW_VEC_AM_PS);
  wire [1023:0] widened;

  generate
    for (l = 0; l < 32; l = l + 1) begin : g_widen
      wire [31:0] w;
      bw_fp16_to_fp32 u_widen (
          .a(spm_rsp_data[l*16+:16]),
          .y(w)
      );
      assign widened[l*32+:32] = w;
    end
  endgenerate

  wire [1023:0] read_value_raw = read_wide ? {512'd0, spm_rsp_data} : widened;
  wire [1023:0] read_value = (cur_neg && (mi_am == BW_VEC_AM_PS)) ? negate(
      read_value_raw
  ) : read_value_raw;
  wire [12:0] depth_left = cur_pixels - {4'd0, word, 4'd0};
  wire [31:0] depth_mask = (depth_left >= 13'd16) ? 32'h0000_FFFF :
      ((32'd1 << depth_left[3:0]) - 32'd1);
  wire [31:0] read_mask = (mi_am == BW_VEC_AM_DEP) ? depth_mask :
      (read_wide ? 32'h0000_FFFF : 32'hFFFF_FFFF);

  // WRITE DATA
  wire [511:0] narrowed;

  generate
    for (l = 0; l < 32; l = l + 1) begin : g_narrow
      wire [15:0] h;
      bw_fp32_to_fp16 u_narrow (
          .a(reg_t[l*32+:32]),
          .y(h)
      );
      assign narrowed[l*16+:16] = h;
    end
  endgenerate

  reg [511:0] wr_data;
  reg [63:0] wr_strb;
  reg req_valid;
  reg req_write;
  reg [BW_SPM_AW-1:0] req_addr;
  reg read_pending;
  integer bi;

  always @(*) begin
    wr_strb = {64{1'b1}};
    if (mi_kind == BW_VEC_K_OUTPIX) begin
      wr_data = out_word;
      wr_data[pix[3:0]*32+:32] = s0;
      for (bi = 0; bi < 16; bi = bi + 1)
      wr_strb[bi*4+:4] = {4{out_mask[bi] || (pix[3:0] == bi[3:0])}};
    end else if (mi_kind == BW_VEC_K_WRSTATS) begin
      wr_data = {416'd0, s3, s1, s0};
    end else if (mi_am == BW_VEC_AM_W2S) begin
      wr_data = mi_h ? reg_t[1023:512] : reg_t[511:0];
    end else begin
      wr_data = cur_fmt32 ? reg_t[511:0] : narrowed;
    end
  end

  reg [511:0] wr_data_q;
  reg [ 63:0] wr_strb_q;

  assign spm_req_valid = req_valid;
  assign spm_req_write = req_write;
  assign spm_req_addr  = req_addr;
  assign spm_req_wdata = wr_data_q;
  assign spm_req_wstrb = req_write ? wr_strb_q : {64{1'b0}};

  // COMMITS
  reg commit_pending;
  reg commit_null_q;
  reg [BW_SEQ_W-1:0] commit_seq_q;
  reg [31:0] commit_depth_q;

  assign commit_valid = commit_pending;
  assign commit_seq   = commit_seq_q;
  assign commit_depth = commit_depth_q;
  assign commit_null  = commit_null_q;

  // ENGINE
  wire last_word = ({1'b0, word} + 6'd1) >= (mi_sel ? {3'd0, cur_dwords} : {1'b0, cur_cw});
  wire last_pixel = (pix + 13'd1) >= cur_pixels;
  wire out_flush = (pix[3:0] == 4'd15) || last_pixel;
  wire s0_none = (s0 == BW_VEC_NEG_INF);
  wire s2_zero = (s2[30:0] == 31'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pc <= 8'd0;
      pix <= 13'd0;
      word <= 5'd0;
      acc_first <= 2'b00;
      out_mask <= 16'd0;
      tree_level <= 3'd0;
      tree_issued <= 1'b0;
      alu_wait <= 3'd0;
      req_valid <= 1'b0;
      req_write <= 1'b0;
      req_addr <= {BW_SPM_AW{1'b0}};
      read_pending <= 1'b0;
      commit_pending <= 1'b0;
      commit_null_q <= 1'b0;
      commit_seq_q <= {BW_SEQ_W{1'b0}};
      ret_valid <= 1'b0;
      ret_tag <= {BW_TAG_W{1'b0}};
      ret_fault <= {BW_FAULT_W{1'b0}};
      cur_tag <= {BW_TAG_W{1'b0}};
      cur_skip <= 1'b0;
      cur_illegal <= 1'b0;
      cur_seqf <= 1'b0;
      cur_commits <= 1'b0;
      cur_seq <= {BW_SEQ_W{1'b0}};
      cur_fmt32 <= 1'b0;
      cur_neg <= 1'b0;
      cur_cw <= 5'd1;
      cur_pixels <= 13'd1;
      cur_dwords <= 3'd1;
      fault <= 1'b0;
    end else begin
      ret_valid <= 1'b0;
      if (spm_rsp_valid) read_pending <= 1'b0;
      if (req_valid && spm_req_ready) begin
        req_valid <= 1'b0;
        if (!req_write) read_pending <= 1'b1;
      end
      if (commit_pending && commit_ready) commit_pending <= 1'b0;

      // A request or commit already raised completes first, so neither the lane nor the depth
      // cache sees a withdrawn valid. The depth cache accepts commits during abort.
      if (abort && !(req_valid && !spm_req_ready)) begin
        state <= ST_ABORT;
      end else begin
        case (state)
          ST_IDLE: begin
            if (take) begin
              state <= ST_DECODE;
              cur_tag <= q_tag;
              cur_skip <= q_skip;
              cur_illegal <= d_illegal;
              cur_seqf <= d_seqf && d_red;
              cur_commits <= q_skip && d_seqf && d_red && !d_illegal;
              cur_seq <= q_seq;
              cur_fmt32 <= d_fmt32;
              cur_neg <= d_act && (a_func == 3'd3) && d[BW_VEC_A_NEG];
              cur_cw <= d_cw;
              cur_pixels <= d_pixels;
              cur_dwords <= d_npix[6:4] + {2'd0, (d_npix[3:0] != 4'd0)};
              pc <= d_entry;
              pix <= 13'd0;
              word <= 5'd0;
              out_mask <= 16'd0;
              fault <= 1'b0;
              ra_base <= d[BW_I_RA_BASE+:BW_SPM_AW];
              ra_len <= d[BW_I_RA_LEN+:BW_SPM_AW];
              rb_base <= d[BW_I_RB_BASE+:BW_SPM_AW];
              rb_len <= d[BW_I_RB_LEN+:BW_SPM_AW];
              w_base <= d[BW_I_W_BASE+:BW_SPM_AW];
              w_len <= d[BW_I_W_LEN+:BW_SPM_AW];
            end
          end

          ST_DECODE: begin
            inv_c <= {inv_cw_value[31], inv_cw_value[30:23] - 8'd5, inv_cw_value[22:0]};
            inv_n <= inv_n_value;
            if (cur_commits) state <= ST_NULLS;
            else if (cur_skip || cur_illegal) state <= ST_RETIRE;
            else state <= ST_EXEC;
          end

          ST_NULLS: begin
            if (!commit_pending || commit_ready) begin
              commit_pending <= 1'b1;
              commit_null_q <= 1'b1;
              commit_seq_q <= cur_seq + {4'd0, pix};
              pix <= pix + 13'd1;
              if (last_pixel) state <= ST_RETIRE;
            end
          end

          ST_EXEC: begin
            case (mi_kind)
              BW_VEC_K_RD: begin
                if (access_ok) begin
                  req_valid <= 1'b1;
                  req_write <= 1'b0;
                  req_addr <= access_top[BW_SPM_AW-1:0];
                  state <= ST_READ;
                end else begin
                  fault <= 1'b1;
                  if (mi_sel) reg_p[mi_h*512+:512] <= 512'd0;
                  else begin
                    reg_x  <= {1024{1'b0}};
                    mask_x <= read_mask;
                  end
                  pc <= pc + 8'd1;
                end
              end
              BW_VEC_K_ALU: begin
                if (mi_op == BW_VEC_OP_RELU) begin
                  reg_t <= relu(operand(mi_a));
                  pc <= pc + 8'd1;
                end else if (mi_op == BW_VEC_OP_MOV) begin
                  reg_t <= operand(mi_a);
                  pc <= pc + 8'd1;
                end else begin
                  op_a <= mi_neg ? negate(operand(mi_a)) : operand(mi_a);
                  op_b <= (mi_op == BW_VEC_OP_SUB) ? negate(operand(mi_b)) : operand(mi_b);
                  alu_wait <= alu_latency;
                  state <= ST_ALU;
                end
              end
              BW_VEC_K_ACC: begin
                if (acc_first[mi_sel]) begin
                  if (mi_sel) begin
                    acc1 <= operand(mi_a);
                    acc1_mask <= mask_x;
                  end else begin
                    acc0 <= operand(mi_a);
                    acc0_mask <= mask_x;
                  end
                  acc_first[mi_sel] <= 1'b0;
                  pc <= pc + 8'd1;
                end else begin
                  op_a <= mi_sel ? acc1 : acc0;
                  op_b <= operand(mi_a);
                  alu_wait <= BW_FP32_ADD_LAT;
                  state <= ST_ALU;
                end
              end
              BW_VEC_K_MAXACC: begin
                for (bi = 0; bi < 32; bi = bi + 1) begin
                  if (mask_x[bi]) begin
                    if (acc_first[0] || !acc0_mask[bi]) acc0[bi*32+:32] <= reg_x[bi*32+:32];
                    else acc0[bi*32+:32] <= fmax(acc0[bi*32+:32], reg_x[bi*32+:32]);
                  end
                end
                acc0_mask <= acc_first[0] ? mask_x : (acc0_mask | mask_x);
                acc_first[0] <= 1'b0;
                pc <= pc + 8'd1;
              end
              BW_VEC_K_TREE, BW_VEC_K_TREEMAX: begin
                tree_value <= mi_sel ? acc1 : acc0;
                tree_mask <= mi_sel ? acc1_mask : acc0_mask;
                tree_level <= 3'd0;
                tree_issued <= 1'b0;
                state <= ST_TREE;
              end
              BW_VEC_K_WR, BW_VEC_K_WRSTATS: begin
                if (access_ok) begin
                  req_valid <= 1'b1;
                  req_write <= 1'b1;
                  req_addr <= access_top[BW_SPM_AW-1:0];
                  wr_data_q <= wr_data;
                  wr_strb_q <= wr_strb;
                  state <= ST_WRITE;
                end else begin
                  fault <= 1'b1;
                  pc <= pc + 8'd1;
                end
              end
              BW_VEC_K_OUTPIX: begin
                out_word[pix[3:0]*32+:32] <= s0;
                out_mask[pix[3:0]] <= 1'b1;
                if (!out_flush) pc <= pc + 8'd1;
                else if (access_ok) begin
                  req_valid <= 1'b1;
                  req_write <= 1'b1;
                  req_addr <= access_top[BW_SPM_AW-1:0];
                  wr_data_q <= wr_data;
                  wr_strb_q <= wr_strb;
                  out_mask <= 16'd0;
                  state <= ST_WRITE;
                end else begin
                  fault <= 1'b1;
                  out_mask <= 16'd0;
                  pc <= pc + 8'd1;
                end
              end
              BW_VEC_K_COMMIT: begin
                if (cur_seqf) begin
                  commit_pending <= 1'b1;
                  commit_null_q <= 1'b0;
                  commit_seq_q <= cur_seq + {4'd0, pix};
                  commit_depth_q <= s0;
                  state <= ST_COMMIT;
                end
                pc <= pc + 8'd1;
              end
              BW_VEC_K_LOOPS: begin
                if (last_word) begin
                  word <= 5'd0;
                  pc   <= pc + 8'd1;
                end else begin
                  word <= word + 5'd1;
                  pc   <= mi_target;
                end
              end
              BW_VEC_K_LOOPP: begin
                if (last_pixel) begin
                  pix <= 13'd0;
                  pc  <= pc + 8'd1;
                end else begin
                  pix <= pix + 13'd1;
                  pc  <= mi_target;
                end
              end
              BW_VEC_K_INIT: begin
                acc_first[mi_sel] <= 1'b1;
                pc <= pc + 8'd1;
              end
              BW_VEC_K_ZNONE: begin
                if (s0_none) reg_t <= {1024{1'b0}};
                pc <= pc + 8'd1;
              end
              BW_VEC_K_ZZERO: begin
                if (s2_zero) s3 <= 32'd0;
                pc <= pc + 8'd1;
              end
              default: state <= ST_RETIRE;
            endcase
          end

          ST_READ: begin
            if (req_valid && spm_req_ready) state <= ST_READ_WAIT;
          end

          ST_READ_WAIT: begin
            if (spm_rsp_valid) begin
              if (mi_sel) reg_p[mi_h*512+:512] <= spm_rsp_data;
              else begin
                reg_x  <= read_value;
                mask_x <= read_mask;
              end
              pc <= pc + 8'd1;
              state <= ST_EXEC;
            end
          end

          ST_ALU: begin
            if (alu_wait != 3'd0) alu_wait <= alu_wait - 3'd1;
            else begin
              if (mi_kind == BW_VEC_K_ACC) begin
                if (mi_sel) begin
                  acc1 <= merge(alu_sum, op_a, op_b, acc1_mask, mask_x);
                  acc1_mask <= acc1_mask | mask_x;
                end else begin
                  acc0 <= merge(alu_sum, op_a, op_b, acc0_mask, mask_x);
                  acc0_mask <= acc0_mask | mask_x;
                end
              end else begin
                case (mi_dst)
                  BW_VEC_D_T: reg_t <= alu_result;
                  BW_VEC_D_U: reg_u <= alu_result;
                  BW_VEC_D_S0: s0 <= alu_result[31:0];
                  BW_VEC_D_S1: s1 <= alu_result[31:0];
                  BW_VEC_D_S2: s2 <= alu_result[31:0];
                  default: s3 <= alu_result[31:0];
                endcase
              end
              pc <= pc + 8'd1;
              state <= ST_EXEC;
            end
          end

          ST_TREE: begin
            if (tree_level == 3'd5) begin
              case (mi_dst)
                BW_VEC_D_S0: s0 <= tree_mask[0] ? tree_value[31:0] : 32'd0;
                BW_VEC_D_S1: s1 <= tree_mask[0] ? tree_value[31:0] : 32'd0;
                default: s2 <= tree_mask[0] ? tree_value[31:0] : 32'd0;
              endcase
              pc <= pc + 8'd1;
              state <= ST_EXEC;
            end else if (mi_kind == BW_VEC_K_TREEMAX) begin
              tree_value <= merge(tree_max, tree_even, tree_odd, tree_even_mask, tree_odd_mask);
              tree_mask  <= tree_even_mask | tree_odd_mask;
              tree_level <= tree_level + 3'd1;
            end else if (!tree_issued) begin
              op_a <= tree_even;
              op_b <= tree_odd;
              alu_wait <= BW_FP32_ADD_LAT;
              tree_issued <= 1'b1;
            end else if (alu_wait != 3'd0) begin
              alu_wait <= alu_wait - 3'd1;
            end else begin
              tree_value  <= merge(alu_sum, tree_even, tree_odd, tree_even_mask, tree_odd_mask);
              tree_mask   <= tree_even_mask | tree_odd_mask;
              tree_level  <= tree_level + 3'd1;
              tree_issued <= 1'b0;
            end
          end

          ST_WRITE: begin
            if (req_valid && spm_req_ready) begin
              pc <= pc + 8'd1;
              state <= ST_EXEC;
            end
          end

          ST_COMMIT: begin
            if (commit_ready) state <= ST_EXEC;
          end

          ST_RETIRE: begin
            if (!commit_pending || commit_ready) begin
              state <= ST_IDLE;
              ret_valid <= 1'b1;
              ret_tag <= cur_tag;
              ret_fault <= {BW_FAULT_W{1'b0}};
              ret_fault[BW_FAULT_ILLEGAL] <= cur_illegal;
              ret_fault[BW_FAULT_RANGE] <= fault && !cur_illegal && !cur_skip;
            end
          end

          default: begin
            if (!read_pending && !req_valid && (!commit_pending || commit_ready)) state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign idle = alive && ((state == ST_IDLE) || (state == ST_ABORT)) && !q_valid &&
      !read_pending && !req_valid && !commit_pending;

endmodule
