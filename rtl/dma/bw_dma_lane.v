// DMA scratchpad lane: fill words, table writes and the lane arbiter.
module bw_dma_lane #(
    parameter STREAMS = 4
) (
    input clk,
    input rst_n,

    input fill_req_valid,
    input fill_req_ready,
    input [12:0] fill_req_spm,
    output fill_info_ready,
    input fill_beat_valid,
    output fill_beat_ready,
    input [255:0] fill_beat_data,
    input [1:0] fill_beat_resp,
    output fill_done_valid,
    output [1:0] fill_done_resp,

    input [STREAMS-1:0] ld_word_valid,
    output [STREAMS-1:0] ld_word_ready,
    input [13*STREAMS-1:0] ld_word_addr,
    input [512*STREAMS-1:0] ld_word_data,
    input [64*STREAMS-1:0] ld_word_strb,
    input [STREAMS-1:0] ld_word_table,
    input [STREAMS-1:0] ld_word_drop,
    input [3*STREAMS-1:0] ld_word_tag,
    input [STREAMS-1:0] ld_word_last,

    input st_rd_valid,
    output st_rd_ready,
    input [12:0] st_rd_addr,

    output hyp_wr_valid,
    output [8:0] hyp_wr_addr,
    output [255:0] hyp_wr_data,

    output spm_req_valid,
    input spm_req_ready,
    output spm_req_write,
    output [12:0] spm_req_addr,
    output [511:0] spm_req_wdata,
    output [63:0] spm_req_wstrb,

    output table_done,
    output [2:0] table_done_tag,
    output lane_done,
    output [2:0] lane_done_tag,
    output idle
);

  // The shared include files define more names than this unit uses.
  `include "bw_dma.vh"

  localparam [2:0] LANE_FILL = 3'd4;
  localparam [2:0] LANE_STORE = 3'd5;
  localparam LANES = 6;

  integer k;
  integer m;
  genvar e;

  // FILL WORDS
  wire fill_info_valid;
  wire [12:0] fill_info_spm;
  reg fill_half;
  reg [3:0] fill_beat;
  reg [255:0] fill_low;
  reg [1:0] fill_resp;
  reg fill_word_valid;
  reg [511:0] fill_word;
  reg [1:0] fill_word_resp;
  reg [2:0] fill_word_index;
  wire fill_word_take;
  wire fill_word_done;
  wire fill_beat_take = fill_beat_valid && fill_beat_ready;
  wire [1:0] fill_resp_next = ((fill_beat == 4'd0) ? 2'b00 : fill_resp) | fill_beat_resp;

  assign fill_beat_ready = !fill_half || !fill_word_valid || fill_word_take;

  bw_fifo #(
      .W(13),
      .DEPTH(BW_DMA_RD_SLOTS)
  ) u_fill_info (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fill_req_valid && fill_req_ready),
      .in_ready(fill_info_ready),
      .in_data(fill_req_spm),
      .out_valid(fill_info_valid),
      .out_ready(fill_word_take && fill_word_index == 3'd7),
      .out_data(fill_info_spm),
      .count()
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_half <= 1'b0;
      fill_beat <= 4'd0;
      fill_resp <= 2'b00;
      fill_word_valid <= 1'b0;
      fill_word_index <= 3'd0;
    end else begin
      if (fill_beat_take) begin
        fill_half <= !fill_half;
        fill_beat <= fill_beat + 1'b1;
        fill_resp <= fill_resp_next;
      end
      if (fill_beat_take && fill_half) fill_word_valid <= 1'b1;
      else if (fill_word_take) fill_word_valid <= 1'b0;
      if (fill_word_take) fill_word_index <= fill_word_index + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fill_beat_take && !fill_half) fill_low <= fill_beat_data;
    if (fill_beat_take && fill_half) begin
      fill_word <= {fill_beat_data, fill_low};
      fill_word_resp <= fill_resp_next;
    end
  end

  // TABLE WRITES
  reg table_busy;
  reg table_last;
  reg [8:0] table_addr;
  reg [255:0] table_high;
  reg table_hyp_valid;
  reg [8:0] table_hyp_addr;
  reg [255:0] table_hyp_data;
  reg table_done_q;
  reg [2:0] table_done_tag_q;

  // The command processor keeps table loads in order, so normally only one
  // engine offers table words. The lowest such engine is taken.
  reg [1:0] table_pick;
  reg table_any;
  always @(*) begin
    table_pick = 2'd0;
    table_any  = 1'b0;
    for (k = STREAMS - 1; k >= 0; k = k - 1) begin
      if (ld_word_valid[k] && ld_word_table[k]) begin
        table_pick = k[1:0];
        table_any  = 1'b1;
      end
    end
  end
  wire [511:0] table_word = ld_word_data[512*table_pick+:512];
  wire table_wide = ld_word_strb[64*table_pick+32];
  wire table_word_last = ld_word_last[table_pick];
  wire [8:0] table_word_addr = ld_word_addr[13*table_pick+:9];
  wire [2:0] table_word_tag = ld_word_tag[3*table_pick+:3];
  wire table_take = table_any && !table_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_busy <= 1'b0;
      table_hyp_valid <= 1'b0;
      table_done_q <= 1'b0;
    end else begin
      table_busy <= table_take && table_wide;
      table_hyp_valid <= table_take || table_busy;
      table_done_q <= (table_take && !table_wide && table_word_last) || (table_busy && table_last);
    end
  end

  always @(posedge clk) begin
    if (table_take) begin
      table_addr <= table_word_addr + 1'b1;
      table_high <= table_word[511:256];
      table_last <= table_word_last;
      table_done_tag_q <= table_word_tag;
      table_hyp_addr <= table_word_addr;
      table_hyp_data <= table_word[255:0];
    end else if (table_busy) begin
      table_hyp_addr <= table_addr;
      table_hyp_data <= table_high;
    end
  end

  assign hyp_wr_valid = table_hyp_valid;
  assign hyp_wr_addr  = table_hyp_addr;
  assign hyp_wr_data  = table_hyp_data;

  // SCRATCHPAD LANE
  reg lane_valid;
  reg lane_write;
  reg [12:0] lane_addr;
  reg [511:0] lane_wdata;
  reg [63:0] lane_wstrb;
  reg [2:0] lane_src;
  reg [2:0] lane_tag;
  reg lane_last;
  reg [2:0] lane_turn;

  wire [STREAMS-1:0] ld_lane_req = ld_word_valid & ~ld_word_table & ~ld_word_drop;
  wire [LANES-1:0] lane_req = {st_rd_valid, fill_word_valid, ld_lane_req};
  wire lane_load = (!lane_valid || spm_req_ready) && (lane_req != {LANES{1'b0}});
  reg [2:0] lane_pick;
  reg [2:0] lane_high_pick;
  reg lane_high_any;
  always @(*) begin
    lane_high_pick = 3'd0;
    lane_high_any  = 1'b0;
    lane_pick      = lane_turn;
    for (m = LANES - 1; m >= 0; m = m - 1) begin
      if (lane_req[m]) begin
        lane_pick = m[2:0];
        if (m[2:0] >= lane_turn) begin
          lane_high_pick = m[2:0];
          lane_high_any  = 1'b1;
        end
      end
    end
    if (lane_high_any) lane_pick = lane_high_pick;
  end

  wire lane_take = lane_valid && spm_req_ready;
  assign fill_word_take = lane_load && lane_pick == LANE_FILL;
  assign st_rd_ready = lane_load && lane_pick == LANE_STORE;
  // A dropped last word waits for the lane, so that the operation is not marked
  // done while one of its writes is still queued.
  generate
    for (e = 0; e < STREAMS; e = e + 1) begin : g_word_ready
      assign ld_word_ready[e] = ld_word_drop[e] ? (!ld_word_last[e] || !lane_valid) :
          (ld_word_table[e] ? (!table_busy && table_pick == e) :
          (lane_load && lane_pick == e));
    end
  endgenerate
  assign fill_word_done = lane_take && lane_src == LANE_FILL && lane_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= 1'b0;
      lane_turn  <= 3'd0;
    end else begin
      if (lane_load) begin
        lane_valid <= 1'b1;
        lane_turn  <= (lane_pick == LANES - 1) ? 3'd0 : lane_pick + 1'b1;
      end else if (spm_req_ready) begin
        lane_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (lane_load) begin
      lane_src <= lane_pick;
      if (lane_pick == LANE_FILL) begin
        lane_write <= 1'b1;
        lane_addr  <= fill_info_spm + {10'd0, fill_word_index};
        lane_wdata <= fill_word;
        lane_wstrb <= {64{1'b1}};
        lane_tag   <= {1'b0, fill_word_resp};
        lane_last  <= (fill_word_index == 3'd7);
      end else if (lane_pick == LANE_STORE) begin
        lane_write <= 1'b0;
        lane_addr  <= st_rd_addr;
        lane_wdata <= 512'd0;
        lane_wstrb <= 64'd0;
        lane_tag   <= 3'd0;
        lane_last  <= 1'b0;
      end else begin
        lane_write <= 1'b1;
        lane_addr  <= ld_word_addr[13*lane_pick[1:0]+:13];
        lane_wdata <= ld_word_data[512*lane_pick[1:0]+:512];
        lane_wstrb <= ld_word_strb[64*lane_pick[1:0]+:64];
        lane_tag   <= ld_word_tag[3*lane_pick[1:0]+:3];
        lane_last  <= ld_word_last[lane_pick[1:0]];
      end
    end
  end

  assign spm_req_valid = lane_valid;
  assign spm_req_write = lane_write;
  assign spm_req_addr  = lane_addr;
  assign spm_req_wdata = lane_wdata;
  assign spm_req_wstrb = lane_wstrb;

  reg fill_done_q;
  reg [1:0] fill_done_resp_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_done_q <= 1'b0;
      fill_done_resp_q <= 2'b00;
    end else begin
      fill_done_q <= fill_word_done;
      if (fill_word_done) fill_done_resp_q <= lane_tag[1:0];
    end
  end

  assign fill_done_valid = fill_done_q;
  assign fill_done_resp = fill_done_resp_q;

  assign table_done = table_done_q;
  assign table_done_tag = table_done_tag_q;
  assign lane_done = lane_take && !lane_src[2] && lane_last;
  assign lane_done_tag = lane_tag;
  assign idle = !lane_valid && !fill_word_valid && !fill_half && !fill_info_valid && !table_busy &&
      !table_hyp_valid;

endmodule
