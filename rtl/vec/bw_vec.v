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
  localparam SLOTS = BW_VEC_SLOTS;
  localparam NC = BW_VEC_CONTEXTS;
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

  // READ REQUESTS
  // A beat holds both read lanes until each has taken its word, and the earlier word waits in
  // its lane's hold register, so a beat enters the chain once, with both halves.
  reg rq_valid;
  reg [1:0] rq_port;
  reg [1:0] rq_taken;
  reg [BW_SPM_AW-1:0] rq_addr_a;
  reg [BW_SPM_AW-1:0] rq_addr_b;
  reg [BW_VEC_TAG_W-1:0] rq_tag;
  wire [1:0] rq_ready = {spmb_req_ready, spma_req_ready};
  wire [1:0] rq_asks = rq_port & ~rq_taken & {2{rq_valid}};
  wire [1:0] rq_accept = rq_asks & rq_ready;
  wire rq_done = rq_valid && ((rq_port & ~(rq_taken | rq_ready)) == 2'b00);
  wire rq_free = !rq_valid || rq_done;

  assign spma_req_valid = rq_asks[0];
  assign spma_req_write = 1'b0;
  assign spma_req_addr  = rq_addr_a;
  assign spma_req_wdata = {BW_SPM_DW{1'b0}};
  assign spma_req_wstrb = {BW_SPM_SW{1'b0}};
  assign spmb_req_valid = rq_asks[1];
  assign spmb_req_write = 1'b0;
  assign spmb_req_addr  = rq_addr_b;
  assign spmb_req_wdata = {BW_SPM_DW{1'b0}};
  assign spmb_req_wstrb = {BW_SPM_SW{1'b0}};

  // QUEUE ROOM
  wire [WQ_CW-1:0] wq_count;
  wire wq_push;
  wire wq_busy;
  reg [7:0] wq_reserved;
  reg wq_claim;  // reservation of the beat loaded in the last cycle
  wire [CQ_CW-1:0] cq_count;
  wire cq_busy;
  reg [7:0] cq_reserved;
  reg cq_claim;
  reg fault_claim;  // a range fault of the beat loaded in the last cycle

  // Queued writes are dropped from the cycle after the abort, which keeps the abort input off the
  // queue's read address.
  wire aborting = abort || (state == ST_ABORT);
  wire dropping = (state == ST_ABORT);

  // CONTEXTS
  // Group k of an operation runs on context k mod NC, so the contexts write their results in
  // turn, and a context's dependent steps wait for its own beats only.
  reg [2:0] acc_wait[0:SLOTS-1];
  reg [CB-1:0] oldest;  // context of the oldest group in progress
  reg [CB-1:0] post_turn;  // context whose pixels are written next
  reg params_ok;
  reg [6:0] inflight[0:NC-1];
  reg [12:0] null_count;
  wire busy;
  wire [NC-1:0] seq_ready;
  wire [NC*BW_VEC_TAG_W-1:0] seq_tag;
  wire [NC-1:0] seq_port;
  wire [NC*BW_SPM_AW-1:0] seq_addr;
  wire [NC-1:0] seq_port_b;
  wire [NC*BW_SPM_AW-1:0] seq_addr_b;
  wire [NC-1:0] seq_reserve;
  wire [NC-1:0] seq_writes;
  wire [NC-1:0] seq_commits;
  wire [NC-1:0] seq_fault;
  wire [NC-1:0] seq_accumulates;
  wire [NC*JW-1:0] seq_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NC-1:0] seq_stats;  // context 0 alone runs the statistics
  wire [NC-1:0] seq_params_done;
  wire [NC-1:0] seq_w_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NC-1:0] seq_outpix;
  wire [NC-1:0] seq_outpix_end;
  wire [NC-1:0] seq_group_end;
  wire [NC-1:0] seq_done;
  wire [NC-1:0] seq_issue;
  wire [NC-1:0] seq_enable;
  wire [NC-1:0] candidate;
  reg [CB-1:0] pick;
  wire load_beat;
  wire seq_start = (state == ST_DECODE);
  wire group_func = (cur_func == BW_VEC_F_LN) || (cur_func == BW_VEC_F_SOFTMAX) ||
      (cur_func == BW_VEC_F_SUM_C) || (cur_func == BW_VEC_F_MAX_C) ||
      (cur_func == BW_VEC_F_MEAN_C) || (cur_func == BW_VEC_F_EXPECT);
  wire [12:0] group_pixels = cur_pair ? 2 * BW_VEC_GROUP : BW_VEC_GROUP;
  wire stats_write;
  wire rq_accumulates = (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_ACC) ||
      (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_MAX);
  wire [JW-1:0] rq_slot = rq_tag[BW_VEC_T_J+:JW];
  wire [7:0] wq_taken = {{(8 - WQ_CW) {1'b0}}, wq_count} + wq_reserved + {7'd0, wq_claim};
  wire wq_room = (wq_taken + 8'd1) <= BW_VEC_WQ_DEPTH;
  wire [7:0] cq_taken = {{(8 - CQ_CW) {1'b0}}, cq_count} + cq_reserved + {7'd0, cq_claim};
  wire cq_room = (cq_taken + 8'd1) <= BW_VEC_CQ_DEPTH;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_context
      wire [JW-1:0] slot = seq_slot[c*JW+:JW];
      wire hold = (seq_outpix[c] && (post_turn != c)) || ((c != 0) && !params_ok);

      assign seq_enable[c] = (c == 0) || (group_func && (cur_pixels > c * group_pixels));

      bw_vec_seq #(
          .CONTEXT(c)
      ) u_seq (
          .clk(clk),
          .rst_n(rst_n),
          .start(seq_start),
          .enable(seq_enable[c]),
          .func(cur_func),
          .fmt32(cur_fmt32),
          .pair(cur_pair),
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
          .beat_port_b(seq_port_b[c]),
          .beat_addr_b(seq_addr_b[c*BW_SPM_AW+:BW_SPM_AW]),
          .beat_reserve(seq_reserve[c]),
          .beat_writes(seq_writes[c]),
          .beat_commits(seq_commits[c]),
          .beat_fault(seq_fault[c]),
          .beat_accumulates(seq_accumulates[c]),
          .beat_slot(seq_slot[c*JW+:JW]),
          .stats_step(seq_stats[c]),
          .outpix_step(seq_outpix[c]),
          .outpix_end(seq_outpix_end[c]),
          .group_end(seq_group_end[c]),
          .params_done(seq_params_done[c]),
          .done(seq_done[c]),
          .w_ok(seq_w_ok[c])
      );

      // A beat enters an accumulator no sooner than the previous one's sum has been written back.
      wire acc_clear = !seq_accumulates[c] ||
          (!(rq_valid && rq_accumulates && (rq_slot == slot)) && (acc_wait[slot] <= 3'd1));
      assign candidate[c] = (state == ST_RUN) && seq_ready[c] && acc_clear &&
          (!seq_writes[c] || wq_room) && (!seq_commits[c] || cq_room);
      assign seq_issue[c] = load_beat && (pick == c);
    end
  endgenerate

  // The oldest group issues first, so a younger group fills the cycles in which an older one
  // waits for its sums.
  reg [CB-1:0] pick_next;
  integer k;

  always @(*) begin
    pick = oldest;
    for (k = NC - 1; k >= 0; k = k - 1) begin
      pick_next = oldest + k[CB-1:0];
      if (candidate[pick_next]) pick = pick_next;
    end
  end

  assign load_beat = rq_free && (candidate != {NC{1'b0}}) && !aborting;
  wire [BW_VEC_TAG_W-1:0] beat_tag = seq_tag[pick*BW_VEC_TAG_W+:BW_VEC_TAG_W];
  wire beat_fault = seq_fault[pick];
  wire beat_commits = seq_commits[pick];

  assign stats_write = (state == ST_RUN) && seq_stats[0] && (wq_taken < BW_VEC_WQ_DEPTH);

  // READ DELAY LINE
  localparam RD = BW_SPM_RD_LAT;
  reg [RD-1:0] rd_valid;
  reg [RD-1:0] rd_port_a;  // outstanding scratchpad reads, kept through abort
  reg [RD-1:0] rd_port_b;
  reg [BW_VEC_TAG_W-1:0] rd_tag[0:RD-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid  <= {RD{1'b0}};
      rd_port_a <= {RD{1'b0}};
      rd_port_b <= {RD{1'b0}};
    end else begin
      rd_valid  <= {rd_valid[RD-2:0], rq_done && !aborting};
      rd_port_a <= {rd_port_a[RD-2:0], rq_accept[0]};
      rd_port_b <= {rd_port_b[RD-2:0], rq_accept[1]};
    end
  end

  always @(posedge clk) begin
    rd_tag[0] <= rq_tag;
    for (i = 1; i < RD; i = i + 1) rd_tag[i] <= rd_tag[i-1];
  end

  wire rd_outstanding = (rd_port_a != {RD{1'b0}}) || (rd_port_b != {RD{1'b0}});

  // CHAIN INPUT
  reg [511:0] hold_a;
  reg [511:0] hold_b;

  always @(posedge clk) begin
    if (spma_rsp_valid) hold_a <= spma_rsp_data;
    if (spmb_rsp_valid) hold_b <= spmb_rsp_data;
  end

  wire [511:0] data_a = spma_rsp_valid ? spma_rsp_data : hold_a;
  wire [511:0] data_b = spmb_rsp_valid ? spmb_rsp_data : hold_b;

  reg [31:0] sa_lo[0:SLOTS-1];
  reg [31:0] sa_hi[0:SLOTS-1];
  reg [31:0] sb_lo[0:SLOTS-1];
  reg [31:0] sb_hi[0:SLOTS-1];
  wire [32*SLOTS-1:0] sa_lo_all;
  wire [32*SLOTS-1:0] sa_hi_all;
  wire [32*SLOTS-1:0] sb_lo_all;
  wire [32*SLOTS-1:0] sb_hi_all;
  reg [1023:0] vreg;
  wire [1023:0] acc_old;
  wire [BW_VEC_TAG_W-1:0] in_tag = rd_tag[RD-1];
  wire [2:0] in_src = in_tag[BW_VEC_C_SRC+:3];
  wire [JW-1:0] in_j = in_tag[BW_VEC_T_J+:JW];
  wire [1023:0] widened;
  reg [1023:0] in_x;

  genvar l;
  generate
    for (l = 0; l < SLOTS; l = l + 1) begin : g_scalars
      assign sa_lo_all[l*32+:32] = sa_lo[l];
      assign sa_hi_all[l*32+:32] = sa_hi[l];
      assign sb_lo_all[l*32+:32] = sb_lo[l];
      assign sb_hi_all[l*32+:32] = sb_hi[l];
    end

    for (l = 0; l < 32; l = l + 1) begin : g_widen
      bw_fp16_to_fp32 u_widen (
          .a(data_a[l*16+:16]),
          .y(widened[l*32+:32])
      );
    end
  endgenerate

  always @(*) begin
    case (in_src)
      BW_VEC_SRC_RA: in_x = cur_fmt32 ? {in_tag[BW_VEC_T_PAIR] ? data_b : 512'd0, data_a} : widened;
      BW_VEC_SRC_RB: in_x = {512'd0, data_a};
      BW_VEC_SRC_ACC: in_x = acc_old;
      BW_VEC_SRC_SA: in_x = {{16{sa_hi[in_j]}}, {16{sa_lo[in_j]}}};
      default: in_x = {{16{sb_hi[in_j]}}, {16{sb_lo[in_j]}}};
    endcase
    if (cur_neg && (in_src == BW_VEC_SRC_RA)) begin
      for (i = 0; i < 32; i = i + 1) in_x[i*32+31] = ~in_x[i*32+31];
    end
    if (in_tag[BW_VEC_T_ZERO]) in_x[511:0] = 512'd0;
    if ((in_tag[BW_VEC_T_ZERO] && !in_tag[BW_VEC_T_PAIR]) || in_tag[BW_VEC_T_ZEROB])
      in_x[1023:512] = 512'd0;
  end

  // HYPOTHESIS INDEX
  // The conversion starts ahead of the chain's first stage by its latency, from the read delay line.
  wire [511:0] hyp_index;
  wire [  4:0] hyp_word = rd_tag[RD-BW_INT32_TO_FP32_LAT][BW_VEC_T_S+:5];

  generate
    for (l = 0; l < 16; l = l + 1) begin : g_index
      bw_int32_to_fp32 u_index (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b0),
          .a({23'd0, hyp_word, 4'd0} + l),
          .out_valid(),
          .y(hyp_index[l*32+:32])
      );
    end
  endgenerate

  // CHAIN
  wire chain_pre_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BW_VEC_TAG_W-1:0] chain_pre_tag;  // only its slot and destination
  /* verilator lint_on UNUSEDSIGNAL */
  wire chain_valid;
  wire [BW_VEC_TAG_W-1:0] chain_tag;
  wire [1023:0] chain_y;
  wire chain_busy;
  wire param_we;

  bw_vec_chain #(
      .TW(BW_VEC_TAG_W),
      .SLOTS(SLOTS)
  ) u_chain (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .in_valid(rd_valid[RD-1]),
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
      .param_addr(chain_tag[BW_VEC_T_S+:3]),
      .param_quarter(chain_tag[BW_VEC_T_H+:2]),
      .param_data(chain_y[511:0]),
      .pre_valid(chain_pre_valid),
      .pre_tag(chain_pre_tag),
      .out_valid(chain_valid),
      .out_tag(chain_tag),
      .out_y(chain_y),
      .busy(chain_busy)
  );

  wire [3:0] o_dst = chain_tag[BW_VEC_C_DST+:4];
  wire [JW-1:0] o_j = chain_tag[BW_VEC_T_J+:JW];
  wire [12:0] o_p = chain_tag[BW_VEC_T_P+:13];
  wire [1:0] o_wok = chain_tag[BW_VEC_T_WOK+:2];
  wire o_pair = chain_tag[BW_VEC_T_PAIR];
  wire [BW_SPM_AW-1:0] o_waddr = chain_tag[BW_VEC_T_WADDR+:BW_SPM_AW];
  assign param_we = chain_valid && (o_dst == BW_VEC_DST_PARAM);

  // ACCUMULATORS AND TREE
  wire [3:0] pre_dst = chain_pre_tag[BW_VEC_C_DST+:4];
  wire pre_acc = chain_pre_valid && ((pre_dst == BW_VEC_DST_ACC) || (pre_dst == BW_VEC_DST_MAX));
  wire rd_acc = rd_valid[RD-2] && (rd_tag[RD-2][BW_VEC_C_SRC+:3] == BW_VEC_SRC_ACC);
  wire o_accumulates = chain_valid && ((o_dst == BW_VEC_DST_ACC) || (o_dst == BW_VEC_DST_MAX));
  wire acc_wb_valid;
  wire wb_last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [JW-1:0] wb_j;  // only its context bits
  /* verilator lint_on UNUSEDSIGNAL */
  wire tree_valid;
  wire [JW:0] tree_tag;
  wire [31:0] tree_value;
  wire [31:0] tree_value_hi;
  wire acc_busy;

  bw_vec_acc #(
      .SLOTS(SLOTS),
      .JW(JW)
  ) u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(aborting),
      .pair(cur_pair),
      .pre_acc(pre_acc),
      .pre_j(chain_pre_tag[BW_VEC_T_J+:JW]),
      .read_acc(rd_acc),
      .read_j(rd_tag[RD-2][BW_VEC_T_J+:JW]),
      .in_valid(o_accumulates),
      .in_max(o_dst == BW_VEC_DST_MAX),
      .in_tsb(chain_tag[BW_VEC_C_TSB]),
      .in_first(chain_tag[BW_VEC_T_FIRST]),
      .in_last(chain_tag[BW_VEC_T_LAST]),
      .in_j(o_j),
      .in_mask(chain_tag[BW_VEC_T_MASK+:32]),
      .in_y(chain_y),
      .acc_old(acc_old),
      .wb_valid(acc_wb_valid),
      .wb_last(wb_last),
      .wb_j(wb_j),
      .tree_valid(tree_valid),
      .tree_tag(tree_tag),
      .tree_value(tree_value),
      .tree_value_hi(tree_value_hi),
      .busy(acc_busy)
  );

  // SCALARS, VECTOR REGISTER AND STATISTICS
  // Outside pair operations both halves of a slot hold the same scalar.
  reg  [  31:0] stat0;
  reg  [  31:0] stat1;
  reg  [  31:0] stat2;
  wire [JW-1:0] tree_j = tree_tag[JW-1:0];
  wire [  31:0] tree_hi = cur_pair ? tree_value_hi : tree_value;
  wire [  31:0] chain_hi = cur_pair ? chain_y[543:512] : chain_y[31:0];

  always @(posedge clk) begin
    if (tree_valid) begin
      if (tree_tag[JW]) begin
        sb_lo[tree_j] <= tree_value;
        sb_hi[tree_j] <= tree_hi;
      end else begin
        sa_lo[tree_j] <= tree_value;
        sa_hi[tree_j] <= tree_hi;
      end
    end
    if (chain_valid) begin
      case (o_dst)
        BW_VEC_DST_SA: begin
          sa_lo[o_j] <= chain_y[31:0];
          sa_hi[o_j] <= chain_hi;
        end
        BW_VEC_DST_SB: begin
          sb_lo[o_j] <= chain_y[31:0];
          sb_hi[o_j] <= chain_hi;
        end
        BW_VEC_DST_VREG: vreg <= chain_y;
        BW_VEC_DST_ST0: stat0 <= chain_y[31:0];
        BW_VEC_DST_ST1: begin
          stat1 <= chain_y[31:0];
          sa_lo[0] <= chain_y[31:0];
          sa_hi[0] <= chain_y[31:0];
        end
        BW_VEC_DST_ST2: stat2 <= chain_y[31:0];
        default: ;
      endcase
    end
  end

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
      .chain_valid(chain_valid),
      .o_dst(o_dst),
      .o_p(o_p),
      .o_wok(o_wok),
      .o_pair(o_pair),
      .o_flush(chain_tag[BW_VEC_T_FLUSH]),
      .o_waddr(o_waddr),
      .chain_y(chain_y),
      .stats_write(stats_write),
      .stats_ok(seq_w_ok[0]),
      .stats_addr(w_base),
      .stats({stat2, stat1, stat0}),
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
  assign busy = rq_valid || (|rd_valid) || chain_busy || acc_busy;

  wire w_release = wq_push && !stats_write;
  wire c_release = chain_valid && (o_dst == BW_VEC_DST_OUTPIX) && cur_seqf;

  // ACCUMULATOR SPACING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) acc_wait[i] <= 3'd0;
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (rq_done && rq_accumulates && (rq_slot == i[JW-1:0]))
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
      rq_port <= 2'b00;
      rq_taken <= 2'b00;
      rq_addr_a <= {BW_SPM_AW{1'b0}};
      rq_addr_b <= {BW_SPM_AW{1'b0}};
      wq_reserved <= 8'd0;
      wq_claim <= 1'b0;
      cq_reserved <= 8'd0;
      cq_claim <= 1'b0;
      fault_claim <= 1'b0;
      oldest <= {CB{1'b0}};
      post_turn <= {CB{1'b0}};
      params_ok <= 1'b0;
      for (i = 0; i < NC; i = i + 1) inflight[i] <= 7'd0;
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

      // read request register
      if (rq_done) begin
        rq_valid <= 1'b0;
        rq_taken <= 2'b00;
      end else rq_taken <= rq_taken | rq_accept;
      if (load_beat) begin
        rq_valid <= 1'b1;
        rq_port <= {seq_port_b[pick], seq_port[pick]};
        rq_taken <= 2'b00;
        rq_addr_a <= seq_addr[pick*BW_SPM_AW+:BW_SPM_AW];
        rq_addr_b <= seq_addr_b[pick*BW_SPM_AW+:BW_SPM_AW];
        rq_tag <= beat_tag;
        if (seq_group_end[pick] && (pick == oldest)) oldest <= oldest + 1'b1;
        if (seq_outpix_end[pick]) post_turn <= pick + 1'b1;
      end

      // Queue room and range faults are taken a cycle after the beat loads, which keeps the
      // sequencers' decode out of the reservation adders. The room checks count the pending claim.
      fault_claim <= load_beat && beat_fault;
      if (fault_claim) fault <= 1'b1;
      wq_claim <= load_beat && seq_reserve[pick];
      cq_claim <= load_beat && beat_commits;
      wq_reserved <= wq_reserved + {7'd0, wq_claim} - {7'd0, w_release};
      cq_reserved <= cq_reserved + {7'd0, cq_claim} - {7'd0, c_release};
      for (i = 0; i < NC; i = i + 1)
      inflight[i] <= inflight[i] + {6'd0, seq_issue[i]} - finished(i[CB-1:0]);
      if (seq_params_done[0] && (state == ST_RUN)) params_ok <= 1'b1;

      if (aborting) begin
        state <= ST_ABORT;
        wq_reserved <= 8'd0;
        wq_claim <= 1'b0;
        cq_reserved <= 8'd0;
        cq_claim <= 1'b0;
        for (i = 0; i < NC; i = i + 1) inflight[i] <= 7'd0;
        if (state == ST_ABORT && !(rq_valid && !rq_done) && !rd_outstanding && !cq_busy &&
            !wq_busy && !abort)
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
            null_count <= 13'd0;
            post_turn <= {CB{1'b0}};
            oldest <= {CB{1'b0}};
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
            if (&seq_done) state <= ST_FINISH;
          end

          ST_FINISH: begin
            if (!busy && !wq_busy && (wq_reserved == 8'd0) && !wq_claim && !cq_busy)
              state <= ST_RETIRE;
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

  // Beats of a context that leave the pipeline this cycle: results other than sums at the end of
  // the chain, sums that are not last at write-back, and finished sums at the end of the tree.
  function [6:0] finished(input [CB-1:0] owner);
    finished = {6'd0, chain_valid && !o_accumulates && (o_j[JW-1-:CB] == owner)} +
        {6'd0, acc_wb_valid && !wb_last && (wb_j[JW-1-:CB] == owner)} +
        {6'd0, tree_valid && (tree_j[JW-1-:CB] == owner)};
  endfunction

  assign idle = alive && ((state == ST_IDLE) || (state == ST_ABORT)) && !q_valid && !rq_valid &&
      !rd_outstanding && !cq_busy && !wq_busy;

endmodule
