// Store engine: scratchpad reads, write bursts and realignment of words into beats.
module bw_dma_st (
    input clk,
    input rst_n,
    input abort,

    input op_valid,
    output op_ready,
    input [2:0] op_tag,
    input [255:0] op_desc,

    output aw_valid,
    input aw_ready,
    output [39:0] aw_addr,
    output [4:0] aw_beats,
    output [2:0] aw_tag,
    output aw_last,

    output w_valid,
    input w_ready,
    output [255:0] w_data,
    output [31:0] w_strb,
    output w_last,

    output rd_valid,
    input rd_ready,
    output [12:0] rd_addr,
    input rsp_valid,
    input [511:0] rsp_data,

    output [1:0] fault_valid,  // run check, word check
    output [5:0] fault_tag,

    output idle
);

  // The shared include files define more names than this unit uses.
  `include "bw_defs.vh"
  `include "bw_dma.vh"

  localparam WORDS = 8;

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
      .op_table(1'b0),
      .op_sx(op_desc[BW_DMA_SX+:5]),
      .op_sy(op_desc[BW_DMA_SY+:12]),
      .op_sz(op_desc[BW_DMA_SZ+:10]),
      .op_xcnt(op_desc[BW_DMA_XCNT+:14]),
      .op_ycnt(op_desc[BW_DMA_YCNT+:8]),
      .op_zcnt(op_desc[BW_DMA_ZCNT+:3]),
      .op_dy(op_desc[BW_DMA_DY+:12]),
      .op_dz(op_desc[BW_DMA_DZ+:12]),
      .op_spm_base(op_desc[BW_I_RA_BASE+:13]),
      .op_spm_len(op_desc[BW_I_RA_LEN+:13]),
      .run_valid(walk_valid),
      .run_ready(walk_ready),
      .run_desc(walk_desc),
      .busy(walk_busy)
  );

  // RUN FAN-OUT
  wire burst_run_valid;
  wire burst_run_ready;
  wire [BW_RUN_W-1:0] burst_run;
  wire read_run_valid;
  wire read_run_ready;
  wire [BW_RUN_W-1:0] read_run;
  wire beat_run_valid;
  wire beat_run_ready;
  wire [BW_RUN_W-1:0] beat_run;
  wire [2:0] fan_ready;

  assign walk_ready = &fan_ready;

  bw_fifo #(
      .W(BW_RUN_W),
      .DEPTH(2)
  ) u_burst_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid && fan_ready[1] && fan_ready[2]),
      .in_ready(fan_ready[0]),
      .in_data(walk_desc),
      .out_valid(burst_run_valid),
      .out_ready(burst_run_ready),
      .out_data(burst_run),
      .count()
  );

  bw_fifo #(
      .W(BW_RUN_W),
      .DEPTH(2)
  ) u_read_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid && fan_ready[0] && fan_ready[2]),
      .in_ready(fan_ready[1]),
      .in_data(walk_desc),
      .out_valid(read_run_valid),
      .out_ready(read_run_ready),
      .out_data(read_run),
      .count()
  );

  bw_fifo #(
      .W(BW_RUN_W),
      .DEPTH(4)
  ) u_beat_runs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(walk_valid && fan_ready[0] && fan_ready[1]),
      .in_ready(fan_ready[2]),
      .in_data(walk_desc),
      .out_valid(beat_run_valid),
      .out_ready(beat_run_ready),
      .out_data(beat_run),
      .count()
  );

  // WRITE BURSTS
  wire bgen_busy;
  wire burst_fifo_ready;
  wire aw_take = aw_valid && aw_ready;

  bw_dma_bgen u_bgen (
      .clk(clk),
      .rst_n(rst_n),
      .run_valid(burst_run_valid),
      .run_ready(burst_run_ready),
      .run_tag(burst_run[BW_RUN_TAG+:3]),
      .run_last(burst_run[BW_RUN_LAST]),
      .run_addr(burst_run[BW_RUN_ADDR+:42]),
      .run_len(burst_run[BW_RUN_LEN+:18]),
      .burst_valid(aw_valid),
      .burst_ready(aw_ready),
      .burst_tag(aw_tag),
      .burst_addr(aw_addr),
      .burst_beats(aw_beats),
      .burst_last(aw_last),
      .busy(bgen_busy)
  );

  wire len_valid;
  wire len_ready;
  wire [4:0] len_beats;

  bw_fifo #(
      .W(5),
      .DEPTH(BW_DMA_WR_MAX)
  ) u_burst_lens (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_take),
      .in_ready(burst_fifo_ready),
      .in_data(aw_beats),
      .out_valid(len_valid),
      .out_ready(len_ready),
      .out_data(len_beats),
      .count()
  );

  // SCRATCHPAD READS
  reg read_active;
  reg [2:0] read_tag;
  wire read_load = !read_active && read_run_valid;
  wire [23:0] gen_addr;
  wire [13:0] gen_index;
  wire gen_pad;
  wire gen_outside;
  wire [6:0] gen_bytes;
  wire gen_last;
  wire gen_step;

  bw_dma_wgen u_wgen (
      .clk(clk),
      .rst_n(rst_n),
      .load(read_load),
      .run_desc(read_run),
      .step(gen_step),
      .word_addr(gen_addr),
      .word_index(gen_index),
      .word_pad(gen_pad),
      .word_outside(gen_outside),
      .word_bytes(gen_bytes),
      .word_last(gen_last)
  );

  // Words in flight plus words waiting are bounded by the response queue, so a
  // response can never be refused.
  reg [3:0] words_held;
  wire word_pop;
  wire zero_word = gen_pad || gen_outside;
  wire read_room = (words_held < WORDS);
  wire order_ready;
  assign rd_valid = read_active && !zero_word && read_room && order_ready;
  assign rd_addr = gen_addr[12:0];
  assign gen_step = read_active && read_room && order_ready && (zero_word || rd_ready);
  assign read_run_ready = !read_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      words_held  <= 4'd0;
    end else begin
      if (read_load) read_active <= 1'b1;
      else if (gen_step && gen_last) read_active <= 1'b0;
      words_held <= words_held + gen_step - word_pop;
    end
  end

  always @(posedge clk) begin
    if (read_load) read_tag <= read_run[BW_RUN_TAG+:3];
  end

  wire order_valid;
  wire order_zero;
  wire unused_order_in_ready = order_ready;

  bw_fifo #(
      .W(1),
      .DEPTH(WORDS)
  ) u_word_order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gen_step),
      .in_ready(order_ready),
      .in_data(zero_word),
      .out_valid(order_valid),
      .out_ready(word_pop),
      .out_data(order_zero),
      .count()
  );

  wire data_valid;
  wire [511:0] data_word;
  wire unused_data_ready;

  bw_fifo #(
      .W(512),
      .DEPTH(WORDS)
  ) u_word_data (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_valid),
      .in_ready(unused_data_ready),
      .in_data(rsp_data),
      .out_valid(data_valid),
      .out_ready(word_pop && !order_zero),
      .out_data(data_word),
      .count()
  );

  wire word_valid = order_valid && (order_zero || data_valid);
  wire [511:0] word_in = order_zero ? 512'd0 : data_word;

  // BEAT BUILDER
  reg beat_active;
  reg [2:0] beat_tag;
  reg [4:0] offset;
  reg [13:0] beats_left;
  reg [12:0] words_left;
  reg beat_odd;
  reg first_beat;
  reg [19:0] valid_left;
  reg [511:0] cur_word;
  reg [511:0] prev_word;
  reg [4:0] burst_pos;

  wire [17:0] run_len = beat_run[BW_RUN_LEN+:18];
  wire [17:0] run_room = beat_run[BW_RUN_ROOM+:18];
  wire [4:0] run_offset = beat_run[BW_RUN_ADDR+:5];
  wire [17:0] run_end = {13'd0, run_offset} + run_len - 1'b1;
  wire beat_load = !beat_active && beat_run_valid;
  assign beat_run_ready = !beat_active;

  wire need_word = !beat_odd && (words_left != 13'd0);
  reg  out_valid;
  wire out_free = !out_valid || w_ready;
  wire beat_step = beat_active && out_free && len_valid && (!need_word || word_valid);
  wire last_beat = (beats_left == 14'd1);
  wire burst_end = (burst_pos == len_beats - 1'b1);

  assign word_pop  = beat_step && need_word;
  assign len_ready = beat_step && burst_end;

  wire [511:0] next_lo = beat_odd ? prev_word : cur_word;
  wire [511:0] next_hi = beat_odd ? cur_word : (need_word ? word_in : 512'd0);
  wire [1023:0] window = {next_hi, next_lo};
  wire [6:0] shift = (beat_odd ? 7'd96 : 7'd64) - {2'd0, offset};
  wire [1023:0] shifted = window >> {shift, 3'b000};

  reg [31:0] strb;
  integer i;
  always @(*) begin
    for (i = 0; i < 32; i = i + 1)
    strb[i] = !valid_left[19] && (valid_left[18:0] > i[18:0]) && (!first_beat || i[4:0] >= offset);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_active <= 1'b0;
      burst_pos   <= 5'd0;
    end else begin
      if (beat_load) beat_active <= 1'b1;
      else if (beat_step && last_beat) beat_active <= 1'b0;
      if (beat_step) burst_pos <= burst_end ? 5'd0 : burst_pos + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (beat_load) begin
      beat_tag <= beat_run[BW_RUN_TAG+:3];
      offset <= run_offset;
      beats_left <= run_end[17:5] + 1'b1;
      words_left <= run_len[17:6] + (run_len[5:0] != 0);
      beat_odd <= 1'b0;
      first_beat <= 1'b1;
      valid_left <= {15'd0, run_offset} + {2'd0, run_room};
      cur_word <= 512'd0;
      prev_word <= 512'd0;
    end else if (beat_step) begin
      beat_odd   <= !beat_odd;
      first_beat <= 1'b0;
      beats_left <= beats_left - 1'b1;
      valid_left <= valid_left - 20'd32;
      if (!beat_odd) begin
        prev_word <= cur_word;
        cur_word  <= next_hi;
        if (need_word) words_left <= words_left - 1'b1;
      end
    end
  end

  // W OUTPUT
  reg [255:0] out_data;
  reg [31:0] out_strb;
  reg out_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (beat_step) out_valid <= 1'b1;
    else if (w_ready) out_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (beat_step) begin
      out_data <= shifted[255:0];
      out_strb <= strb;
      out_last <= burst_end;
    end
  end

  assign w_valid = out_valid;
  assign w_data  = out_data;
  assign w_strb  = out_strb;
  assign w_last  = out_last;

  // FAULTS
  wire range_run = beat_load && (run_room != run_len);
  wire range_word = gen_step && !gen_pad && gen_outside;

  assign fault_valid = {range_word, range_run};
  assign fault_tag = {read_tag, beat_run[BW_RUN_TAG+:3]};

  assign idle = !walk_busy && !burst_run_valid && !read_run_valid && !beat_run_valid && !bgen_busy &&
      !read_active && !beat_active && !out_valid && (words_held == 4'd0) && !len_valid;

  wire unused = burst_fifo_ready | unused_data_ready | unused_order_in_ready | (|gen_index) |
      (|gen_bytes) | (|beat_tag) | (|beat_run[178:141]) | (|beat_run[99:0]) | (|gen_addr[23:13]) |
      (|run_end[4:0]) | (|shifted[1023:256]);

endmodule
