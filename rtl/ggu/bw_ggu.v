// Gaussian unit: row fetch on four scratchpad lanes, conversion core and in-order result queue.
module bw_ggu #(
    parameter PIPES = 32
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [2585:0] job_cfg,
    /* verilator lint_off SYMRSVDWORD */
    input  wire          abort,          // name fixed by the top level
    /* verilator lint_on SYMRSVDWORD */
    output wire          idle,
    input  wire [   1:0] gin_valid,      // lane 0 is the older item
    output wire [   1:0] gin_ready,
    input  wire [ 159:0] gin_item,
    output wire [   1:0] gout_valid,     // lane 0 is the older result
    input  wire [   1:0] gout_ready,
    output wire [2175:0] gout_rec,
    output wire [3071:0] gout_sh,        // FP32 SH of each record, rounded to odd
    output wire [  33:0] gout_pix,
    output wire [   1:0] gout_fault,
    output wire [   3:0] spm_req_valid,  // lane k reads the words whose address ends in k
    input  wire [   3:0] spm_req_ready,
    output wire [   3:0] spm_req_write,
    output wire [  51:0] spm_req_addr,
    output wire [2047:0] spm_req_wdata,
    output wire [ 255:0] spm_req_wstrb,
    input  wire [   3:0] spm_rsp_valid,
    input  wire [2047:0] spm_rsp_data,
    output reg  [   1:0] perf_gauss      // results taken this cycle
);

  // Only some of the shared definitions are used here.
  `include "bw_defs.vh"

  localparam ITEM_W = 1091;
  localparam GIN_W = 80;
  localparam META_W = 69;  // {lane of word 0, pix, depth, y, x}
  localparam META_DEPTH = 16;
  localparam MW = 4;
  localparam REQ_DEPTH = 4;
  localparam RQW = 2;
  localparam RSP_DEPTH = 8;  // covers the lane round trip of six cycles
  localparam RSW = 4;
  localparam RES_W = 1088 + 17 + 1;
  localparam RES_DEPTH = 8;  // the depth of bw_ggu_pair_queue

  // ITEM ACCEPTANCE
  // Each item reads its row as two consecutive words, which lie on two
  // neighbouring lanes. The room checks use registered counts only, so a
  // second item is taken even when its lanes collide with the first.
  wire [  1:0] gin_take = gin_valid & gin_ready;
  wire [RQW:0] req_count                        [0:3];
  reg  [ MW:0] meta_used;
  wire [  3:0] lane_has_one;
  wire [  3:0] lane_has_two;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_room
      assign lane_has_one[lane] = (req_count[lane] <= REQ_DEPTH - 1);
      assign lane_has_two[lane] = (req_count[lane] <= REQ_DEPTH - 2);
    end
  endgenerate

  wire room_one = (&lane_has_one) && (meta_used <= META_DEPTH - 1);
  wire room_two = (&lane_has_two) && (meta_used <= META_DEPTH - 2);

  assign gin_ready = abort ? 2'b00 : {room_one && room_two, room_one};

  wire [12:0] row0 = gin_item[BW_GITEM_ROW+:13];
  wire [12:0] row1 = gin_item[GIN_W+BW_GITEM_ROW+:13];
  wire [12:0] row0_next = row0 + 13'd1;
  wire [12:0] row1_next = row1 + 13'd1;

  // ROW READS, ONE QUEUE PER LANE
  wire [3:0] rsp_push = spm_rsp_valid & {4{!abort}};
  wire [3:0] rsp_valid;
  wire [3:0] rsp_pop;
  wire [RSW-1:0] rsp_count[0:3];
  wire [511:0] rsp_data[0:3];
  wire [3:0] lane_idle;
  wire [4*RSW-1:0] lane_in_flight;

  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      wire [    1:0] id = lane;

      // the two words of an item, in item order
      wire           first_word0 = gin_take[0] && (row0[1:0] == id);
      wire           first_word1 = gin_take[0] && (row0_next[1:0] == id);
      wire           second_word0 = gin_take[1] && (row1[1:0] == id);
      wire           second_word1 = gin_take[1] && (row1_next[1:0] == id);
      wire           push_a = first_word0 || first_word1;
      wire           push_b = second_word0 || second_word1;
      wire [   12:0] addr_a = first_word0 ? row0 : row0_next;
      wire [   12:0] addr_b = second_word0 ? row1 : row1_next;
      wire           push_first = push_a || push_b;
      wire           push_second = push_a && push_b;
      wire [   12:0] addr_first = push_a ? addr_a : addr_b;

      reg  [   12:0] entries                                                [0:REQ_DEPTH-1];
      reg  [RQW-1:0] head;
      reg  [RQW-1:0] tail;
      reg  [  RQW:0] used;
      reg  [RSW-1:0] in_flight;
      wire           issue = spm_req_valid[lane] && spm_req_ready[lane];
      wire [  RSW:0] reserved = {1'b0, in_flight} + {1'b0, rsp_count[lane]};

      assign req_count[lane] = used;
      assign spm_req_valid[lane] = (used != {(RQW + 1) {1'b0}}) && (reserved < RSP_DEPTH);
      assign spm_req_addr[13*lane+:13] = entries[head];

      // An abort lets queued reads go out, so no request is withdrawn, and
      // their data is dropped on return.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head      <= {RQW{1'b0}};
          tail      <= {RQW{1'b0}};
          used      <= {(RQW + 1) {1'b0}};
          in_flight <= {RSW{1'b0}};
        end else begin
          head <= head + {{(RQW - 1) {1'b0}}, issue};
          tail <= tail + {{(RQW - 1) {1'b0}}, push_first} + {{(RQW - 1) {1'b0}}, push_second};
          used <= used + {{RQW{1'b0}}, push_first} + {{RQW{1'b0}}, push_second}
              - {{RQW{1'b0}}, issue};
          in_flight <= in_flight + {{(RSW - 1) {1'b0}}, issue} - {{(RSW - 1) {1'b0}}, spm_rsp_valid[lane]};
        end
      end

      always @(posedge clk) begin
        if (push_first) entries[tail] <= addr_first;
        if (push_second) entries[tail+1'b1] <= addr_b;
      end

      bw_fifo #(
          .W    (512),
          .DEPTH(RSP_DEPTH),
          .CW   (RSW)
      ) u_words (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (rsp_push[lane]),
          .in_ready (),
          .in_data  (spm_rsp_data[512*lane+:512]),
          .out_valid(rsp_valid[lane]),
          .out_ready(rsp_pop[lane] || abort),
          .out_data (rsp_data[lane]),
          .count    (rsp_count[lane])
      );

      assign lane_in_flight[RSW*lane+:RSW] = in_flight;
      assign lane_idle[lane] = (used == {(RQW + 1) {1'b0}}) && (rsp_count[lane] == {RSW{1'b0}});
    end
  endgenerate

  assign spm_req_write = 4'b0000;
  assign spm_req_wdata = 2048'd0;
  assign spm_req_wstrb = 256'd0;

  // ITEM ORDER
  reg [META_W-1:0] meta[0:META_DEPTH-1];
  reg [MW-1:0] meta_head;
  reg [MW-1:0] meta_tail;
  wire [1:0] meta_pop;

  wire [META_W-1:0] meta_in0 = {
    row0[1:0],
    gin_item[BW_GITEM_PIX+:17],
    gin_item[BW_GITEM_DEPTH+:32],
    gin_item[BW_GITEM_Y+:9],
    gin_item[BW_GITEM_X+:9]
  };
  wire [META_W-1:0] meta_in1 = {
    row1[1:0],
    gin_item[GIN_W+BW_GITEM_PIX+:17],
    gin_item[GIN_W+BW_GITEM_DEPTH+:32],
    gin_item[GIN_W+BW_GITEM_Y+:9],
    gin_item[GIN_W+BW_GITEM_X+:9]
  };
  wire [1:0] meta_pushes = {1'b0, gin_take[0]} + {1'b0, gin_take[1]};
  wire [1:0] meta_pops = {1'b0, meta_pop[0]} + {1'b0, meta_pop[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_head <= {MW{1'b0}};
      meta_tail <= {MW{1'b0}};
      meta_used <= {(MW + 1) {1'b0}};
    end else if (abort) begin
      meta_head <= {MW{1'b0}};
      meta_tail <= {MW{1'b0}};
      meta_used <= {(MW + 1) {1'b0}};
    end else begin
      meta_head <= meta_head + {{(MW - 2) {1'b0}}, meta_pops};
      meta_tail <= meta_tail + {{(MW - 2) {1'b0}}, meta_pushes};
      meta_used <= meta_used + {{(MW - 1) {1'b0}}, meta_pushes} - {{(MW - 1) {1'b0}}, meta_pops};
    end
  end

  always @(posedge clk) begin
    if (gin_take[0]) meta[meta_tail] <= meta_in0;
    if (gin_take[1]) meta[meta_tail+1'b1] <= meta_in1;
  end

  // ASSEMBLY
  // An item goes to the core once both of its words are at the heads of their
  // lane queues. The second item goes along when its lanes are the other two.
  wire [META_W-1:0] item_a = meta[meta_head];
  wire [META_W-1:0] item_b = meta[meta_head+1'b1];
  wire [1:0] a_lane0 = item_a[META_W-1-:2];
  wire [1:0] a_lane1 = a_lane0 + 2'd1;
  wire [1:0] b_lane0 = item_b[META_W-1-:2];
  wire [1:0] b_lane1 = b_lane0 + 2'd1;
  wire a_ready = (meta_used != {(MW + 1) {1'b0}}) && rsp_valid[a_lane0] && rsp_valid[a_lane1];
  wire b_apart = (b_lane0 == a_lane0 + 2'd2);
  wire              b_ready = a_ready && (meta_used > {{(MW - 1) {1'b0}}, 2'd1}) && b_apart &&
      rsp_valid[b_lane0] && rsp_valid[b_lane1];
  wire core_ready;
  wire [1:0] core_take = {b_ready, a_ready} & {2{core_ready && !abort}};

  assign meta_pop = core_take;
  assign rsp_pop  = ({4{core_take[0]}} & ((4'd1 << a_lane0) | (4'd1 << a_lane1))) |
      ({4{core_take[1]}} & ((4'd1 << b_lane0) | (4'd1 << b_lane1)));

  wire [ITEM_W-1:0] core_item_a = {rsp_data[a_lane1], rsp_data[a_lane0], item_a[META_W-3:0]};
  wire [ITEM_W-1:0] core_item_b = {rsp_data[b_lane1], rsp_data[b_lane0], item_b[META_W-3:0]};

  // CONVERSION CORE
  wire [       1:0] core_valid;
  wire [    2175:0] core_rec;
  wire [    2879:0] core_sh;
  wire [      33:0] core_pix;
  wire [       1:0] core_fault;
  wire              core_busy;
  wire [       3:0] result_count;
  wire              result_room = (result_count <= RES_DEPTH - 2);

  bw_ggu_core #(
      .PIPES   (PIPES),
      .HAS_SH23(BW_HAS_SH23)
  ) u_core (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .job_cfg  (job_cfg),
      .in_valid ({b_ready, a_ready} & {2{!abort}}),
      .in_ready (core_ready),
      .in_item  ({core_item_b, core_item_a}),
      .out_valid(core_valid),
      .out_ready(result_room),
      .out_rec  (core_rec),
      .out_sh   (core_sh),
      .out_pix  (core_pix),
      .out_fault(core_fault),
      .busy     (core_busy)
  );

  // RESULT QUEUE
  wire [  RES_W-1:0] result0 = {core_fault[0], core_pix[16:0], core_rec[1087:0]};
  wire [  RES_W-1:0] result1 = {core_fault[1], core_pix[33:17], core_rec[2175:1088]};
  wire [        1:0] result_push = result_room ? core_valid : 2'b00;
  wire [        1:0] result_pop = gout_valid & {gout_ready[1] & gout_ready[0], gout_ready[0]};
  wire [2*RES_W-1:0] result_head;

  bw_ggu_pair_queue #(
      .W(RES_W)
  ) u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     (result_push[0] ? result_push : {1'b0, result_push[1]}),
      .push_data(result_push[0] ? {result1, result0} : {result1, result1}),
      .count    (result_count),
      .out_valid(gout_valid),
      .pop      (result_pop),
      .out_data (result_head)
  );

  // The FP32 SH go in a queue of their own that moves with the records, so
  // that each of its banks stays below the size of a RAM macro.
  wire [2879:0] sh_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   3:0] sh_count;
  wire [   1:0] sh_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  bw_ggu_pair_queue #(
      .W(1440)
  ) u_result_sh (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     (result_push[0] ? result_push : {1'b0, result_push[1]}),
      .push_data(result_push[0] ? core_sh : {core_sh[2879:1440], core_sh[2879:1440]}),
      .count    (sh_count),
      .out_valid(sh_valid),
      .pop      (result_pop),
      .out_data (sh_head)
  );

  genvar out;
  genvar sh;
  generate
    for (out = 0; out < 2; out = out + 1) begin : g_out
      assign gout_rec[1088*out+:1088]   = result_head[RES_W*out+:1088];
      assign gout_pix[17*out+:17]       = result_head[RES_W*out+1088+:17];
      assign gout_fault[out]            = result_head[RES_W*out+1105];
      assign gout_sh[1536*out+96+:1440] = sh_head[1440*out+:1440];

      // band 0 is the FP16 input, widened exactly
      for (sh = 0; sh < 3; sh = sh + 1) begin : g_band0
        bw_fp16_to_fp32 u_widen (
            .a(result_head[RES_W*out+320+16*sh+:16]),
            .y(gout_sh[1536*out+32*sh+:32])
        );
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) perf_gauss <= 2'd0;
    else perf_gauss <= {1'b0, result_pop[0]} + {1'b0, result_pop[1]};
  end

  assign idle = (&lane_idle) && (lane_in_flight == {(4 * RSW) {1'b0}}) &&
      (meta_used == {(MW + 1) {1'b0}}) && !core_busy &&
      (result_count == 4'd0);

endmodule
