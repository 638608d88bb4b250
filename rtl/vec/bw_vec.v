// Vector unit: NORM, ACTIVATION and REDUCE streamed one beat a cycle through 32 FP32 lanes.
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
  /* verilator lint_off UNUSEDSIGNAL */
  input wire spm_rsp_valid;  // responses follow acceptance by a fixed latency
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BW_SPM_DW-1:0] spm_rsp_data;
  output wire commit_valid;
  input wire commit_ready;
  output wire [BW_SEQ_W-1:0] commit_seq;
  output wire [31:0] commit_depth;
  output wire commit_null;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DECODE = 3'd1;
  localparam [2:0] ST_NULLS = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_FINISH = 3'd4;
  localparam [2:0] ST_RETIRE = 3'd5;
  localparam [2:0] ST_ABORT = 3'd6;

  localparam WQ_W = BW_SPM_AW + BW_SPM_DW + BW_SPM_SW;
  localparam CQ_W = 1 + BW_SEQ_W + 32;

  // ISSUE QUEUE
  reg alive;
  reg q_valid;
  reg [BW_DESC_W-1:0] q_desc;
  reg [BW_TAG_W-1:0] q_tag;
  reg q_skip;
  reg [BW_SEQ_W-1:0] q_seq;
  reg [2:0] state;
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

  reg [3:0] d_func;
  reg [4:0] d_cw;
  reg [12:0] d_pixels;
  reg d_fmt32;

  always @(*) begin
    d_func = BW_VEC_F_RELU;
    d_fmt32 = 1'b0;
    d_cw = 5'd1;
    d_pixels = 13'd1;
    if (d_norm) begin
      d_func = d[BW_VEC_N_MODE] ? BW_VEC_F_BN : BW_VEC_F_LN;
      d_cw = {2'd0, d[BW_VEC_N_CW+:3]} + 5'd1;
      d_pixels = {1'b0, d[BW_VEC_N_PIX+:12]} + 13'd1;
    end else if (d_act) begin
      case (a_func)
        3'd0: d_func = BW_VEC_F_RELU;
        3'd1: d_func = BW_VEC_F_GELU;
        3'd2: d_func = BW_VEC_F_SIGMOID;
        default: d_func = BW_VEC_F_SOFTMAX;
      endcase
      d_fmt32 = d[BW_VEC_A_F32] || (a_func == 3'd3);
      d_cw = {1'b0, d[BW_VEC_A_CW+:4]} + 5'd1;
      d_pixels = {1'b0, d[BW_VEC_A_PIX+:12]} + 13'd1;
    end else begin
      case ({
        r_func, r_axis
      })
        4'b000_0: d_func = BW_VEC_F_SUM_C;
        4'b001_0: d_func = BW_VEC_F_MAX_C;
        4'b010_0: d_func = BW_VEC_F_MEAN_C;
        4'b000_1: d_func = BW_VEC_F_SUM_P;
        4'b001_1: d_func = BW_VEC_F_MAX_P;
        4'b010_1: d_func = BW_VEC_F_MEAN_P;
        default:  d_func = (r_func == 3'd3) ? BW_VEC_F_EXPECT : BW_VEC_F_STATS;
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
  reg [3:0] cur_func;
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

  reg [31:0] invd_base;
  reg [31:0] invd_step;
  reg [31:0] epsilon;

  // REQUEST REGISTER
  reg rq_valid;
  reg rq_write;
  reg rq_port;
  reg [BW_SPM_AW-1:0] rq_addr;
  reg [BW_SPM_DW-1:0] rq_wdata;
  reg [BW_SPM_SW-1:0] rq_wstrb;
  reg [BW_VEC_TAG_W-1:0] rq_tag;
  wire rq_done = rq_valid && (!(rq_write || rq_port) || spm_req_ready);
  wire rq_free = !rq_valid || rq_done;

  assign spm_req_valid = rq_valid && (rq_write || rq_port);
  assign spm_req_write = rq_write;
  assign spm_req_addr  = rq_addr;
  assign spm_req_wdata = rq_wdata;
  assign spm_req_wstrb = rq_write ? rq_wstrb : {BW_SPM_SW{1'b0}};

  // WRITE AND COMMIT QUEUES
  wire wq_out_valid;
  wire [WQ_W-1:0] wq_out_data;
  wire [5:0] wq_count;
  reg wq_push;
  reg [WQ_W-1:0] wq_push_data;
  reg [5:0] wq_reserved;
  wire cq_out_valid;
  wire [CQ_W-1:0] cq_out_data;
  wire [2:0] cq_count;
  reg cq_push;
  reg [CQ_W-1:0] cq_push_data;
  reg [2:0] cq_reserved;

  wire aborting = abort || (state == ST_ABORT);
  wire wq_pop = wq_out_valid && (aborting || rq_free);

  bw_fifo #(
      .W(WQ_W),
      .DEPTH(BW_VEC_WQ_DEPTH)
  ) u_write_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(wq_push),
      .in_ready(),
      .in_data(wq_push_data),
      .out_valid(wq_out_valid),
      .out_ready(wq_pop),
      .out_data(wq_out_data),
      .count(wq_count)
  );

  bw_fifo #(
      .W(CQ_W),
      .DEPTH(BW_VEC_CQ_DEPTH)
  ) u_commit_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cq_push),
      .in_ready(),
      .in_data(cq_push_data),
      .out_valid(cq_out_valid),
      .out_ready(commit_ready),
      .out_data(cq_out_data),
      .count(cq_count)
  );

  assign commit_valid = cq_out_valid;
  assign {commit_null, commit_seq, commit_depth} = cq_out_data;

  // CONTEXTS
  reg [2:0] acc_wait[0:3];
  reg last_context;
  reg post_turn;  // context whose pixels are written next
  reg params_ok;
  reg [6:0] inflight[0:1];
  reg [12:0] null_count;
  wire busy;
  wire [1:0] seq_ready;
  wire [2*BW_VEC_TAG_W-1:0] seq_tag;
  wire [1:0] seq_port;
  wire [2*BW_SPM_AW-1:0] seq_addr;
  wire [3:0] seq_wneed;
  wire [1:0] seq_writes;
  wire [1:0] seq_commits;
  wire [1:0] seq_fault;
  wire [1:0] seq_accumulates;
  wire [3:0] seq_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] seq_stats;  // context 0 alone runs the statistics
  wire [1:0] seq_params_done;
  wire [1:0] seq_w_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] seq_outpix;
  wire [1:0] seq_outpix_end;
  wire [1:0] seq_done;
  wire [1:0] seq_issue;
  wire [1:0] candidate;
  wire seq_start = (state == ST_DECODE);
  wire group_func = (cur_func == BW_VEC_F_LN) || (cur_func == BW_VEC_F_SOFTMAX) ||
      (cur_func == BW_VEC_F_SUM_C) || (cur_func == BW_VEC_F_MAX_C) ||
      (cur_func == BW_VEC_F_MEAN_C) || (cur_func == BW_VEC_F_EXPECT);
  wire [1:0] seq_enable = {group_func && (cur_pixels > BW_VEC_GROUP), 1'b1};
  wire stats_write;
  wire rq_accumulates = (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_ACC) ||
      (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_MAX);
  wire [1:0] rq_slot = rq_tag[BW_VEC_T_J+:2];
  wire wq_room = ({1'b0, wq_count} + {1'b0, wq_reserved} + 7'd2) <= BW_VEC_WQ_DEPTH;
  wire cq_room = ({1'b0, cq_count} + {1'b0, cq_reserved} + 4'd1) <= BW_VEC_CQ_DEPTH;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_context
      wire [1:0] slot = seq_slot[c*2+:2];
      wire outpix_turn = (post_turn == c) || seq_done[1-c];
      wire hold = (seq_outpix[c] && !outpix_turn) || ((c == 1) && !params_ok);

      bw_vec_seq #(
          .CONTEXT(c)
      ) u_seq (
          .clk(clk),
          .rst_n(rst_n),
          .start(seq_start),
          .enable(seq_enable[c]),
          .func(cur_func),
          .fmt32(cur_fmt32),
          .seqf(cur_seqf),
          .cw(cur_cw),
          .pixels(cur_pixels),
          .dwords(cur_dwords),
          .ra_base(ra_base),
          .ra_len(ra_len),
          .rb_base(rb_base),
          .rb_len(rb_len),
          .w_base(w_base),
          .w_len(w_len),
          .hold(hold),
          .busy(inflight[c] != 7'd0),
          .issue(seq_issue[c]),
          .stats_ack(stats_write),
          .ready(seq_ready[c]),
          .beat_tag(seq_tag[c*BW_VEC_TAG_W+:BW_VEC_TAG_W]),
          .beat_port(seq_port[c]),
          .beat_addr(seq_addr[c*BW_SPM_AW+:BW_SPM_AW]),
          .beat_wneed(seq_wneed[c*2+:2]),
          .beat_writes(seq_writes[c]),
          .beat_commits(seq_commits[c]),
          .beat_fault(seq_fault[c]),
          .beat_accumulates(seq_accumulates[c]),
          .beat_slot(seq_slot[c*2+:2]),
          .stats_step(seq_stats[c]),
          .outpix_step(seq_outpix[c]),
          .outpix_end(seq_outpix_end[c]),
          .params_done(seq_params_done[c]),
          .done(seq_done[c]),
          .w_ok(seq_w_ok[c])
      );

      // A beat enters an accumulator no sooner than the previous one's sum has been written back.
      wire acc_clear = !seq_accumulates[c] ||
          (!(rq_valid && rq_accumulates && (rq_slot == slot)) && (acc_wait[slot] <= 3'd1));
      assign candidate[c] = (state == ST_RUN) && seq_ready[c] && acc_clear &&
          (!seq_writes[c] || wq_room) && (!seq_commits[c] || cq_room);
    end
  endgenerate

  wire pick = (candidate == 2'b11) ? !last_context : candidate[1];
  wire load_write = rq_free && wq_out_valid && !aborting;
  wire load_beat = rq_free && !wq_out_valid && (candidate != 2'b00) && !aborting;
  wire [BW_VEC_TAG_W-1:0] beat_tag = seq_tag[pick*BW_VEC_TAG_W+:BW_VEC_TAG_W];
  wire beat_fault = seq_fault[pick];
  wire [1:0] beat_wneed = seq_wneed[pick*2+:2];
  wire beat_commits = seq_commits[pick];

  assign seq_issue = {load_beat && pick, load_beat && !pick};
  assign stats_write = (state == ST_RUN) && seq_stats[0] &&
      (wq_count + wq_reserved < BW_VEC_WQ_DEPTH);

  // READ DELAY LINE
  localparam RD = BW_SPM_RD_LAT;
  reg [RD-1:0] rd_valid;
  reg [RD-1:0] rd_port;  // outstanding scratchpad reads, kept through abort
  reg [BW_VEC_TAG_W-1:0] rd_tag[0:RD-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= {RD{1'b0}};
      rd_port  <= {RD{1'b0}};
    end else begin
      rd_valid <= {rd_valid[RD-2:0], rq_done && !rq_write && !aborting};
      rd_port  <= {rd_port[RD-2:0], rq_done && rq_port};
    end
  end

  always @(posedge clk) begin
    rd_tag[0] <= rq_tag;
    for (i = 1; i < RD; i = i + 1) rd_tag[i] <= rd_tag[i-1];
  end

  // CHAIN INPUT
  reg [1023:0] acc_value[0:BW_VEC_SLOTS-1];
  reg [31:0] acc_mask[0:BW_VEC_SLOTS-1];
  reg [31:0] sa[0:BW_VEC_SLOTS-1];
  reg [31:0] sb[0:BW_VEC_SLOTS-1];
  reg [1023:0] vreg;
  wire [BW_VEC_TAG_W-1:0] in_tag = rd_tag[RD-1];
  wire [2:0] in_src = in_tag[BW_VEC_C_SRC+:3];
  wire [1:0] in_j = in_tag[BW_VEC_T_J+:2];
  wire [1023:0] widened;
  reg [1023:0] in_x;

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_widen
      bw_fp16_to_fp32 u_widen (
          .a(spm_rsp_data[l*16+:16]),
          .y(widened[l*32+:32])
      );
    end
  endgenerate

  always @(*) begin
    case (in_src)
      BW_VEC_SRC_RA: in_x = cur_fmt32 ? {512'd0, spm_rsp_data} : widened;
      BW_VEC_SRC_RB: in_x = {512'd0, spm_rsp_data};
      BW_VEC_SRC_ACC: in_x = acc_value[in_j];
      BW_VEC_SRC_SA: in_x = {32{sa[in_j]}};
      default: in_x = {32{sb[in_j]}};
    endcase
    if (in_tag[BW_VEC_T_ZERO]) in_x = {1024{1'b0}};
    else if (cur_neg && (in_src == BW_VEC_SRC_RA)) begin
      for (i = 0; i < 32; i = i + 1) in_x[i*32+31] = ~in_x[i*32+31];
    end
  end

  // CHAIN
  wire chain_valid;
  wire [BW_VEC_TAG_W-1:0] chain_tag;
  wire [1023:0] chain_y;
  wire chain_busy;
  wire param_we;

  bw_vec_chain #(
      .TW(BW_VEC_TAG_W)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .in_valid(rd_valid[RD-1]),
      .in_tag(in_tag),
      .in_x(in_x),
      .sa_all({sa[3], sa[2], sa[1], sa[0]}),
      .sb_all({sb[3], sb[2], sb[1], sb[0]}),
      .vreg(vreg),
      .inv_c(inv_c),
      .inv_n(inv_n),
      .invd_base(invd_base),
      .invd_step(invd_step),
      .epsilon(epsilon),
      .param_we(param_we),
      .param_addr(chain_tag[BW_VEC_T_S+:3]),
      .param_quarter(chain_tag[BW_VEC_T_H+:2]),
      .param_data(chain_y[511:0]),
      .out_valid(chain_valid),
      .out_tag(chain_tag),
      .out_y(chain_y),
      .busy(chain_busy)
  );

  wire [3:0] o_dst = chain_tag[BW_VEC_C_DST+:4];
  wire [1:0] o_j = chain_tag[BW_VEC_T_J+:2];
  wire [12:0] o_p = chain_tag[BW_VEC_T_P+:13];
  wire [1:0] o_wok = chain_tag[BW_VEC_T_WOK+:2];
  wire [BW_SPM_AW-1:0] o_waddr = chain_tag[BW_VEC_T_WADDR+:BW_SPM_AW];
  assign param_we = chain_valid && (o_dst == BW_VEC_DST_PARAM);

  // ACCUMULATORS
  wire [1023:0] acc_sum;
  reg [1023:0] acc_max;
  wire [1023:0] acc_max_wb;
  wire [1023:0] acc_in_wb;
  reg [BW_VEC_ADD_LAT-1:0] acc_valid;
  wire [5:0] acc_ctl_wb;  // {tree to sb, max, last, first, j}
  wire [31:0] acc_bmask_wb;
  wire o_accumulates = chain_valid && ((o_dst == BW_VEC_DST_ACC) || (o_dst == BW_VEC_DST_MAX));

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

  bw_vec_lanes_add u_acc (
      .clk(clk),
      .a  (acc_value[o_j]),
      .b  (chain_y),
      .y  (acc_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_valid <= {BW_VEC_ADD_LAT{1'b0}};
    else if (aborting) acc_valid <= {BW_VEC_ADD_LAT{1'b0}};
    else acc_valid <= {acc_valid[BW_VEC_ADD_LAT-2:0], o_accumulates};
  end

  always @(*) begin
    for (i = 0; i < 32; i = i + 1)
    acc_max[i*32+:32] = fmax(acc_value[o_j][i*32+:32], chain_y[i*32+:32]);
  end

  bw_vec_delay #(
      .W(2048 + 6 + 32),
      .N(BW_VEC_ADD_LAT)
  ) u_acc_operands (
      .clk(clk),
      .d({
        acc_max,
        chain_y,
        chain_tag[BW_VEC_C_TSB],
        o_dst == BW_VEC_DST_MAX,
        chain_tag[BW_VEC_T_LAST],
        chain_tag[BW_VEC_T_FIRST],
        o_j,
        chain_tag[BW_VEC_T_MASK+:32]
      }),
      .q({acc_max_wb, acc_in_wb, acc_ctl_wb, acc_bmask_wb})
  );

  wire acc_wb_valid = acc_valid[BW_VEC_ADD_LAT-1];
  wire [1:0] wb_j = acc_ctl_wb[1:0];
  wire wb_first = acc_ctl_wb[2];
  wire wb_last = acc_ctl_wb[3];
  wire wb_max = acc_ctl_wb[4];
  wire wb_tsb = acc_ctl_wb[5];
  reg [1023:0] wb_value;
  reg [31:0] wb_mask;

  always @(*) begin
    wb_mask = wb_first ? acc_bmask_wb : (acc_mask[wb_j] | acc_bmask_wb);
    for (i = 0; i < 32; i = i + 1) begin
      if (!acc_bmask_wb[i]) wb_value[i*32+:32] = acc_value[wb_j][i*32+:32];
      else if (wb_first || !acc_mask[wb_j][i]) wb_value[i*32+:32] = acc_in_wb[i*32+:32];
      else wb_value[i*32+:32] = wb_max ? acc_max_wb[i*32+:32] : acc_sum[i*32+:32];
    end
  end

  always @(posedge clk) begin
    if (acc_wb_valid) begin
      acc_value[wb_j] <= wb_value;
      acc_mask[wb_j]  <= wb_mask;
    end
  end

  // TREE
  wire tree_valid;
  wire [2:0] tree_tag;
  wire [31:0] tree_value;
  wire tree_busy;

  bw_vec_tree #(
      .TW(3)
  ) u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .in_valid(acc_wb_valid && wb_last),
      .in_max(wb_max),
      .in_tag({wb_tsb, wb_j}),
      .in_value(wb_value),
      .in_mask(wb_mask),
      .out_valid(tree_valid),
      .out_tag(tree_tag),
      .out_value(tree_value),
      .busy(tree_busy)
  );

  // SCALARS, VECTOR REGISTER AND STATISTICS
  reg [31:0] stat0;
  reg [31:0] stat1;
  reg [31:0] stat2;

  always @(posedge clk) begin
    if (tree_valid) begin
      if (tree_tag[2]) sb[tree_tag[1:0]] <= tree_value;
      else sa[tree_tag[1:0]] <= tree_value;
    end
    if (chain_valid) begin
      case (o_dst)
        BW_VEC_DST_SA: sa[o_j] <= chain_y[31:0];
        BW_VEC_DST_SB: sb[o_j] <= chain_y[31:0];
        BW_VEC_DST_VREG: vreg <= chain_y;
        BW_VEC_DST_ST0: stat0 <= chain_y[31:0];
        BW_VEC_DST_ST1: begin
          stat1 <= chain_y[31:0];
          sa[0] <= chain_y[31:0];
        end
        BW_VEC_DST_ST2: stat2 <= chain_y[31:0];
        default: ;
      endcase
    end
  end

  // RESULT WRITES AND COMMITS
  reg [511:0] out_word;
  reg [15:0] out_mask;
  reg half_pending;
  reg [WQ_W-1:0] half_data;
  wire [511:0] narrowed;

  generate
    for (l = 0; l < 32; l = l + 1) begin : g_narrow
      bw_fp32_to_fp16 u_narrow (
          .a(chain_y[l*32+:32]),
          .y(narrowed[l*16+:16])
      );
    end
  endgenerate

  reg [511:0] pix_word;
  reg [ 63:0] pix_strb;

  always @(*) begin
    pix_word = out_word;
    pix_word[o_p[3:0]*32+:32] = chain_y[31:0];
    for (i = 0; i < 16; i = i + 1) pix_strb[i*4+:4] = {4{out_mask[i] || (o_p[3:0] == i[3:0])}};
  end

  always @(*) begin
    wq_push = 1'b0;
    wq_push_data = {o_waddr, 64'd0, 512'd0};
    cq_push = 1'b0;
    cq_push_data = {1'b0, cur_seq + {4'd0, o_p}, chain_y[31:0]};
    if (half_pending) begin
      wq_push = 1'b1;
      wq_push_data = half_data;
    end else if (chain_valid) begin
      case (o_dst)
        BW_VEC_DST_WR: begin
          wq_push = o_wok[0];
          wq_push_data = {o_waddr, {64{1'b1}}, cur_fmt32 ? chain_y[511:0] : narrowed};
        end
        BW_VEC_DST_WR2: begin
          wq_push = o_wok[0];
          wq_push_data = {o_waddr, {64{1'b1}}, chain_y[511:0]};
        end
        BW_VEC_DST_OUTPIX: begin
          wq_push = chain_tag[BW_VEC_T_FLUSH] && o_wok[0];
          wq_push_data = {o_waddr, pix_strb, pix_word};
        end
        default: ;
      endcase
    end else if (stats_write) begin
      wq_push = seq_w_ok[0];
      wq_push_data = {w_base, {64{1'b1}}, 416'd0, stat2, stat1, stat0};
    end
    if (chain_valid && (o_dst == BW_VEC_DST_OUTPIX) && cur_seqf) cq_push = 1'b1;
    if (state == ST_NULLS) begin
      cq_push = cq_room;
      cq_push_data = {1'b1, cur_seq + {4'd0, null_count}, 32'd0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_pending <= 1'b0;
      out_mask <= 16'd0;
    end else begin
      half_pending <= 1'b0;
      if (!aborting && chain_valid && (o_dst == BW_VEC_DST_WR2) && o_wok[1]) half_pending <= 1'b1;
      if (chain_valid && (o_dst == BW_VEC_DST_OUTPIX)) begin
        if (chain_tag[BW_VEC_T_FLUSH]) out_mask <= 16'd0;
        else out_mask[o_p[3:0]] <= 1'b1;
      end
      if (state == ST_DECODE) out_mask <= 16'd0;
    end
  end

  always @(posedge clk) begin
    half_data <= {o_waddr + 13'd1, {64{1'b1}}, chain_y[1023:512]};
    if (chain_valid && (o_dst == BW_VEC_DST_OUTPIX)) out_word[o_p[3:0]*32+:32] <= chain_y[31:0];
  end

  // PIPELINE STATE
  assign busy = rq_valid || (|rd_valid) || chain_busy || (|acc_valid) || tree_busy || half_pending;

  wire [1:0] w_release = {1'b0, wq_push && !stats_write};
  // ACCUMULATOR SPACING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 4; i = i + 1) acc_wait[i] <= 3'd0;
    end else begin
      for (i = 0; i < 4; i = i + 1) begin
        if (rq_done && !rq_write && rq_accumulates && (rq_tag[BW_VEC_T_J+:2] == i[1:0]))
          acc_wait[i] <= BW_VEC_ACC_SPACING - 1;
        else if (acc_wait[i] != 3'd0) acc_wait[i] <= acc_wait[i] - 3'd1;
      end
    end
  end

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      rq_valid <= 1'b0;
      rq_write <= 1'b0;
      rq_port <= 1'b0;
      rq_addr <= {BW_SPM_AW{1'b0}};
      wq_reserved <= 6'd0;
      cq_reserved <= 3'd0;
      last_context <= 1'b0;
      post_turn <= 1'b0;
      params_ok <= 1'b0;
      inflight[0] <= 7'd0;
      inflight[1] <= 7'd0;
      null_count <= 13'd0;
      ret_valid <= 1'b0;
      ret_tag <= {BW_TAG_W{1'b0}};
      ret_fault <= {BW_FAULT_W{1'b0}};
      cur_tag <= {BW_TAG_W{1'b0}};
      cur_skip <= 1'b0;
      cur_illegal <= 1'b0;
      cur_seqf <= 1'b0;
      cur_commits <= 1'b0;
      cur_seq <= {BW_SEQ_W{1'b0}};
      cur_func <= BW_VEC_F_RELU;
      cur_fmt32 <= 1'b0;
      cur_neg <= 1'b0;
      cur_cw <= 5'd1;
      cur_pixels <= 13'd1;
      cur_dwords <= 3'd1;
      fault <= 1'b0;
    end else begin
      ret_valid <= 1'b0;

      // request register
      if (rq_done) rq_valid <= 1'b0;
      if (load_write) begin
        rq_valid <= 1'b1;
        rq_write <= 1'b1;
        rq_port <= 1'b1;
        {rq_addr, rq_wstrb, rq_wdata} <= wq_out_data;
      end else if (load_beat) begin
        rq_valid <= 1'b1;
        rq_write <= 1'b0;
        rq_port <= seq_port[pick];
        rq_addr <= seq_addr[pick*BW_SPM_AW+:BW_SPM_AW];
        rq_tag <= beat_tag;
        last_context <= pick;
        if (beat_fault) fault <= 1'b1;
        if (seq_outpix_end[pick]) post_turn <= !pick;
      end

      // queue reservations and beats in flight
      wq_reserved <= wq_reserved + (load_beat ? {4'd0, beat_wneed} : 6'd0) - {4'd0, w_release};
      cq_reserved <= cq_reserved + {2'd0, load_beat && beat_commits} -
          {2'd0, chain_valid && (o_dst == BW_VEC_DST_OUTPIX) && cur_seqf};
      inflight[0] <= inflight[0] + {6'd0, seq_issue[0]} - finished(1'b0);
      inflight[1] <= inflight[1] + {6'd0, seq_issue[1]} - finished(1'b1);
      if (seq_params_done[0] && (state == ST_RUN)) params_ok <= 1'b1;

      if (aborting) begin
        state <= ST_ABORT;
        wq_reserved <= 6'd0;
        cq_reserved <= 3'd0;
        inflight[0] <= 7'd0;
        inflight[1] <= 7'd0;
        if (state == ST_ABORT && !(rq_valid && !rq_done) && (rd_port == {RD{1'b0}}) &&
            !cq_out_valid && !wq_out_valid && !abort)
          state <= ST_IDLE;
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
              cur_func <= d_func;
              cur_fmt32 <= d_fmt32;
              cur_neg <= d_act && (a_func == 3'd3) && d[BW_VEC_A_NEG];
              cur_cw <= d_cw;
              cur_pixels <= d_pixels;
              cur_dwords <= d_npix[6:4] + {2'd0, (d_npix[3:0] != 4'd0)};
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
            invd_base <= job_cfg[BW_JOB_INVD_BASE+:32];
            invd_step <= job_cfg[BW_JOB_INVD_STEP+:32];
            epsilon <= job_cfg[BW_JOB_EPSILON+:32];
            null_count <= 13'd0;
            post_turn <= 1'b0;
            params_ok <= (cur_func != BW_VEC_F_LN);
            if (cur_commits) state <= ST_NULLS;
            else if (cur_skip || cur_illegal) state <= ST_RETIRE;
            else state <= ST_RUN;
          end

          ST_NULLS: begin
            if (cq_room) begin
              null_count <= null_count + 13'd1;
              if ((null_count + 13'd1) >= cur_pixels) state <= ST_RETIRE;
            end
          end

          ST_RUN: begin
            if (stats_write && !seq_w_ok[0]) fault <= 1'b1;
            if (seq_done == 2'b11) state <= ST_FINISH;
          end

          ST_FINISH: begin
            if (!busy && !wq_out_valid && (wq_reserved == 6'd0) && !cq_out_valid)
              state <= ST_RETIRE;
          end

          ST_RETIRE: begin
            if (!cq_out_valid) begin
              state <= ST_IDLE;
              ret_valid <= 1'b1;
              ret_tag <= cur_tag;
              ret_fault <= {BW_FAULT_W{1'b0}};
              ret_fault[BW_FAULT_ILLEGAL] <= cur_illegal;
              ret_fault[BW_FAULT_RANGE] <= fault && !cur_illegal && !cur_skip;
            end
          end

          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  // Beats of a context that leave the pipeline this cycle: results other than sums at the end of
  // the chain, sums that are not last at write-back, and finished sums at the end of the tree.
  function [6:0] finished(input context_bit);
    finished = {6'd0, chain_valid && !o_accumulates && (o_j[1] == context_bit)} +
        {6'd0, acc_wb_valid && !wb_last && (wb_j[1] == context_bit)} +
        {6'd0, tree_valid && (tree_tag[1] == context_bit)};
  endfunction

  assign idle = alive && ((state == ST_IDLE) || (state == ST_ABORT)) && !q_valid && !rq_valid &&
      (rd_port == {RD{1'b0}}) && !cq_out_valid && !wq_out_valid;

endmodule
