// Gaussian unit: raw-row fetch, conversion core and in-order result queue.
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
    input  wire          gin_valid,
    output wire          gin_ready,
    input  wire [  79:0] gin_item,
    output wire          gout_valid,
    input  wire          gout_ready,
    output wire [1087:0] gout_rec,
    output wire [  16:0] gout_pix,
    output wire          gout_fault,
    output wire          spm_req_valid,
    input  wire          spm_req_ready,
    output wire          spm_req_write,
    output wire [  12:0] spm_req_addr,
    output wire [ 511:0] spm_req_wdata,
    output wire [  63:0] spm_req_wstrb,
    input  wire          spm_rsp_valid,
    input  wire [ 511:0] spm_rsp_data,
    output reg           perf_gauss
);

  // Only some of the shared definitions are used here.
  `include "bw_defs.vh"

  localparam ITEM_W = 1091;
  localparam META_W = 67;  // {pix, depth, y, x}
  localparam DEPTH = 4;

  // ROW FETCH
  reg         fetch_busy;
  reg         fetch_word;
  reg  [79:0] fetch_item;
  reg  [ 3:0] outstanding;
  wire        req_fire = spm_req_valid && spm_req_ready;
  wire        last_req = req_fire && fetch_word;
  wire [ 2:0] meta_count;
  wire [ 2:0] feed_count;
  wire [ 3:0] reserved = {1'b0, feed_count} + {1'b0, meta_count} + {3'd0, fetch_busy};

  assign gin_ready     = !abort && !fetch_busy && (reserved < DEPTH);
  assign spm_req_valid = fetch_busy;
  assign spm_req_write = 1'b0;
  assign spm_req_addr  = fetch_item[BW_GITEM_ROW+:13] + {12'd0, fetch_word};
  assign spm_req_wdata = 512'd0;
  assign spm_req_wstrb = 64'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy  <= 1'b0;
      fetch_word  <= 1'b0;
      outstanding <= 4'd0;
    end else begin
      outstanding <= outstanding + {3'd0, req_fire} - {3'd0, spm_rsp_valid};
      // An abort lets a started row fetch finish, so no request is withdrawn.
      if (gin_valid && gin_ready) begin
        fetch_busy <= 1'b1;
        fetch_word <= 1'b0;
      end else if (req_fire) begin
        fetch_word <= ~fetch_word;
        if (fetch_word) fetch_busy <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (gin_valid && gin_ready) fetch_item <= gin_item;
  end

  // Responses return in request order, so the item of each second word is the
  // head of this queue.
  wire [META_W-1:0] meta_in = {
    fetch_item[BW_GITEM_PIX+:17],
    fetch_item[BW_GITEM_DEPTH+:32],
    fetch_item[BW_GITEM_Y+:9],
    fetch_item[BW_GITEM_X+:9]
  };
  wire [META_W-1:0] meta_head;
  wire meta_valid;
  reg rsp_word;
  reg [511:0] first_word;
  wire row_done = spm_rsp_valid && rsp_word && !abort;

  bw_ggu_queue #(
      .W    (META_W),
      .DEPTH(DEPTH),
      .AW   (2)
  ) u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     ({1'b0, last_req}),
      .push_data({{META_W{1'b0}}, meta_in}),
      .count    (meta_count),
      .out_valid(meta_valid),
      .out_ready(row_done),
      .out_data (meta_head)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsp_word <= 1'b0;
    else if (abort) rsp_word <= 1'b0;
    else if (spm_rsp_valid) rsp_word <= ~rsp_word;
  end

  always @(posedge clk) begin
    if (spm_rsp_valid && !rsp_word) first_word <= spm_rsp_data;
  end

  // CORE FEED
  wire              feed_valid;
  wire              core_ready;
  wire [ITEM_W-1:0] feed_item;

  bw_ggu_queue #(
      .W    (ITEM_W),
      .DEPTH(DEPTH),
      .AW   (2)
  ) u_feed (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     ({1'b0, row_done && meta_valid}),
      .push_data({{ITEM_W{1'b0}}, spm_rsp_data, first_word, meta_head}),
      .count    (feed_count),
      .out_valid(feed_valid),
      .out_ready(core_ready),
      .out_data (feed_item)
  );

  // CONVERSION CORE
  wire [   1:0] core_valid;
  wire [2175:0] core_rec;
  wire [  33:0] core_pix;
  wire [   1:0] core_fault;
  wire          core_busy;
  wire [   2:0] result_count;
  wire          result_room = (result_count <= 3'd2);

  bw_ggu_core #(
      .PIPES   (PIPES),
      .HAS_SH23(BW_HAS_SH23)
  ) u_core (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .job_cfg  (job_cfg),
      .in_valid ({1'b0, feed_valid}),
      .in_ready (core_ready),
      .in_item  ({{ITEM_W{1'b0}}, feed_item}),
      .out_valid(core_valid),
      .out_ready(result_room),
      .out_rec  (core_rec),
      .out_pix  (core_pix),
      .out_fault(core_fault),
      .busy     (core_busy)
  );

  // RESULT QUEUE
  localparam RES_W = 1088 + 17 + 1;
  wire [RES_W-1:0] result0 = {core_fault[0], core_pix[16:0], core_rec[1087:0]};
  wire [RES_W-1:0] result1 = {core_fault[1], core_pix[33:17], core_rec[2175:1088]};
  wire [      1:0] take = result_room ? core_valid : 2'b00;
  wire [RES_W-1:0] result_head;

  bw_ggu_queue #(
      .W    (RES_W),
      .DEPTH(DEPTH),
      .AW   (2)
  ) u_result (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .push     (take[0] ? take : {1'b0, take[1]}),
      .push_data(take[0] ? {result1, result0} : {result1, result1}),
      .count    (result_count),
      .out_valid(gout_valid),
      .out_ready(gout_ready),
      .out_data (result_head)
  );

  assign gout_rec   = result_head[1087:0];
  assign gout_pix   = result_head[1104:1088];
  assign gout_fault = result_head[1105];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) perf_gauss <= 1'b0;
    else perf_gauss <= gout_valid && gout_ready;
  end

  // An entry is held in a queue for a cycle before it shows as valid, so idle
  // looks at the counts.
  assign idle = !fetch_busy && (outstanding == 4'd0) && (meta_count == 3'd0) && (feed_count == 3'd0) &&
      !core_busy && (result_count == 3'd0);

endmodule
