// Load engine: read bursts for each run and realignment of the returned beats into words.
module bw_dma_ld (
    input clk,
    input rst_n,
    input abort,

    input op_valid,
    output op_ready,
    input [2:0] op_tag,
    input [255:0] op_desc,

    output ar_valid,
    input ar_ready,
    output [39:0] ar_addr,
    output [4:0] ar_beats,

    input beat_valid,
    output beat_ready,
    input [255:0] beat_data,
    input [1:0] beat_resp,

    output word_valid,
    input word_ready,
    output [12:0] word_addr,
    output [511:0] word_data,
    output [63:0] word_strb,
    output word_table,
    output word_drop,
    output [2:0] word_tag,
    output word_last,

    output fault_valid,
    output [2:0] fault_tag,
    output [4:0] fault_bits,

    output idle
);

  // The shared include files define more names than this unit uses.
  `include "bw_defs.vh"
  `include "bw_dma.vh"

  // ROW WALKER
  wire walk_valid;
  wire walk_ready;
  wire [BW_RUN_W-1:0] walk_desc;
  wire walk_busy;

  bw_dma_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .stop(abort),
      .op_valid(op_valid),
      .op_ready(op_ready),
      .op_tag(op_tag),
      .op_base(op_desc[BW_INSTR_W+BW_X_DRAM_BASE+:40]),
      .op_limit_len({1'b0, op_desc[BW_INSTR_W+BW_X_DRAM_BYTES+:32]}),
      .op_block(op_desc[BW_DMA_BLOCK]),
      .op_table(op_desc[BW_DMA_TABLE]),
      .op_sx(op_desc[BW_DMA_SX+:5]),
      .op_sy(op_desc[BW_DMA_SY+:12]),
      .op_sz(op_desc[BW_DMA_SZ+:10]),
      .op_xcnt(op_desc[BW_DMA_XCNT+:14]),
      .op_ycnt(op_desc[BW_DMA_YCNT+:8]),
      .op_zcnt(op_desc[BW_DMA_ZCNT+:3]),
      .op_dy(op_desc[BW_DMA_DY+:12]),
      .op_dz(op_desc[BW_DMA_DZ+:12]),
      .op_spm_base(op_desc[BW_I_W_BASE+:13]),
      .op_spm_len(op_desc[BW_I_W_LEN+:13]),
      .run_valid(walk_valid),
      .run_ready(walk_ready),
      .run_desc(walk_desc),
      .busy(walk_busy)
  );

  // RUN FAN-OUT
  wire burst_run_valid;
  wire burst_run_ready;
  wire [BW_RUN_W-1:0] burst_run;
  wire data_run_valid;
  wire data_run_ready;
  wire [BW_RUN_W-1:0] data_run;
  wire burst_fifo_ready;
  wire data_fifo_ready;

  assign walk_ready = burst_fifo_ready && data_fifo_ready;

  bw_fifo #(
      .W(BW_RUN_W),
      .DEPTH(2)
  ) u_burst_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid && data_fifo_ready),
      .in_ready(burst_fifo_ready),
      .in_data(walk_desc),
      .out_valid(burst_run_valid),
      .out_ready(burst_run_ready),
      .out_data(burst_run),
      .count()
  );

  // Runs wait here from their first read burst to their last word, so the depth bounds the
  // reads in flight. Eight rows of 1 KB cover 200 cycles of latency at a beat a cycle, and
  // four left a load of such rows at two thirds of that.
  bw_fifo #(
      .W(BW_RUN_W),
      .DEPTH(8)
  ) u_data_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid && burst_fifo_ready),
      .in_ready(data_fifo_ready),
      .in_data(walk_desc),
      .out_valid(data_run_valid),
      .out_ready(data_run_ready),
      .out_data(data_run),
      .count()
  );

  // READ BURSTS
  wire bgen_busy;
  wire [2:0] unused_burst_tag;
  wire unused_burst_last;

  bw_dma_bgen u_bgen (
      .clk(clk),
      .rst_n(rst_n),
      .run_valid(burst_run_valid),
      .run_ready(burst_run_ready),
      .run_tag(burst_run[BW_RUN_TAG+:3]),
      .run_last(burst_run[BW_RUN_LAST]),
      .run_addr(burst_run[BW_RUN_ADDR+:42]),
      .run_len(burst_run[BW_RUN_LEN+:18]),
      .burst_valid(ar_valid),
      .burst_ready(ar_ready),
      .burst_tag(unused_burst_tag),
      .burst_addr(ar_addr),
      .burst_beats(ar_beats),
      .burst_last(unused_burst_last),
      .busy(bgen_busy)
  );

  // DATA RUN STATE
  reg active;
  reg [2:0] tag;
  reg op_last;
  reg table_op;
  reg [4:0] offset;
  reg offset_nz;
  reg [13:0] beats_left;  // real beats still to take
  reg [13:0] step;
  reg [19:0] valid_left;  // stream bytes still inside the range
  reg [255:0] prev1;
  reg [255:0] prev2;

  wire [17:0] run_len = data_run[BW_RUN_LEN+:18];
  wire [17:0] run_room = data_run[BW_RUN_ROOM+:18];
  wire [4:0] run_offset = data_run[BW_RUN_ADDR+:5];
  wire [17:0] run_end = {13'd0, run_offset} + run_len - 1'b1;

  wire [23:0] gen_addr;
  wire [13:0] gen_index;
  wire gen_pad;
  wire gen_outside;
  wire [6:0] gen_bytes;
  wire gen_last;
  wire run_load = !active && data_run_valid;
  wire gen_step;

  bw_dma_wgen u_wgen (
      .clk(clk),
      .rst_n(rst_n),
      .load(run_load),
      .run_desc(data_run),
      .step(gen_step),
      .word_addr(gen_addr),
      .word_index(gen_index),
      .word_pad(gen_pad),
      .word_outside(gen_outside),
      .word_bytes(gen_bytes),
      .word_last(gen_last)
  );

  // STEP CONTROL
  wire need_beat = (beats_left != 14'd0);
  wire emit = (step >= {13'd0, offset_nz} + 14'd1) && (step[0] != offset_nz);
  reg  out_valid;
  wire out_free = !out_valid || word_ready;
  wire can_step = active && (!need_beat || beat_valid) && (!emit || out_free);
  wire run_done = can_step && emit && gen_last;

  assign gen_step = can_step && emit;
  assign beat_ready = can_step && need_beat;
  assign data_run_ready = !active;

  // BEAT MASK
  wire [255:0] beat_in = need_beat ? beat_data : 256'd0;
  reg [31:0] byte_ok;
  integer i;
  always @(*) begin
    for (i = 0; i < 32; i = i + 1) byte_ok[i] = !valid_left[19] && (valid_left[18:0] > i[18:0]);
  end
  reg [255:0] beat_masked;
  always @(*) begin
    for (i = 0; i < 32; i = i + 1) beat_masked[8*i+:8] = byte_ok[i] ? beat_in[8*i+:8] : 8'd0;
  end

  // REALIGN
  wire [767:0] window = {beat_masked, prev1, prev2};
  wire [  5:0] shift = offset_nz ? {1'b0, offset} : 6'd32;
  wire [767:0] shifted = window >> {shift, 3'b000};
  wire [511:0] aligned = shifted[511:0];

  reg  [ 63:0] strb_mask;
  always @(*) begin
    for (i = 0; i < 64; i = i + 1) strb_mask[i] = (i < gen_bytes);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (run_load) begin
      active <= 1'b1;
    end else if (run_done) begin
      active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (run_load) begin
      tag <= data_run[BW_RUN_TAG+:3];
      op_last <= data_run[BW_RUN_LAST];
      table_op <= data_run[BW_RUN_TABLE];
      offset <= run_offset;
      offset_nz <= (run_offset != 5'd0);
      beats_left <= run_end[17:5] + 1'b1;
      step <= 14'd0;
      valid_left <= {15'd0, run_offset} + {2'd0, run_room};
    end else if (can_step) begin
      step <= step + 1'b1;
      if (need_beat) beats_left <= beats_left - 1'b1;
      valid_left <= valid_left - 20'd32;
      prev2 <= prev1;
      prev1 <= beat_masked;
    end
  end

  // WORD OUTPUT
  reg [12:0] out_addr;
  reg [511:0] out_data;
  reg [63:0] out_strb;
  reg out_table;
  reg out_drop;
  reg [2:0] out_tag;
  reg out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (gen_step) begin
      out_valid <= 1'b1;
    end else if (word_ready) begin
      out_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gen_step) begin
      out_addr  <= table_op ? {3'd0, gen_index[8:0], 1'b0} : gen_addr[12:0];
      out_data  <= aligned;
      out_strb  <= table_op ? {{32{gen_bytes > 7'd32}}, 32'hffff_ffff} : strb_mask;
      out_table <= table_op;
      out_drop  <= !table_op && (gen_pad || gen_outside);
      out_tag   <= tag;
      out_last  <= op_last && gen_last;
    end
  end

  assign word_valid = out_valid;
  assign word_addr  = out_addr;
  assign word_data  = out_data;
  assign word_strb  = out_strb;
  assign word_table = out_table;
  assign word_drop  = out_drop;
  assign word_tag   = out_tag;
  assign word_last  = out_last;

  // FAULTS
  wire range_run = run_load && (run_room != run_len);
  wire range_word = gen_step && !table_op && !gen_pad && gen_outside;
  wire resp_bad = beat_ready && beat_valid && beat_resp[1];

  assign fault_valid = range_run || range_word || resp_bad;
  assign fault_tag = run_load ? data_run[BW_RUN_TAG+:3] : tag;
  assign fault_bits = {
    resp_bad && !beat_resp[0], resp_bad && beat_resp[0], 1'b0, range_run || range_word, 1'b0
  };

  wire unused = (|run_end[4:0]) | (|gen_addr[23:13]) | (|gen_index[13:9]) | (|shifted[767:512]);

  assign idle = !walk_busy && !burst_run_valid && !data_run_valid && !bgen_busy && !active &&
      !out_valid;

endmodule
