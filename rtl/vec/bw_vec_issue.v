// Beat issue of the vector unit: eight step sequencers, the pick, reads and the read delay line.
module bw_vec_issue (
    clk,
    rst_n,
    start,
    run,
    aborting,
    func,
    fmt32,
    pair,
    seqf,
    cw,
    pixels,
    dwords,
    ra_base,
    ra_limit,
    ra_limit_b,
    rb_base,
    rb_limit,
    rb_limit_b,
    w_base,
    w_limit,
    w_limit_b,
    wq_count,
    cq_count,
    w_release,
    c_release,
    chain_valid,
    chain_accumulates,
    chain_context,
    short_valid,
    short_context,
    wb_valid,
    wb_last,
    wb_context,
    tree_valid,
    tree_context,
    spma_req_valid,
    spma_req_ready,
    spma_req_addr,
    spmb_req_valid,
    spmb_req_ready,
    spmb_req_addr,
    rd_valid_last,
    rd_tag_last,
    rd_hyp_word,
    rd_acc,
    rd_acc_j,
    feeding,
    rq_busy,
    rq_pending,
    rd_outstanding,
    fault_claim,
    claims_clear,
    stats_write,
    stats_ok,
    commit_room,
    all_done
);

  `include "bw_defs.vh"
  `include "bw_fp.vh"
  `include "bw_vec.vh"

  localparam JW = BW_VEC_JW;
  localparam SLOTS = BW_VEC_SLOTS;
  localparam NC = BW_VEC_CONTEXTS;
  localparam CB = $clog2(BW_VEC_CONTEXTS);
  localparam WQ_CW = $clog2(BW_VEC_WQ_DEPTH + 1);
  localparam CQ_CW = $clog2(BW_VEC_CQ_DEPTH + 1);
  localparam RD = BW_SPM_RD_LAT;

  input wire clk;
  input wire rst_n;
  input wire start;  // decode cycle of an operation
  input wire run;
  input wire aborting;
  input wire [3:0] func;
  input wire fmt32;
  input wire pair;
  input wire seqf;
  input wire [4:0] cw;
  input wire [12:0] pixels;
  input wire [2:0] dwords;
  input wire [BW_SPM_AW-1:0] ra_base;
  input wire [BW_SPM_AW-1:0] ra_limit;
  input wire [BW_SPM_AW-1:0] ra_limit_b;
  input wire [BW_SPM_AW-1:0] rb_base;
  input wire [BW_SPM_AW-1:0] rb_limit;
  input wire [BW_SPM_AW-1:0] rb_limit_b;
  input wire [BW_SPM_AW-1:0] w_base;
  input wire [BW_SPM_AW-1:0] w_limit;
  input wire [BW_SPM_AW-1:0] w_limit_b;
  input wire [WQ_CW-1:0] wq_count;
  input wire [CQ_CW-1:0] cq_count;
  input wire w_release;  // a reserved write entry was pushed
  input wire c_release;
  input wire chain_valid;
  input wire chain_accumulates;
  input wire [CB-1:0] chain_context;
  input wire short_valid;
  input wire [CB-1:0] short_context;
  input wire wb_valid;
  input wire wb_last;
  input wire [CB-1:0] wb_context;
  input wire tree_valid;
  input wire [CB-1:0] tree_context;
  output wire spma_req_valid;
  input wire spma_req_ready;
  output wire [BW_SPM_AW-1:0] spma_req_addr;
  output wire spmb_req_valid;
  input wire spmb_req_ready;
  output wire [BW_SPM_AW-1:0] spmb_req_addr;
  output wire rd_valid_last;
  output wire [BW_VEC_TAG_W-1:0] rd_tag_last;
  output wire [4:0] rd_hyp_word;  // word of the beat BW_INT32_TO_FP32_LAT cycles before the chain
  output wire rd_acc;  // a beat reads an accumulator as data next cycle
  output wire [JW-1:0] rd_acc_j;
  output wire feeding;  // beats between the pick and the chain
  output wire rq_busy;
  output wire rq_pending;
  output wire rd_outstanding;
  output wire fault_claim;
  output wire claims_clear;
  output wire stats_write;
  output wire stats_ok;
  output wire commit_room;
  output wire all_done;

  // QUEUE ROOM
  // Queue room and range faults are taken from the request register a cycle after the beat loads,
  // which keeps the sequencers' decode out of the reservation adders. The room checks count the
  // pending claim.
  reg [7:0] wq_reserved;
  wire wq_claim;
  reg [7:0] cq_reserved;
  wire cq_claim;
  wire [7:0] wq_taken = {{(8 - WQ_CW) {1'b0}}, wq_count} + wq_reserved + {7'd0, wq_claim};
  wire wq_room = (wq_taken + 8'd1) <= BW_VEC_WQ_DEPTH;
  wire [7:0] cq_taken = {{(8 - CQ_CW) {1'b0}}, cq_count} + cq_reserved + {7'd0, cq_claim};
  wire cq_room = (cq_taken + 8'd1) <= BW_VEC_CQ_DEPTH;

  assign claims_clear = (wq_reserved == 8'd0) && !wq_claim;
  assign commit_room  = cq_room;

  // READ REQUEST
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
  wire rq_accumulates = (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_ACC) ||
      (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_MAX);
  wire [JW-1:0] rq_slot = rq_tag[BW_VEC_T_J+:JW];

  assign spma_req_valid = rq_asks[0];
  assign spma_req_addr = rq_addr_a;
  assign spmb_req_valid = rq_asks[1];
  assign spmb_req_addr = rq_addr_b;
  assign rq_busy = rq_valid;

  reg rq_new;  // the beat in the request register was loaded in the last cycle
  assign wq_claim = rq_new && (rq_tag[BW_VEC_T_WOK+:2] != 2'b00);
  assign cq_claim = rq_new && (rq_tag[BW_VEC_C_DST+:4] == BW_VEC_DST_OUTPIX) && seqf;
  assign fault_claim = rq_new && (rq_tag[BW_VEC_T_ZERO] || rq_tag[BW_VEC_T_ZEROB] ||
                                  rq_tag[BW_VEC_T_WFAULT]);
  assign rq_pending = rq_valid && !rq_done;

  // CONTEXTS
  // Group k of an operation runs on context k mod NC, so the contexts write their results in
  // turn, and a context's dependent steps wait for its own beats only.
  reg [2:0] acc_wait[0:SLOTS-1];
  reg [SLOTS-1:0] acc_free;  // acc_wait at or below one
  reg [CB-1:0] oldest;  // context of the oldest group in progress
  reg [CB-1:0] post_turn;  // context whose pixels are written next
  reg params_ok;
  reg [6:0] inflight[0:NC-1];
  wire [NC-1:0] seq_ready;
  wire [NC*BW_VEC_TAG_W-1:0] seq_tag;
  wire [NC-1:0] seq_port;
  wire [NC*BW_SPM_AW-1:0] seq_addr;
  wire [NC-1:0] seq_port_b;
  wire [NC*BW_SPM_AW-1:0] seq_addr_b;
  wire [NC-1:0] seq_writes;
  wire [NC-1:0] seq_commits;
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
  wire group_func = (func == BW_VEC_F_LN) || (func == BW_VEC_F_SOFTMAX) ||
      (func == BW_VEC_F_SUM_C) || (func == BW_VEC_F_MAX_C) || (func == BW_VEC_F_MEAN_C) ||
      (func == BW_VEC_F_EXPECT);
  wire [12:0] group_pixels = pair ? 2 * BW_VEC_GROUP : BW_VEC_GROUP;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_context
      wire [JW-1:0] slot = seq_slot[c*JW+:JW];
      wire hold = (seq_outpix[c] && (post_turn != c)) || ((c != 0) && !params_ok);

      assign seq_enable[c] = (c == 0) || (group_func && (pixels > c * group_pixels));

      bw_vec_seq #(
          .CONTEXT(c)
      ) u_seq (
          .clk(clk),
          .rst_n(rst_n),
          .start(start),
          .enable(seq_enable[c]),
          .func(func),
          .fmt32(fmt32),
          .pair(pair),
          .seqf(seqf),
          .cw(cw),
          .pixels(pixels),
          .dwords(dwords),
          .ra_base(ra_base),
          .rb_base(rb_base),
          .w_base(w_base),
          .ra_limit(ra_limit),
          .ra_limit_b(ra_limit_b),
          .rb_limit(rb_limit),
          .rb_limit_b(rb_limit_b),
          .w_limit(w_limit),
          .w_limit_b(w_limit_b),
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
          .beat_writes(seq_writes[c]),
          .beat_commits(seq_commits[c]),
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
          (!(rq_valid && rq_accumulates && (rq_slot == slot)) && acc_free[slot]);
      assign candidate[c] = run && seq_ready[c] && acc_clear && (!seq_writes[c] || wq_room) &&
          (!seq_commits[c] || cq_room);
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

  // The abort input stays out of the pick, which only the registered run state gates. A beat
  // picked in the cycle of an abort makes its reads, which the abort waits for, and never enters
  // the chain.
  assign load_beat = rq_free && (candidate != {NC{1'b0}});
  assign stats_write = run && seq_stats[0] && (wq_taken < BW_VEC_WQ_DEPTH);
  assign stats_ok = seq_w_ok[0];
  assign all_done = &seq_done;

  // READ DELAY LINE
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

  assign rd_valid_last = rd_valid[RD-1];
  assign rd_tag_last = rd_tag[RD-1];
  assign rd_hyp_word = rd_tag[RD-1-BW_INT32_TO_FP32_LAT][BW_VEC_T_S+:5];
  assign rd_acc = rd_valid[RD-2] && (rd_tag[RD-2][BW_VEC_C_SRC+:3] == BW_VEC_SRC_ACC);
  assign rd_acc_j = rd_tag[RD-2][BW_VEC_T_J+:JW];
  assign rd_outstanding = (rd_port_a != {RD{1'b0}}) || (rd_port_b != {RD{1'b0}});
  assign feeding = rq_valid || (|rd_valid);

  // ACCUMULATOR SPACING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < SLOTS; i = i + 1) acc_wait[i] <= 3'd0;
      acc_free <= {SLOTS{1'b1}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (rq_done && rq_accumulates && (rq_slot == i[JW-1:0])) begin
          acc_wait[i] <= BW_VEC_ACC_SPACING - 1;
          acc_free[i] <= ((BW_VEC_ACC_SPACING - 1) <= 1);
        end else if (acc_wait[i] != 3'd0) begin
          acc_wait[i] <= acc_wait[i] - 3'd1;
          acc_free[i] <= (acc_wait[i] <= 3'd2);
        end
      end
    end
  end

  // Beats of a context that leave the pipeline this cycle: results other than sums at the end of
  // the chain or its short path, sums that are not last at write-back, and finished sums at the
  // end of the tree.
  function [6:0] finished(input [CB-1:0] owner);
    finished = {6'd0, chain_valid && !chain_accumulates && (chain_context == owner)} +
        {6'd0, short_valid && (short_context == owner)} +
        {6'd0, wb_valid && !wb_last && (wb_context == owner)} +
        {6'd0, tree_valid && (tree_context == owner)};
  endfunction

  // ISSUE STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid <= 1'b0;
      rq_port <= 2'b00;
      rq_taken <= 2'b00;
      rq_addr_a <= {BW_SPM_AW{1'b0}};
      rq_addr_b <= {BW_SPM_AW{1'b0}};
      wq_reserved <= 8'd0;
      cq_reserved <= 8'd0;
      rq_new <= 1'b0;
      oldest <= {CB{1'b0}};
      post_turn <= {CB{1'b0}};
      params_ok <= 1'b0;
      for (i = 0; i < NC; i = i + 1) inflight[i] <= 7'd0;
    end else begin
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
        rq_tag <= seq_tag[pick*BW_VEC_TAG_W+:BW_VEC_TAG_W];
        if (seq_group_end[pick] && (pick == oldest)) oldest <= oldest + 1'b1;
        if (seq_outpix_end[pick]) post_turn <= pick + 1'b1;
      end

      rq_new <= load_beat;
      wq_reserved <= wq_reserved + {7'd0, wq_claim} - {7'd0, w_release};
      cq_reserved <= cq_reserved + {7'd0, cq_claim} - {7'd0, c_release};
      for (i = 0; i < NC; i = i + 1)
      inflight[i] <= inflight[i] + {6'd0, seq_issue[i]} - finished(i[CB-1:0]);
      if (seq_params_done[0] && run) params_ok <= 1'b1;

      if (start) begin
        post_turn <= {CB{1'b0}};
        oldest <= {CB{1'b0}};
        params_ok <= (func != BW_VEC_F_LN);
      end

      if (aborting) begin
        wq_reserved <= 8'd0;
        cq_reserved <= 8'd0;
        rq_new <= 1'b0;
        for (i = 0; i < NC; i = i + 1) inflight[i] <= 7'd0;
      end
    end
  end

endmodule
