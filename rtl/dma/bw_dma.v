// DMA engine and the block's only AXI master.
module bw_dma (
    input  clk,
    input  rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  abort,  // name fixed by the unit port list
    /* verilator lint_on SYMRSVDWORD */
    output idle,

    input op_valid,
    output op_ready,
    input [255:0] op_desc,
    input [2:0] op_tag,
    input op_skip,

    output ret_valid,
    output [2:0] ret_tag,
    output [4:0] ret_fault,

    output [5:0] axi_awid,
    output [39:0] axi_awaddr,
    output [7:0] axi_awlen,
    output [2:0] axi_awsize,
    output [1:0] axi_awburst,
    output [3:0] axi_awcache,
    output [2:0] axi_awprot,
    output axi_awvalid,
    input axi_awready,
    output [255:0] axi_wdata,
    output [31:0] axi_wstrb,
    output axi_wlast,
    output axi_wvalid,
    input axi_wready,
    input [5:0] axi_bid,
    input [1:0] axi_bresp,
    input axi_bvalid,
    output axi_bready,
    output [5:0] axi_arid,
    output [39:0] axi_araddr,
    output [7:0] axi_arlen,
    output [2:0] axi_arsize,
    output [1:0] axi_arburst,
    output [3:0] axi_arcache,
    output [2:0] axi_arprot,
    output axi_arvalid,
    input axi_arready,
    input [5:0] axi_rid,
    input [255:0] axi_rdata,
    input [1:0] axi_rresp,
    input axi_rlast,
    input axi_rvalid,
    output axi_rready,

    input fetch_req_valid,
    output fetch_req_ready,
    input [39:0] fetch_req_addr,
    input [4:0] fetch_req_beats,
    output fetch_rsp_valid,
    input fetch_rsp_ready,
    output [255:0] fetch_rsp_data,
    output [1:0] fetch_rsp_resp,
    output fetch_rsp_last,

    input fill_req_valid,
    output fill_req_ready,
    input [39:0] fill_req_addr,
    input [12:0] fill_req_spm,
    output fill_done_valid,
    output [1:0] fill_done_resp,

    input wr_aw_valid,
    output wr_aw_ready,
    input [39:0] wr_aw_addr,
    input [3:0] wr_aw_len,
    input wr_w_valid,
    output wr_w_ready,
    input [255:0] wr_w_data,
    input [31:0] wr_w_strb,
    input wr_w_last,
    output wr_b_valid,
    output [1:0] wr_b_resp,

    output hyp_wr_valid,
    output [8:0] hyp_wr_addr,
    output [255:0] hyp_wr_data,

    output spm_req_valid,
    input spm_req_ready,
    output spm_req_write,
    output [12:0] spm_req_addr,
    output [511:0] spm_req_wdata,
    output [63:0] spm_req_wstrb,
    input spm_rsp_valid,
    input [511:0] spm_rsp_data,

    output perf_rd_beat,
    output perf_wr_beat
);

  // The shared include files define more names than this unit uses.
  `include "bw_defs.vh"
  `include "bw_dma.vh"

  localparam OPS = 8;
  localparam STREAMS = 4;
  localparam CLIENTS = STREAMS + 2;  // fetch, fill and one load engine per stream

  integer t;
  integer k;
  integer n;
  genvar e;

  // ISSUE
  wire is_store = (op_desc[BW_I_OPC+:BW_OPC_W] == BW_OPC_DMA_STORE);
  wire [1:0] op_stream = op_desc[BW_DMA_STREAM+:2];
  wire [STREAMS-1:0] ld_queue_ready;
  wire st_queue_ready;
  reg [3:0] stream_count[0:STREAMS-1];
  wire stream_room = (stream_count[op_stream] < OPS);
  wire queue_room = op_skip || (is_store ? st_queue_ready : ld_queue_ready[op_stream]);

  reg alive;  // low in reset so no operation is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  assign op_ready = alive && !abort && stream_room && queue_room;
  wire issue = op_valid && op_ready;

  wire st_op_valid;
  wire st_op_ready;
  wire [258:0] st_op;

  bw_fifo #(
      .W(259),
      .DEPTH(2)
  ) u_st_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue && !op_skip && is_store),
      .in_ready(st_queue_ready),
      .in_data({op_tag, op_desc}),
      .out_valid(st_op_valid),
      .out_ready(st_op_ready || abort),
      .out_data(st_op),
      .count()
  );

  // LOAD ENGINES
  // Each stream has its own queue and engine, so a long load holds back only
  // the loads of its own stream.
  wire [STREAMS-1:0] ld_op_valid;
  wire [STREAMS-1:0] ld_op_ready;
  wire [259*STREAMS-1:0] ld_op;
  wire [STREAMS-1:0] ld_ar_valid;
  wire [STREAMS-1:0] ld_ar_ready;
  wire [40*STREAMS-1:0] ld_ar_addr;
  wire [5*STREAMS-1:0] ld_ar_beats;
  wire [STREAMS-1:0] ld_beat_valid;
  wire [STREAMS-1:0] ld_beat_ready;
  wire [256*STREAMS-1:0] ld_beat_data;
  wire [2*STREAMS-1:0] ld_beat_resp;
  wire [STREAMS-1:0] ld_word_valid;
  wire [STREAMS-1:0] ld_word_ready;
  wire [13*STREAMS-1:0] ld_word_addr;
  wire [512*STREAMS-1:0] ld_word_data;
  wire [64*STREAMS-1:0] ld_word_strb;
  wire [STREAMS-1:0] ld_word_table;
  wire [STREAMS-1:0] ld_word_drop;
  wire [3*STREAMS-1:0] ld_word_tag;
  wire [STREAMS-1:0] ld_word_last;
  wire [STREAMS-1:0] ld_fault_valid;
  wire [3*STREAMS-1:0] ld_fault_tag;
  wire [5*STREAMS-1:0] ld_fault_bits;
  wire [STREAMS-1:0] ld_idle;

  generate
    for (e = 0; e < STREAMS; e = e + 1) begin : g_ld
      bw_fifo #(
          .W(259),
          .DEPTH(2)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(issue && !op_skip && !is_store && op_stream == e),
          .in_ready(ld_queue_ready[e]),
          .in_data({op_tag, op_desc}),
          .out_valid(ld_op_valid[e]),
          .out_ready(ld_op_ready[e] || abort),
          .out_data(ld_op[259*e+:259]),
          .count()
      );

      bw_dma_ld u_ld (
          .clk(clk),
          .rst_n(rst_n),
          .abort(abort),
          .op_valid(ld_op_valid[e] && !abort),
          .op_ready(ld_op_ready[e]),
          .op_tag(ld_op[259*e+256+:3]),
          .op_desc(ld_op[259*e+:256]),
          .ar_valid(ld_ar_valid[e]),
          .ar_ready(ld_ar_ready[e]),
          .ar_addr(ld_ar_addr[40*e+:40]),
          .ar_beats(ld_ar_beats[5*e+:5]),
          .beat_valid(ld_beat_valid[e]),
          .beat_ready(ld_beat_ready[e]),
          .beat_data(ld_beat_data[256*e+:256]),
          .beat_resp(ld_beat_resp[2*e+:2]),
          .word_valid(ld_word_valid[e]),
          .word_ready(ld_word_ready[e]),
          .word_addr(ld_word_addr[13*e+:13]),
          .word_data(ld_word_data[512*e+:512]),
          .word_strb(ld_word_strb[64*e+:64]),
          .word_table(ld_word_table[e]),
          .word_drop(ld_word_drop[e]),
          .word_tag(ld_word_tag[3*e+:3]),
          .word_last(ld_word_last[e]),
          .fault_valid(ld_fault_valid[e]),
          .fault_tag(ld_fault_tag[3*e+:3]),
          .fault_bits(ld_fault_bits[5*e+:5]),
          .idle(ld_idle[e])
      );
    end
  endgenerate

  // STORE ENGINE
  wire st_aw_valid;
  wire st_aw_ready;
  wire [39:0] st_aw_addr;
  wire [4:0] st_aw_beats;
  wire [2:0] st_aw_tag;
  wire st_aw_last;
  wire st_w_valid;
  wire st_w_ready;
  wire [255:0] st_w_data;
  wire [31:0] st_w_strb;
  wire st_w_last;
  wire st_rd_valid;
  wire st_rd_ready;
  wire [12:0] st_rd_addr;
  wire [1:0] st_fault_valid;
  wire [5:0] st_fault_tag;
  wire st_idle;

  bw_dma_st u_st (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .op_valid(st_op_valid && !abort),
      .op_ready(st_op_ready),
      .op_tag(st_op[258:256]),
      .op_desc(st_op[255:0]),
      .aw_valid(st_aw_valid),
      .aw_ready(st_aw_ready),
      .aw_addr(st_aw_addr),
      .aw_beats(st_aw_beats),
      .aw_tag(st_aw_tag),
      .aw_last(st_aw_last),
      .w_valid(st_w_valid),
      .w_ready(st_w_ready),
      .w_data(st_w_data),
      .w_strb(st_w_strb),
      .w_last(st_w_last),
      .rd_valid(st_rd_valid),
      .rd_ready(st_rd_ready),
      .rd_addr(st_rd_addr),
      .rsp_valid(spm_rsp_valid),
      .rsp_data(spm_rsp_data),
      .fault_valid(st_fault_valid),
      .fault_tag(st_fault_tag),
      .idle(st_idle)
  );

  // READ SLOTS
  wire [CLIENTS-1:0] rob_req_valid;
  wire [CLIENTS-1:0] rob_req_ready;
  wire [CLIENTS-1:0] rob_out_valid;
  wire [CLIENTS-1:0] rob_out_ready;
  wire [256*CLIENTS-1:0] rob_out_data;
  wire [2*CLIENTS-1:0] rob_out_resp;
  wire [CLIENTS-1:0] rob_out_last;
  wire rob_idle;
  wire fill_info_ready;

  assign rob_req_valid = {ld_ar_valid, fill_req_valid && fill_info_ready, fetch_req_valid};
  assign fetch_req_ready = rob_req_ready[0];
  assign fill_req_ready = rob_req_ready[1];
  assign ld_ar_ready = rob_req_ready[CLIENTS-1:2];

  bw_dma_rob #(
      .CLIENTS(CLIENTS)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rob_req_valid),
      .req_ready(rob_req_ready),
      .req_addr({ld_ar_addr, fill_req_addr, fetch_req_addr}),
      .req_beats({ld_ar_beats, 5'd16, fetch_req_beats}),
      .ar_id(axi_arid),
      .ar_addr(axi_araddr),
      .ar_len(axi_arlen),
      .ar_valid(axi_arvalid),
      .ar_ready(axi_arready),
      .r_id(axi_rid),
      .r_data(axi_rdata),
      .r_resp(axi_rresp),
      .r_valid(axi_rvalid),
      .r_ready(axi_rready),
      .out_valid(rob_out_valid),
      .out_ready(rob_out_ready),
      .out_data(rob_out_data),
      .out_resp(rob_out_resp),
      .out_last(rob_out_last),
      .idle(rob_idle)
  );

  assign axi_arsize = 3'd5;
  assign axi_arburst = 2'b01;
  assign axi_arcache = 4'b0011;
  assign axi_arprot = 3'b000;

  // FETCH RESPONSES
  assign fetch_rsp_valid = rob_out_valid[0];
  assign rob_out_ready[0] = fetch_rsp_ready;
  assign fetch_rsp_data = rob_out_data[255:0];
  assign fetch_rsp_resp = rob_out_resp[1:0];
  assign fetch_rsp_last = rob_out_last[0];

  // LOAD BEATS
  assign ld_beat_valid = rob_out_valid[CLIENTS-1:2];
  assign rob_out_ready[CLIENTS-1:2] = ld_beat_ready;
  assign ld_beat_data = rob_out_data[256*CLIENTS-1:512];
  assign ld_beat_resp = rob_out_resp[2*CLIENTS-1:4];

  // SCRATCHPAD LANE
  wire lane_idle;
  wire lane_done;
  wire [2:0] lane_done_tag;
  wire table_done;
  wire [2:0] table_done_tag;

  bw_dma_lane #(
      .STREAMS(STREAMS)
  ) u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .fill_req_valid(fill_req_valid),
      .fill_req_ready(fill_req_ready),
      .fill_req_spm(fill_req_spm),
      .fill_info_ready(fill_info_ready),
      .fill_beat_valid(rob_out_valid[1]),
      .fill_beat_ready(rob_out_ready[1]),
      .fill_beat_data(rob_out_data[511:256]),
      .fill_beat_resp(rob_out_resp[3:2]),
      .fill_done_valid(fill_done_valid),
      .fill_done_resp(fill_done_resp),
      .ld_word_valid(ld_word_valid),
      .ld_word_ready(ld_word_ready),
      .ld_word_addr(ld_word_addr),
      .ld_word_data(ld_word_data),
      .ld_word_strb(ld_word_strb),
      .ld_word_table(ld_word_table),
      .ld_word_drop(ld_word_drop),
      .ld_word_tag(ld_word_tag),
      .ld_word_last(ld_word_last),
      .st_rd_valid(st_rd_valid),
      .st_rd_ready(st_rd_ready),
      .st_rd_addr(st_rd_addr),
      .hyp_wr_valid(hyp_wr_valid),
      .hyp_wr_addr(hyp_wr_addr),
      .hyp_wr_data(hyp_wr_data),
      .spm_req_valid(spm_req_valid),
      .spm_req_ready(spm_req_ready),
      .spm_req_write(spm_req_write),
      .spm_req_addr(spm_req_addr),
      .spm_req_wdata(spm_req_wdata),
      .spm_req_wstrb(spm_req_wstrb),
      .table_done(table_done),
      .table_done_tag(table_done_tag),
      .lane_done(lane_done),
      .lane_done_tag(lane_done_tag),
      .idle(lane_idle)
  );

  // AW ARBITRATION
  reg aw_valid_q;
  reg aw_rec_q;
  reg [5:0] aw_id_q;
  reg [39:0] aw_addr_q;
  reg [7:0] aw_len_q;
  reg aw_turn;
  reg [3:0] writes_out;
  wire aw_room = (writes_out < BW_DMA_WR_MAX);
  wire order_ready;
  wire bq_ready;
  wire aw_free = !aw_valid_q || axi_awready;
  wire pick_rec = wr_aw_valid && (aw_turn || !st_aw_valid);
  wire aw_load = aw_free && aw_room && order_ready && bq_ready && (st_aw_valid || wr_aw_valid);
  wire aw_sent = aw_valid_q && axi_awready;
  wire b_take = axi_bvalid && axi_bready;

  assign st_aw_ready = aw_load && !pick_rec;
  assign wr_aw_ready = aw_load && pick_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_turn <= 1'b0;
      writes_out <= 4'd0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_turn <= !pick_rec;
      end else if (axi_awready) begin
        aw_valid_q <= 1'b0;
      end
      writes_out <= writes_out + {3'd0, aw_load} - {3'd0, b_take};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_rec_q  <= pick_rec;
      aw_id_q   <= pick_rec ? BW_DMA_ID_REC : BW_DMA_ID_STORE;
      aw_addr_q <= pick_rec ? wr_aw_addr : st_aw_addr;
      aw_len_q  <= pick_rec ? {4'd0, wr_aw_len} : {3'd0, st_aw_beats - 1'b1};
    end
  end

  assign axi_awvalid = aw_valid_q;
  assign axi_awid = aw_id_q;
  assign axi_awaddr = aw_addr_q;
  assign axi_awlen = aw_len_q;
  assign axi_awsize = 3'd5;
  assign axi_awburst = 2'b01;
  assign axi_awcache = 4'b0011;
  assign axi_awprot = 3'b000;

  // W ORDER
  // Data follows the address handshake, so no beat reaches the fabric before its burst.
  wire order_valid;
  wire order_rec;
  wire w_take = axi_wvalid && axi_wready;

  bw_fifo #(
      .W(1),
      .DEPTH(BW_DMA_WR_MAX)
  ) u_w_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_sent),
      .in_ready(order_ready),
      .in_data(aw_rec_q),
      .out_valid(order_valid),
      .out_ready(w_take && axi_wlast),
      .out_data(order_rec),
      .count()
  );

  assign axi_wvalid = order_valid && (order_rec ? wr_w_valid : st_w_valid);
  assign axi_wdata  = order_rec ? wr_w_data : st_w_data;
  assign axi_wstrb  = order_rec ? wr_w_strb : st_w_strb;
  assign axi_wlast  = order_rec ? wr_w_last : st_w_last;
  assign wr_w_ready = order_valid && order_rec && axi_wready;
  assign st_w_ready = order_valid && !order_rec && axi_wready;

  // B RESPONSES
  reg b_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_ready_q <= 1'b0;
    else b_ready_q <= 1'b1;
  end
  assign axi_bready = b_ready_q;

  wire bq_valid;
  wire [3:0] bq_head;
  wire b_store = b_take && (axi_bid == BW_DMA_ID_STORE);

  bw_fifo #(
      .W(4),
      .DEPTH(BW_DMA_WR_MAX)
  ) u_b_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_load && !pick_rec),
      .in_ready(bq_ready),
      .in_data({st_aw_last, st_aw_tag}),
      .out_valid(bq_valid),
      .out_ready(b_store),
      .out_data(bq_head),
      .count()
  );

  assign wr_b_valid = b_take && (axi_bid == BW_DMA_ID_REC);
  assign wr_b_resp  = axi_bresp;

  // OPERATION STATE
  reg [OPS-1:0] done;
  reg [BW_FAULT_W-1:0] fault[0:OPS-1];
  wire b_bad = b_store && bq_valid && axi_bresp[1];

  wire [STREAMS-1:0] ld_done = ld_word_valid & ld_word_ready & ld_word_last & ld_word_drop;

  reg [OPS-1:0] ld_done_tag;
  reg [BW_FAULT_W-1:0] ld_fault_of[0:OPS-1];
  always @(*) begin
    for (t = 0; t < OPS; t = t + 1) begin
      ld_done_tag[t] = 1'b0;
      ld_fault_of[t] = {BW_FAULT_W{1'b0}};
      for (k = 0; k < STREAMS; k = k + 1) begin
        if (ld_done[k] && ld_word_tag[3*k+:3] == t[2:0]) ld_done_tag[t] = 1'b1;
        if (ld_fault_valid[k] && ld_fault_tag[3*k+:3] == t[2:0])
          ld_fault_of[t] = ld_fault_of[t] | ld_fault_bits[5*k+:5];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done <= {OPS{1'b0}};
      for (t = 0; t < OPS; t = t + 1) fault[t] <= {BW_FAULT_W{1'b0}};
    end else begin
      for (t = 0; t < OPS; t = t + 1) begin
        if (issue && op_tag == t[2:0]) begin
          done[t]  <= op_skip;
          fault[t] <= {BW_FAULT_W{1'b0}};
        end else begin
          if (ld_done_tag[t] || (lane_done && lane_done_tag == t[2:0]) ||
              (table_done && table_done_tag == t[2:0]) ||
              (b_store && bq_valid && bq_head[3] && bq_head[2:0] == t[2:0]))
            done[t] <= 1'b1;
          fault[t] <= fault[t] | ld_fault_of[t] |
              (((st_fault_valid[0] && st_fault_tag[2:0] == t[2:0]) ||
                (st_fault_valid[1] && st_fault_tag[5:3] == t[2:0])) ? 5'b00010 : 5'd0) |
              ((b_bad && bq_head[2:0] == t[2:0]) ? {!axi_bresp[0], axi_bresp[0], 3'd0} : 5'd0);
        end
      end
    end
  end

  // RETIRE IN ORDER PER STREAM
  reg [2:0] stream_tags[0:STREAMS-1][0:OPS-1];
  reg [2:0] stream_wr[0:STREAMS-1];
  reg [2:0] stream_rd[0:STREAMS-1];
  reg [STREAMS-1:0] head_done;
  reg [2:0] head_tag[0:STREAMS-1];
  always @(*) begin
    for (k = 0; k < STREAMS; k = k + 1) begin
      head_tag[k]  = stream_tags[k][stream_rd[k]];
      head_done[k] = (stream_count[k] != 4'd0) && done[head_tag[k]];
    end
  end

  reg [1:0] ret_pick;
  reg ret_any;
  always @(*) begin
    ret_pick = 2'd0;
    ret_any  = 1'b0;
    for (n = STREAMS - 1; n >= 0; n = n - 1) begin
      if (head_done[n]) begin
        ret_pick = n[1:0];
        ret_any  = 1'b1;
      end
    end
  end
  wire retire = ret_any && !abort;

  reg ret_valid_q;
  reg [2:0] ret_tag_q;
  reg [4:0] ret_fault_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      for (k = 0; k < STREAMS; k = k + 1) begin
        stream_wr[k] <= 3'd0;
        stream_rd[k] <= 3'd0;
        stream_count[k] <= 4'd0;
      end
    end else begin
      ret_valid_q <= retire;
      for (k = 0; k < STREAMS; k = k + 1) begin
        if (abort) begin
          stream_wr[k] <= 3'd0;
          stream_rd[k] <= 3'd0;
          stream_count[k] <= 4'd0;
        end else begin
          if (issue && op_stream == k[1:0]) stream_wr[k] <= stream_wr[k] + 1'b1;
          if (retire && ret_pick == k[1:0]) stream_rd[k] <= stream_rd[k] + 1'b1;
          stream_count[k] <= stream_count[k] + {3'd0, issue && op_stream == k[1:0]} -
              {3'd0, retire && ret_pick == k[1:0]};
        end
      end
    end
  end

  always @(posedge clk) begin
    if (issue) stream_tags[op_stream][stream_wr[op_stream]] <= op_tag;
    if (retire) begin
      ret_tag_q   <= head_tag[ret_pick];
      ret_fault_q <= fault[head_tag[ret_pick]];
    end
  end

  assign ret_valid = ret_valid_q;
  assign ret_tag = ret_tag_q;
  assign ret_fault = ret_fault_q;

  // IDLE AND COUNTERS
  assign idle = (&ld_idle) && st_idle && rob_idle && !(|ld_op_valid) && !st_op_valid && lane_idle &&
      !aw_valid_q && (writes_out == 4'd0) && !order_valid;

  assign perf_rd_beat = axi_rvalid && axi_rready;
  assign perf_wr_beat = w_take;

  wire unused = axi_rlast | (|rob_out_last[CLIENTS-1:1]);

endmodule
