// Bilinear interpolation, matching score accumulation and result writes.
module bw_smp_exec #(
    parameter INFO_W = 97
) (
    input               clk,
    input               rst_n,
    input               abort,
    // operation parameters, two banks picked by the bank bit of each tap
    input               cost_mode,
    input  [      13:0] npix,
    input  [       1:0] views,
    input  [       3:0] slices,
    input  [       8:0] hyps,
    input  [       1:0] log2r,
    input  [      15:0] k_first,
    input  [      15:0] k_count_m1,
    input  [      25:0] w_base,
    input  [      25:0] w_len,
    input  [     127:0] pixel_hit,
    input  [    1023:0] pixel_start,
    // taps
    input               info_valid,
    output              info_ready,
    input  [INFO_W-1:0] info_data,
    input  [       3:0] ret_valid,
    input  [    2047:0] ret_data,
    output [       3:0] ret_pop,
    // reference slices
    output              ref_rd_en,
    output [       9:0] ref_rd_addr,
    input  [     511:0] ref_rd_data,
    // results
    output              wr_valid,
    input               wr_ready,
    output [      12:0] wr_addr,
    output [     511:0] wr_data,
    output              wr_bank,
    output              fault_range,
    output              fault_bank,
    output              perf_slice,
    output              busy,
    output [       1:0] bank_busy
);
  `include "bw_defs.vh"
  `include "bw_fp.vh"
  `include "bw_smp.vh"

  localparam L_MAC = BW_FP16_MAC_LAT;
  localparam L_ADD = BW_FP32_ADD_LAT;
  localparam T_SMP = 2 * L_MAC + L_ADD + 1;
  localparam T_DOT = T_SMP + L_MAC + 5 * L_ADD;
  localparam T_ACC = T_DOT + L_ADD;
  localparam HAZARD = L_ADD + 1;  // combines of one pixel that must not follow each other
  localparam TAG_W = 23;
  localparam OUT_DEPTH = 16;

  // INFO FIELDS
  wire [3:0] use_lane = info_data[3:0];
  wire [63:0] weights = info_data[67:4];
  wire x_odd = info_data[68];
  wire y_odd = info_data[69];
  wire [TAG_W-1:0] tag = info_data[92:70];
  wire [3:0] share_lane = info_data[96:93];  // word of the previous tap, not popped
  wire tag_marker = tag[21];
  wire tag_last = tag[20];
  wire [5:0] tag_pixel = tag[15:10];

  // COMBINE
  reg drain_pending;
  reg [4:0] sample_flight;
  wire [4:0] out_count;
  reg [HAZARD-1:0] recent_valid;
  reg [6*HAZARD-1:0] recent_pixel;

  reg hazard;
  integer r;
  always @(*) begin
    hazard = 1'b0;
    for (r = 0; r < HAZARD; r = r + 1)
    if (recent_valid[r] & (recent_pixel[6*r+:6] == tag_pixel)) hazard = 1'b1;
  end

  wire lanes_ready = ((~use_lane | share_lane | ret_valid) == 4'hF);
  wire gate = drain_pending & (tag_marker | tag_last);
  wire room = cost_mode | (({1'b0, sample_flight} + {1'b0, out_count}) < OUT_DEPTH);
  wire combine = info_valid & lanes_ready & ~(cost_mode & ~tag_marker & hazard) & ~(cost_mode & gate)
      & room & ~abort;
  assign info_ready = combine;
  assign ret_pop = combine ? (use_lane & ~share_lane) : 4'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) recent_valid <= {HAZARD{1'b0}};
    else recent_valid <= {recent_valid[HAZARD-2:0], combine & ~tag_marker};
  end

  always @(posedge clk) recent_pixel <= {recent_pixel[6*HAZARD-7:0], tag_pixel};

  // NEIGHBOURS
  wire [511:0] lane_word[0:3];
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_word
      reg  [511:0] last_word;
      wire [511:0] fresh = share_lane[g] ? last_word : ret_data[512*g+:512];
      assign lane_word[g] = use_lane[g] ? fresh : 512'd0;
      always @(posedge clk) if (combine & use_lane[g]) last_word <= fresh;
    end
  endgenerate

  reg [511:0] f00;
  reg [511:0] f10;
  reg [511:0] f01;
  reg [511:0] f11;
  reg [ 63:0] h;
  always @(posedge clk) begin
    f00 <= lane_word[{y_odd, x_odd}];
    f10 <= lane_word[{y_odd, ~x_odd}];
    f01 <= lane_word[{~y_odd, x_odd}];
    f11 <= lane_word[{~y_odd, ~x_odd}];
    h   <= weights;
  end

  // TAG PIPE
  reg [T_ACC:0] pipe_valid;
  reg [TAG_W-1:0] pipe_tag[0:T_ACC];
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_valid <= {(T_ACC + 1) {1'b0}};
    else if (abort) pipe_valid <= {(T_ACC + 1) {1'b0}};
    else pipe_valid <= {pipe_valid[T_ACC-1:0], combine};
  end

  always @(posedge clk) begin
    pipe_tag[0] <= tag;
    for (stage = 1; stage <= T_ACC; stage = stage + 1) pipe_tag[stage] <= pipe_tag[stage-1];
  end

  // INTERPOLATION
  wire [511:0] sample;
  wire [511:0] f10_aligned;
  wire [511:0] f11_aligned;
  wire [ 31:0] h_rest_aligned;

  bw_smp_delay #(
      .W(1024 + 32),
      .N(L_MAC)
  ) u_second_delay (
      .clk(clk),
      .in ({h[63:48], h[31:16], f11, f10}),
      .out({h_rest_aligned, f11_aligned, f10_aligned})
  );

  // The channels come in groups of eight, which the layout places as macros.
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_group
      bw_smp_channels u_channels (
          .clk         (clk),
          .rst_n       (rst_n),
          .weight_first({h[47:32], h[15:0]}),
          .weight_rest (h_rest_aligned),
          .f00         (f00[128*g+:128]),
          .f01         (f01[128*g+:128]),
          .f10         (f10_aligned[128*g+:128]),
          .f11         (f11_aligned[128*g+:128]),
          .sample      (sample[128*g+:128])
      );
    end
  endgenerate

  // Index i of the tag pipe is i + 1 cycles after the combine cycle. Each stage reads only the
  // tag fields it needs.
  wire smp_valid = pipe_valid[T_SMP];
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] smp_tag = pipe_tag[T_SMP];
  // verilator lint_on UNUSEDSIGNAL
  wire smp_marker = smp_tag[21];
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] pre_tag = pipe_tag[T_SMP-2];
  // verilator lint_on UNUSEDSIGNAL

  // REFERENCE READ
  // Read two cycles ahead and register the word, off the macro output mux.
  reg [511:0] ref_word;
  assign ref_rd_en   = pipe_valid[T_SMP-2] & cost_mode;
  assign ref_rd_addr = {pre_tag[22], pre_tag[15:10], pre_tag[18:16]};
  always @(posedge clk) ref_word <= ref_rd_data;

  // MATCHING SCORE
  wire [31:0] partial;
  bw_smp_dot u_dot (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (1'b1),
      .a        (ref_word),
      .b        (sample),
      .out_valid(),
      .y        (partial)
  );

  // The running score is read a cycle ahead of the adder and written a cycle after it, so the
  // hazard check above keeps the same pixel L_ADD + 2 cycles apart.
  wire dot_valid = pipe_valid[T_DOT];
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] before_tag = pipe_tag[T_DOT-1];
  // verilator lint_on UNUSEDSIGNAL
  reg [31:0] accum[0:63];
  reg [31:0] accum_in;
  wire [31:0] accum_sum;

  always @(posedge clk) accum_in <= before_tag[19] ? 32'h0000_0000 : accum[before_tag[15:10]];

  bw_fp32_add u_accum (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (dot_valid),
      .a        (accum_in),
      .b        (partial),
      .out_valid(),
      .y        (accum_sum)
  );

  wire acc_valid = pipe_valid[T_ACC];
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] acc_tag = pipe_tag[T_ACC];
  // verilator lint_on UNUSEDSIGNAL
  wire acc_item = acc_valid & ~acc_tag[21] & cost_mode;
  wire acc_final = acc_item & acc_tag[20];
  wire acc_marker = acc_valid & acc_tag[21] & cost_mode;

  always @(posedge clk) begin
    if (acc_item) accum[acc_tag[15:10]] <= accum_sum;
  end

  // STAGING
  wire [511:0] staged;
  reg drain_bank;
  reg [6:0] drain_next;  // next pixel to read
  reg [5:0] drain_pixel;  // pixel at the staging output
  wire drain_read;
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_stage
      bw_ram_1r1w #(
          .DEPTH(64),
          .WIDTH(32)
      ) u_bank (
          .clk    (clk),
          .wr_en  (acc_final & (acc_tag[3:0] == g)),
          .wr_addr(acc_tag[15:10]),
          .wr_data(accum_sum),
          .rd_en  (drain_read),
          .rd_addr(drain_next[5:0]),
          .rd_data(staged[32*g+:32])
      );
    end
  endgenerate

  // DRAIN
  // One score word a cycle: the staging read of the next pixel overlaps the write of this one.
  reg drain_busy;
  reg drain_have;
  reg [3:0] drain_block;
  // verilator lint_off UNUSEDSIGNAL
  wire [8:0] window_full = hyps >> log2r;
  // verilator lint_on UNUSEDSIGNAL
  wire [7:0] window_len = window_full[7:0];  // at most 128, since R is 2 or more
  wire [4:0] words_per_pixel = hyps[8:4];
  wire [6:0] drain_npix = npix[7*drain_bank+:7];
  wire [12:0] drain_w_base = w_base[13*drain_bank+:13];
  wire [12:0] drain_w_len = w_len[13*drain_bank+:13];
  wire [63:0] drain_hit = pixel_hit[64*drain_bank+:64];
  wire [511:0] drain_start = pixel_start[512*drain_bank+:512];
  wire [10:0] drain_offset = drain_pixel * words_per_pixel + {7'd0, drain_block};
  wire drain_inside = {2'd0, drain_offset} < drain_w_len;
  wire [12:0] drain_addr = drain_w_base + {2'd0, drain_offset};

  reg [511:0] drain_word;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      if (!drain_hit[drain_pixel] ||
          (({drain_block, lane[3:0]} - drain_start[8*drain_pixel+:8]) < window_len))
        drain_word[32*lane+:32] = staged[32*lane+:32];
      else drain_word[32*lane+:32] = BW_SMP_MINUS_INF;
    end
  end

  wire drain_write = drain_have & drain_inside;
  wire drain_step = drain_have & (~drain_inside | wr_ready);
  wire drain_more = drain_next != drain_npix;
  assign drain_read = drain_busy & drain_more & (~drain_have | drain_step);
  wire drain_end = drain_busy & ~drain_more & (~drain_have | drain_step);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_busy    <= 1'b0;
      drain_have    <= 1'b0;
      drain_pending <= 1'b0;
    end else if (abort) begin
      drain_busy    <= 1'b0;
      drain_have    <= 1'b0;
      drain_pending <= 1'b0;
    end else begin
      if (combine & tag_marker & cost_mode) drain_pending <= 1'b1;
      if (~drain_busy & acc_marker) drain_busy <= 1'b1;
      else if (drain_end) begin
        drain_busy    <= 1'b0;
        drain_pending <= 1'b0;
      end
      if (drain_read) drain_have <= 1'b1;
      else if (drain_step) drain_have <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (~drain_busy & acc_marker) begin
      drain_next  <= 7'd0;
      drain_block <= acc_tag[7:4];
      drain_bank  <= acc_tag[22];
    end else if (drain_read) begin
      drain_next  <= drain_next + 7'd1;
      drain_pixel <= drain_next[5:0];
    end
  end

  // SAMPLE RESULTS
  wire smp_bank = smp_tag[22];
  wire [7:0] sample_index = smp_tag[7:0] - k_first[8*smp_bank+:8];
  wire [7:0] view_row = smp_tag[15:10] * views + {6'd0, smp_tag[9:8]} - 8'd1;
  wire [16:0] plane_count = {9'd0, k_count_m1[8*smp_bank+:8]} + 17'd1;
  wire [16:0] plane_index = {9'd0, view_row} * plane_count + {9'd0, sample_index};
  wire [20:0] sample_offset = plane_index * slices + {18'd0, smp_tag[18:16]};
  wire sample_inside = sample_offset < {8'd0, w_len[13*smp_bank+:13]};
  wire [12:0] sample_addr = w_base[13*smp_bank+:13] + sample_offset[12:0];
  wire sample_push = smp_valid & ~smp_marker & ~cost_mode;

  wire out_valid;
  wire [526:0] out_head;
  wire out_pop = out_valid & (~out_head[525] | wr_ready);
  bw_smp_queue #(
      .W    (527),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (sample_push),
      .in_ready (),
      .in_data  ({smp_bank, sample_inside, sample_addr, sample}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data (out_head),
      .count    (out_count)
  );

  // Queued results of each bank, so that an operation retires only after its own writes.
  reg [4:0] out_held[0:1];
  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_held[0] <= 5'd0;
      out_held[1] <= 5'd0;
    end else if (abort) begin
      out_held[0] <= 5'd0;
      out_held[1] <= 5'd0;
    end else begin
      for (b = 0; b < 2; b = b + 1)
      out_held[b] <= out_held[b] + {4'd0, sample_push & (smp_bank == b[0])}
          - {4'd0, out_pop & (out_head[526] == b[0])};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sample_flight <= 5'd0;
    else if (abort) sample_flight <= 5'd0;
    else
      sample_flight <= sample_flight + {4'd0, combine & ~cost_mode} - {4'd0, smp_valid & ~cost_mode};
  end

  // WRITE PORT
  assign wr_valid = cost_mode ? drain_write : (out_valid & out_head[525]);
  assign wr_addr = cost_mode ? drain_addr : out_head[524:512];
  assign wr_data = cost_mode ? drain_word : out_head[511:0];
  assign wr_bank = cost_mode ? drain_bank : out_head[526];

  assign fault_range = (drain_have & ~drain_inside & cost_mode)
      | (out_valid & ~out_head[525] & ~cost_mode);
  assign fault_bank = wr_bank;
  assign perf_slice = smp_valid & ~smp_marker;
  assign busy = (pipe_valid != {(T_ACC + 1) {1'b0}}) | drain_busy | drain_pending | out_valid;

  // BUSY BY BANK
  reg [1:0] stage_bank;
  always @(*) begin
    stage_bank = 2'b00;
    for (stage = 0; stage <= T_ACC; stage = stage + 1)
    if (pipe_valid[stage]) stage_bank[pipe_tag[stage][22]] = 1'b1;
  end

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_bank_busy
      assign bank_busy[k] = stage_bank[k] | (drain_busy & (drain_bank == k)) | (out_held[k] != 5'd0);
    end
  endgenerate

endmodule
