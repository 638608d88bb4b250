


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
    spma_req_valid,
    spma_req_ready,
    spma_req_write,
    spma_req_addr,
    spma_req_wdata,
    spma_req_wstrb,
    spma_rsp_valid,
    spma_rsp_data,
    spmb_req_valid,
    spmb_req_ready,
    spmb_req_write,
    spmb_req_addr,
    spmb_req_wdata,
    spmb_req_wstrb,
    spmb_rsp_valid,
    spmb_rsp_data,
    spmw_req_valid,
    spmw_req_ready,
    spmw_req_write,
    spmw_req_addr,
    spmw_req_wdata,
    spmw_req_wstrb,
    spmw_rsp_valid,
    spmw_rsp_data,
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
  output wire spma_req_valid;  // read lane of the first pixel
  input wire spma_req_ready;
  output wire spma_req_write;
  output wire [BW_SPM_AW-1:0] spma_req_addr;
  output wire [BW_SPM_DW-1:0] spma_req_wdata;
  output wire [BW_SPM_SW-1:0] spma_req_wstrb;
  input wire spma_rsp_valid;  // responses follow acceptance by a fixed latency
  input wire [BW_SPM_DW-1:0] spma_rsp_data;
  output wire spmb_req_valid;  // read lane of the second pixel of a pair
  input wire spmb_req_ready;
  output wire spmb_req_write;
  output wire [BW_SPM_AW-1:0] spmb_req_addr;
  output wire [BW_SPM_DW-1:0] spmb_req_wdata;
  output wire [BW_SPM_SW-1:0] spmb_req_wstrb;
  input wire spmb_rsp_valid;
  input wire [BW_SPM_DW-1:0] spmb_rsp_data;
  output wire spmw_req_valid;  // result lane, writes only
  input wire spmw_req_ready;
  output wire spmw_req_write;
  output wire [BW_SPM_AW-1:0] spmw_req_addr;
  output wire [BW_SPM_DW-1:0] spmw_req_wdata;
  output wire [BW_SPM_SW-1:0] spmw_req_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire spmw_rsp_valid;
  input wire [BW_SPM_DW-1:0] spmw_rsp_data;
  /* verilator lint_on UNUSEDSIGNAL */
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

  localparam JW = BW_VEC_JW;
  localparam CB = $clog2(BW_VEC_CONTEXTS);
  localparam WQ_CW = $clog2(BW_VEC_WQ_DEPTH + 1);
  localparam CQ_CW = $clog2(BW_VEC_CQ_DEPTH + 1);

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
  wire d_illegal;
  wire [3:0] d_func;
  wire [4:0] d_cw;
  wire [12:0] d_pixels;
  wire d_fmt32;
  wire d_seqf;
  wire d_neg;
  wire [2:0] d_dwords;

  bw_vec_decode u_decode (
      .desc(d),
      .illegal(d_illegal),
      .func(d_func),
      .cw(d_cw),
      .pixels(d_pixels),
      .fmt32(d_fmt32),
      .seqf(d_seqf),
      .neg(d_neg),
      .dwords(d_dwords)
  );

  // OPERATION STATE
  reg [BW_TAG_W-1:0] cur_tag;
  reg cur_skip;
  reg cur_illegal;
  reg cur_seqf;
  reg cur_commits;  // a skipped REDUCE that owes null commits
  reg [BW_SEQ_W-1:0] cur_seq;
  reg [3:0] cur_func;
  reg cur_fmt32;
  reg cur_pair;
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
  reg [BW_SPM_AW-1:0] ra_limit;
  reg [BW_SPM_AW-1:0] ra_limit_b;
  reg [BW_SPM_AW-1:0] rb_limit;
  reg [BW_SPM_AW-1:0] rb_limit_b;
  reg [BW_SPM_AW-1:0] w_limit;
  reg [BW_SPM_AW-1:0] w_limit_b;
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

  // RANGE LIMITS
  // Words of each range that lie inside the scratchpad, and the same less the distance to the
  // second word of a beat, taken once per operation.
  function [BW_SPM_AW-1:0] limit(input [BW_SPM_AW-1:0] base, input [BW_SPM_AW-1:0] len);
    reg [BW_SPM_AW:0] room;
    begin
      room = BW_SPM_WORDS - {1'b0, base};
      limit = (base >= BW_SPM_WORDS) ? {BW_SPM_AW{1'b0}} :
          (({1'b0, len} < room) ? len : room[BW_SPM_AW-1:0]);
    end
  endfunction

  function [BW_SPM_AW-1:0] less(input [BW_SPM_AW-1:0] value, input [BW_SPM_AW-1:0] step);
    less = (value > step) ? value - step : {BW_SPM_AW{1'b0}};
  endfunction

  wire [BW_SPM_AW-1:0] ra_room = limit(ra_base, ra_len);
  wire [BW_SPM_AW-1:0] rb_room = limit(rb_base, rb_len);
  wire [BW_SPM_AW-1:0] w_room = limit(w_base, w_len);
  wire [BW_SPM_AW-1:0] cw_words = {{(BW_SPM_AW - 5) {1'b0}}, cur_cw};

  reg [31:0] invd_base;
  reg [31:0] invd_step;
  reg [31:0] epsilon;
  reg [12:0] null_count;

  // BEAT ISSUE
  wire [WQ_CW-1:0] wq_count;
  wire wq_push;
  wire wq_busy;
  wire [CQ_CW-1:0] cq_count;
  wire cq_busy;
  wire chain_valid;
  wire short_valid;
  wire [BW_VEC_TAG_W-1:0] short_tag;
  wire [1023:0] short_y;
  wire [BW_VEC_TAG_W-1:0] res_tag;
  wire [1023:0] res_y;
  wire [BW_VEC_TAG_W-1:0] chain_tag;
  wire [1023:0] chain_y;
  wire [3:0] o_dst = chain_tag[BW_VEC_C_DST+:4];
  wire [JW-1:0] o_j = chain_tag[BW_VEC_T_J+:JW];
  wire o_accumulates = chain_valid && ((o_dst == BW_VEC_DST_ACC) || (o_dst == BW_VEC_DST_MAX));
  wire acc_wb_valid;
  wire wb_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JW-1:0] wb_j;  // only its context bits
  /* verilator lint_on UNUSEDSIGNAL */
  wire tree_valid;
  wire [JW:0] tree_tag;
  wire rd_valid_last;
  wire [BW_VEC_TAG_W-1:0] in_tag;
  wire [4:0] hyp_word;
  wire rd_acc;
  wire [JW-1:0] rd_acc_j;
  wire feeding;
  wire rq_busy;
  wire rq_pending;
  wire rd_outstanding;
  wire fault_claim;
  wire claims_clear;
  wire stats_write;
  wire stats_ok;
  wire cq_room;
  wire all_done;
  wire w_release;
  wire c_release;

  // Queued writes are dropped from the cycle after the abort, which keeps the abort input off the
  // queue's read address.
  wire aborting = abort || (state == ST_ABORT);
  wire dropping = (state == ST_ABORT);

  assign spma_req_write = 1'b0;
  assign spma_req_wdata = {BW_SPM_DW{1'b0}};
  assign spma_req_wstrb = {BW_SPM_SW{1'b0}};
  assign spmb_req_write = 1'b0;
  assign spmb_req_wdata = {BW_SPM_DW{1'b0}};
  assign spmb_req_wstrb = {BW_SPM_SW{1'b0}};

  bw_vec_issue u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .start(state == ST_DECODE),
      .run(state == ST_RUN),
      .aborting(aborting),
      .func(cur_func),
      .fmt32(cur_fmt32),
      .pair(cur_pair),
      .seqf(cur_seqf),
      .cw(cur_cw),
      .pixels(cur_pixels),
      .dwords(cur_dwords),
      .ra_base(ra_base),
      .rb_base(rb_base),
      .w_base(w_base),
      .ra_limit(ra_limit),
      .ra_limit_b(ra_limit_b),
      .rb_limit(rb_limit),
      .rb_limit_b(rb_limit_b),
      .w_limit(w_limit),
      .w_limit_b(w_limit_b),
      .wq_count(wq_count),
      .cq_count(cq_count),
      .w_release(w_release),
      .c_release(c_release),
      .chain_valid(chain_valid),
      .chain_accumulates(o_accumulates),
      .chain_context(o_j[JW-1-:CB]),
      .short_valid(short_valid),
      .short_context(short_tag[BW_VEC_T_J+JW-1-:CB]),
      .wb_valid(acc_wb_valid),
      .wb_last(wb_last),
      .wb_context(wb_j[JW-1-:CB]),
      .tree_valid(tree_valid),
      .tree_context(tree_tag[JW-1-:CB]),
      .spma_req_valid(spma_req_valid),
      .spma_req_ready(spma_req_ready),
      .spma_req_addr(spma_req_addr),
      .spmb_req_valid(spmb_req_valid),
      .spmb_req_ready(spmb_req_ready),
      .spmb_req_addr(spmb_req_addr),
      .rd_valid_last(rd_valid_last),
      .rd_tag_last(in_tag),
      .rd_hyp_word(hyp_word),
      .rd_acc(rd_acc),
      .rd_acc_j(rd_acc_j),
      .feeding(feeding),
      .rq_busy(rq_busy),
      .rq_pending(rq_pending),
      .rd_outstanding(rd_outstanding),
      .fault_claim(fault_claim),
      .claims_clear(claims_clear),
      .stats_write(stats_write),
      .stats_ok(stats_ok),
      .commit_room(cq_room),
      .all_done(all_done)
  );

  // CHAIN INPUT
  wire [1023:0] in_x;
  wire [511:0] hyp_index;
  wire [32*BW_VEC_SLOTS-1:0] sa_lo_all;
  wire [32*BW_VEC_SLOTS-1:0] sa_hi_all;
  wire [32*BW_VEC_SLOTS-1:0] sb_lo_all;
  wire [32*BW_VEC_SLOTS-1:0] sb_hi_all;
  wire [1023:0] vreg;
  wire [95:0] stats;
  wire [1023:0] acc_old;
  wire [31:0] tree_value;
  wire [31:0] tree_value_hi;

  bw_vec_feed u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .fmt32(cur_fmt32),
      .neg(cur_neg),
      .pair(cur_pair),
      .spma_rsp_valid(spma_rsp_valid),
      .spma_rsp_data(spma_rsp_data),
      .spmb_rsp_valid(spmb_rsp_valid),
      .spmb_rsp_data(spmb_rsp_data),
      .in_tag(in_tag),
      .hyp_word(hyp_word),
      .acc_old(acc_old),
      .tree_valid(tree_valid),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .tree_value_hi(tree_value_hi),
      .chain_valid(chain_valid),
      .chain_dst(o_dst),
      .chain_j(o_j),
      .chain_y(chain_y),
      .in_x(in_x),
      .hyp_index(hyp_index),
      .sa_lo_all(sa_lo_all),
      .sa_hi_all(sa_hi_all),
      .sb_lo_all(sb_lo_all),
      .sb_hi_all(sb_hi_all),
      .vreg(vreg),
      .stats(stats)
  );

  // CHAIN
  wire chain_pre_valid;
  wire [BW_VEC_TAG_W-1:0] chain_pre_tag;
  wire chain_busy;
  wire param_we;
  wire [1023:0] f3_a;
  wire [1023:0] sum_y;
  wire [31:0] acc_use;

  bw_vec_chain #(
      .TW(BW_VEC_TAG_W),
      .SLOTS(BW_VEC_SLOTS)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .in_valid(rd_valid_last),
      .in_tag(in_tag),
      .in_x(in_x),
      .hyp_index(hyp_index),
      .sa_lo(sa_lo_all),
      .sa_hi(sa_hi_all),
      .sb_lo(sb_lo_all),
      .sb_hi(sb_hi_all),
      .vreg(vreg),
      .inv_c(inv_c),
      .inv_n(inv_n),
      .invd_base(invd_base),
      .invd_step(invd_step),
      .epsilon(epsilon),
      .param_we(param_we),
      .param_addr(res_tag[BW_VEC_T_S+:3]),
      .param_quarter(res_tag[BW_VEC_T_H+:2]),
      .param_data(res_y[511:0]),
      .acc_old(acc_old),
      .acc_use(acc_use),
      .pre_valid(chain_pre_valid),
      .pre_tag(chain_pre_tag),
      .f3_a(f3_a),
      .sum_y(sum_y),
      .out_valid(chain_valid),
      .out_tag(chain_tag),
      .out_y(chain_y),
      .short_valid(short_valid),
      .short_tag(short_tag),
      .short_y(short_y),
      .busy(chain_busy)
  );

  // RESULTS
  // Short beats and chain results never meet at the queues or the parameter RAM, because no
  // operation has both kinds of result beat.
  wire res_valid = chain_valid || short_valid;
  assign res_tag = short_valid ? short_tag : chain_tag;
  assign res_y   = short_valid ? short_y : chain_y;
  wire [3:0] res_dst = res_tag[BW_VEC_C_DST+:4];
  assign param_we = res_valid && (res_dst == BW_VEC_DST_PARAM);

  // ACCUMULATORS AND TREE
  wire [3:0] pre_dst = chain_pre_tag[BW_VEC_C_DST+:4];
  wire pre_acc = chain_pre_valid && ((pre_dst == BW_VEC_DST_ACC) || (pre_dst == BW_VEC_DST_MAX));
  wire acc_busy;

  bw_vec_acc #(
      .SLOTS(BW_VEC_SLOTS),
      .JW(JW)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .pair(cur_pair),
      .pre_acc(pre_acc),
      .pre_max(pre_dst == BW_VEC_DST_MAX),
      .pre_tsb(chain_pre_tag[BW_VEC_C_TSB]),
      .pre_first(chain_pre_tag[BW_VEC_T_FIRST]),
      .pre_last(chain_pre_tag[BW_VEC_T_LAST]),
      .pre_j(chain_pre_tag[BW_VEC_T_J+:JW]),
      .pre_mask(chain_pre_tag[BW_VEC_T_MASK+:32]),
      .read_acc(rd_acc),
      .read_j(rd_acc_j),
      .in_v(f3_a),
      .sum_y(sum_y),
      .acc_old(acc_old),
      .acc_use(acc_use),
      .wb_valid(acc_wb_valid),
      .wb_last(wb_last),
      .wb_j(wb_j),
      .tree_valid(tree_valid),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .tree_value_hi(tree_value_hi),
      .busy(acc_busy)
  );

  // RESULT WRITES AND COMMITS
  bw_vec_out #(
      .SEQ_W(BW_SEQ_W),
      .AW(BW_SPM_AW),
      .WQ_DEPTH(BW_VEC_WQ_DEPTH),
      .WQ_CW(WQ_CW),
      .CQ_DEPTH(BW_VEC_CQ_DEPTH),
      .CQ_CW(CQ_CW)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .dropping(dropping),
      .clear(state == ST_DECODE),
      .pair(cur_pair),
      .cw(cur_cw),
      .fmt32(cur_fmt32),
      .seqf(cur_seqf),
      .seq(cur_seq),
      .chain_valid(res_valid),
      .o_dst(res_dst),
      .o_p(res_tag[BW_VEC_T_P+:13]),
      .o_wok(res_tag[BW_VEC_T_WOK+:2]),
      .o_pair(res_tag[BW_VEC_T_PAIR]),
      .o_flush(res_tag[BW_VEC_T_FLUSH]),
      .o_waddr(res_tag[BW_VEC_T_WADDR+:BW_SPM_AW]),
      .chain_y(res_y),
      .stats_write(stats_write),
      .stats_ok(stats_ok),
      .stats_addr(w_base),
      .stats(stats),
      .null_push((state == ST_NULLS) && cq_room),
      .null_index(null_count),
      .wq_push(wq_push),
      .wq_count(wq_count),
      .wq_busy(wq_busy),
      .cq_count(cq_count),
      .cq_busy(cq_busy),
      .commit_valid(commit_valid),
      .commit_ready(commit_ready),
      .commit_seq(commit_seq),
      .commit_depth(commit_depth),
      .commit_null(commit_null),
      .spmw_req_valid(spmw_req_valid),
      .spmw_req_ready(spmw_req_ready),
      .spmw_req_write(spmw_req_write),
      .spmw_req_addr(spmw_req_addr),
      .spmw_req_wdata(spmw_req_wdata),
      .spmw_req_wstrb(spmw_req_wstrb)
  );

  // PIPELINE STATE
  wire busy = feeding || chain_busy || acc_busy;

  assign w_release = wq_push && !stats_write;
  assign c_release = res_valid && (res_dst == BW_VEC_DST_OUTPIX) && cur_seqf;

  // SEQUENCER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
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
      cur_pair <= 1'b0;
      cur_neg <= 1'b0;
      cur_cw <= 5'd1;
      cur_pixels <= 13'd1;
      cur_dwords <= 3'd1;
      fault <= 1'b0;
    end else begin
      ret_valid <= 1'b0;
      if (fault_claim) fault <= 1'b1;

      if (aborting) begin
        state <= ST_ABORT;
        if (state == ST_ABORT && !rq_pending && !rd_outstanding && !cq_busy && !wq_busy && !abort)
          state <= ST_IDLE;
      end else begin
        case (state)
          ST_IDLE: begin
            if (take) begin
              state <= ST_DECODE;
              cur_tag <= q_tag;
              cur_skip <= q_skip;
              cur_illegal <= d_illegal;
              cur_seqf <= d_seqf;
              cur_commits <= q_skip && d_seqf && !d_illegal;
              cur_seq <= q_seq;
              cur_func <= d_func;
              cur_fmt32 <= d_fmt32;
              cur_pair <= (d_func == BW_VEC_F_SOFTMAX) || (d_func == BW_VEC_F_EXPECT);
              cur_neg <= d_neg;
              cur_cw <= d_cw;
              cur_pixels <= d_pixels;
              cur_dwords <= d_dwords;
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
            ra_limit <= ra_room;
            ra_limit_b <= less(ra_room, cw_words);
            rb_limit <= rb_room;
            rb_limit_b <= less(rb_room, cw_words);
            w_limit <= w_room;
            w_limit_b <= less(w_room, cur_pair ? cw_words : {{(BW_SPM_AW - 1) {1'b0}}, 1'b1});
            null_count <= 13'd0;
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
            if (stats_write && !stats_ok) fault <= 1'b1;
            if (all_done) state <= ST_FINISH;
          end

          ST_FINISH: begin
            if (!busy && !wq_busy && claims_clear && !cq_busy) state <= ST_RETIRE;
          end

          ST_RETIRE: begin
            if (!cq_busy) begin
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

  assign idle = alive && ((state == ST_IDLE) || (state == ST_ABORT)) && !q_valid && !rq_busy &&
      !rd_outstanding && !cq_busy && !wq_busy;

endmodule
