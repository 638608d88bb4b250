// Result and commit queues of the vector unit, with the write lane and the commit port.
/* verilator lint_off PINCONNECTEMPTY */  // the queues are pushed on reserved room, without a ready
module bw_vec_out #(
    parameter SEQ_W = 17,
    parameter AW = 13,
    parameter WQ_DEPTH = 64,
    parameter WQ_CW = 7,
    parameter CQ_DEPTH = 32,
    parameter CQ_CW = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             dropping,        // abort: queued writes are dropped
    input  wire             clear,           // start of an operation
    input  wire             pair,
    input  wire [      4:0] cw,
    input  wire             fmt32,
    input  wire             seqf,
    input  wire [SEQ_W-1:0] seq,
    input  wire             chain_valid,
    input  wire [      3:0] o_dst,
    input  wire [     12:0] o_p,
    input  wire [      1:0] o_wok,
    input  wire             o_pair,
    input  wire             o_flush,
    input  wire [   AW-1:0] o_waddr,
    input  wire [   1023:0] chain_y,
    input  wire             stats_write,
    input  wire             stats_ok,
    input  wire [   AW-1:0] stats_addr,
    input  wire [     95:0] stats,
    input  wire             null_push,
    input  wire [     12:0] null_index,
    output reg              wq_push,
    output wire [WQ_CW-1:0] wq_count,
    output wire             wq_busy,         // queued or on the lane
    output wire [CQ_CW-1:0] cq_count,
    output wire             cq_busy,
    output wire             commit_valid,
    input  wire             commit_ready,
    output wire [SEQ_W-1:0] commit_seq,
    output wire [     31:0] commit_depth,
    output wire             commit_null,
    output wire             spmw_req_valid,
    input  wire             spmw_req_ready,
    output wire             spmw_req_write,
    output wire [   AW-1:0] spmw_req_addr,
    output wire [    511:0] spmw_req_wdata,
    output wire [     63:0] spmw_req_wstrb
);

  `include "bw_fp.vh"
  `include "bw_vec.vh"

  localparam WQ_W = 2 + AW + 64 + 1024;  // {second, first, address, strobes, data}
  localparam CQ_W = 2 + SEQ_W + 64;  // {pair, null, sequence, two depths}

  // QUEUES
  wire wq_out_valid;
  wire [WQ_W-1:0] wq_out_data;
  reg [WQ_W-1:0] wq_push_data;
  wire cq_out_valid;
  wire [CQ_W-1:0] cq_out_data;
  reg cq_push;
  reg [CQ_W-1:0] cq_push_data;
  wire cq_pop;
  wire wl_load;
  wire wq_pop = wq_out_valid && (dropping || wl_load);

  bw_fifo #(
      .W(WQ_W),
      .DEPTH(WQ_DEPTH)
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
      .DEPTH(CQ_DEPTH)
  ) u_commit_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cq_push),
      .in_ready(),
      .in_data(cq_push_data),
      .out_valid(cq_out_valid),
      .out_ready(cq_pop),
      .out_data(cq_out_data),
      .count(cq_count)
  );

  // COMMIT PORT
  // An entry holds one commit, or the commits of a pixel pair, which leave one after the other.
  reg cq_second;
  wire cq_two = cq_out_data[CQ_W-1];
  wire [SEQ_W-1:0] cq_seq = cq_out_data[64+:SEQ_W];

  assign cq_busy = cq_out_valid;
  assign cq_pop = cq_out_valid && commit_ready && (!cq_two || cq_second);
  assign commit_valid = cq_out_valid;
  assign commit_null = cq_out_data[CQ_W-2];
  assign commit_seq = cq_seq + {{(SEQ_W - 1) {1'b0}}, cq_second};
  assign commit_depth = cq_second ? cq_out_data[63:32] : cq_out_data[31:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cq_second <= 1'b0;
    else if (cq_out_valid && commit_ready) cq_second <= cq_two && !cq_second;
  end

  // WRITE LANE
  reg wl_valid;
  reg wl_more;  // the second word of the entry follows
  reg [AW-1:0] wl_addr;
  reg [AW-1:0] wl_addr_b;
  reg [63:0] wl_strb;
  reg [511:0] wl_data;
  reg [511:0] wl_data_b;
  wire wl_done = wl_valid && spmw_req_ready;
  wire e_second = wq_out_data[WQ_W-1];
  wire e_first = wq_out_data[WQ_W-2];
  wire [AW-1:0] e_addr = wq_out_data[1024+64+:AW];
  wire [AW-1:0] e_step = pair ? {{(AW - 5) {1'b0}}, cw} : 1;

  assign wq_busy = wq_out_valid || wl_valid;
  assign wl_load = wq_out_valid && !dropping && (!wl_valid || (wl_done && !wl_more));
  assign spmw_req_valid = wl_valid;
  assign spmw_req_write = 1'b1;
  assign spmw_req_addr = wl_addr;
  assign spmw_req_wdata = wl_data;
  assign spmw_req_wstrb = wl_strb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wl_valid <= 1'b0;
      wl_more  <= 1'b0;
      wl_addr  <= {AW{1'b0}};
    end else if (wl_load) begin
      wl_valid <= 1'b1;
      wl_more  <= e_first && e_second;
      wl_addr  <= e_first ? e_addr : e_addr + e_step;
    end else if (wl_done) begin
      wl_valid <= wl_more && !dropping;
      wl_more  <= 1'b0;
      wl_addr  <= wl_addr_b;
    end
  end

  always @(posedge clk) begin
    if (wl_load) begin
      wl_addr_b <= e_addr + e_step;
      wl_strb   <= e_first ? wq_out_data[1024+:64] : {64{1'b1}};
      wl_data   <= e_first ? wq_out_data[511:0] : wq_out_data[1023:512];
      wl_data_b <= wq_out_data[1023:512];
    end else if (wl_done) begin
      wl_strb <= {64{1'b1}};
      wl_data <= wl_data_b;
    end
  end

  // RESULT WORDS
  // Per-pixel results gather in one word, written when its last lane or the operation's last
  // pixel arrives.
  reg [511:0] out_word;
  reg [15:0] out_mask;
  wire [511:0] narrowed;
  wire [3:0] o_lane = o_p[3:0];
  wire [3:0] o_lane_b = o_p[3:0] + 4'd1;
  wire o_outpix = chain_valid && (o_dst == BW_VEC_DST_OUTPIX);
  reg [511:0] pix_word;
  reg [63:0] pix_strb;
  integer i;

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_narrow
      bw_fp32_to_fp16 u_narrow (
          .a(chain_y[l*32+:32]),
          .y(narrowed[l*16+:16])
      );
    end
  endgenerate

  always @(*) begin
    pix_word = out_word;
    pix_word[o_lane*32+:32] = chain_y[31:0];
    if (o_pair) pix_word[o_lane_b*32+:32] = chain_y[543:512];
    for (i = 0; i < 16; i = i + 1)
    pix_strb[i*4+:4] = {4{out_mask[i] || (o_lane == i[3:0]) || (o_pair && (o_lane_b == i[3:0]))}};
  end

  always @(*) begin
    wq_push = 1'b0;
    wq_push_data = {
      o_wok,
      o_waddr,
      {64{1'b1}},
      chain_y[1023:512],
      (fmt32 || (o_dst == BW_VEC_DST_WR2)) ? chain_y[511:0] : narrowed
    };
    cq_push = 1'b0;
    cq_push_data = {
      o_pair, 1'b0, seq + {{(SEQ_W - 13) {1'b0}}, o_p}, chain_y[543:512], chain_y[31:0]
    };
    if (chain_valid) begin
      case (o_dst)
        BW_VEC_DST_WR, BW_VEC_DST_WR2: wq_push = (o_wok != 2'b00);
        BW_VEC_DST_OUTPIX: begin
          wq_push = o_flush && o_wok[0];
          wq_push_data = {2'b01, o_waddr, pix_strb, 512'd0, pix_word};
        end
        default: ;
      endcase
    end else if (stats_write) begin
      wq_push = stats_ok;
      wq_push_data = {2'b01, stats_addr, {64{1'b1}}, 512'd0, 416'd0, stats};
    end
    if (o_outpix && seqf) cq_push = 1'b1;
    if (null_push) begin
      cq_push = 1'b1;
      cq_push_data = {2'b01, seq + {{(SEQ_W - 13) {1'b0}}, null_index}, 64'd0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_mask <= 16'd0;
    else begin
      if (o_outpix) begin
        if (o_flush) out_mask <= 16'd0;
        else begin
          out_mask[o_lane] <= 1'b1;
          if (o_pair) out_mask[o_lane_b] <= 1'b1;
        end
      end
      if (clear) out_mask <= 16'd0;
    end
  end

  always @(posedge clk) begin
    if (o_outpix) out_word <= pix_word;
  end

endmodule
