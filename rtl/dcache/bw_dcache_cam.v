// Depth-cache entries, lagged commit queue, lookup and exact LRU ranks.
module bw_dcache_cam #(
    parameter ENTRIES  = 64,
    parameter QUEUE_AW = 8,
    parameter RING_AW  = 7
) (
    input             clk,
    input             rst_n,
    input             flush,
    input      [ 7:0] lag,
    input      [ 5:0] ham_thresh,
    input      [ 8:0] hyps,
    input      [ 1:0] log2r,
    input      [31:0] invd_scale,
    input      [31:0] invd_offset,
    input             sig_valid,
    output            sig_ready,
    input      [31:0] sig_data,
    input      [16:0] sig_seq,
    input             sig_null,
    input             fault_pending,
    input             commit_valid,
    output            commit_ready,
    input      [16:0] commit_seq,
    input      [31:0] commit_depth,
    input             commit_null,
    output            win_valid,
    input             win_ready,
    output            win_hit,
    output     [ 7:0] win_start,
    output reg        perf_lookup,
    output reg        perf_hit
);
  `include "bw_defs.vh"
  `include "bw_fp.vh"

  localparam IW = $clog2(ENTRIES);
  // verilator lint_off WIDTHTRUNC
  localparam [5:0] RANK_LAST = ENTRIES - 1;  // at most 63
  // verilator lint_on WIDTHTRUNC
  localparam CONV_LAT = BW_FP32_RECIP_LAT + BW_FP32_FMA_LAT;
  localparam QUEUE_DEPTH = 1 << QUEUE_AW;
  localparam QUEUE_W = 17 + 12 + 1;  // seq, xi, null
  localparam [6:0] DIST_NONE = 7'h7F;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_WAIT_COMMIT = 3'd1;
  localparam [2:0] ST_READ_COMMIT = 3'd2;
  localparam [2:0] ST_MATCH = 3'd3;
  localparam [2:0] ST_APPLY = 3'd4;
  localparam [2:0] ST_LOOK = 3'd5;
  localparam [2:0] ST_SEARCH = 3'd6;

  // COMMIT CONVERSION
  reg [QUEUE_AW:0] queue_count;
  reg [4:0] conv_count;
  reg [CONV_LAT-1:0] conv_valid;
  reg [17:0] conv_tag[0:CONV_LAT-1];  // seq, null
  wire commit_room = (queue_count + {{(QUEUE_AW - 4) {1'b0}}, conv_count}) < QUEUE_DEPTH;

  // A pending fault stops issue, so an older REDUCE could wait for room that only younger lookups
  // make. Every commit is taken and dropped then, and the job is aborted anyway.
  assign commit_ready = ~flush & (commit_room | fault_pending);
  wire commit_take = commit_valid & ~flush & commit_room & ~fault_pending;

  wire recip_valid;
  wire [31:0] recip_value;
  wire [31:0] position;

  bw_fp32_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (commit_take),
      .a        (commit_depth),
      .out_valid(recip_valid),
      .y        (recip_value)
  );

  bw_fp32_fma u_position (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (recip_valid),
      .a        (recip_value),
      .b        (invd_scale),
      .c        (invd_offset),
      .out_valid(),
      .y        (position)
  );

  wire [11:0] position_floor;
  bw_dcache_floor u_floor (
      .value (position),
      .result(position_floor)
  );

  integer stage;
  wire conv_done = conv_valid[CONV_LAT-1];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_valid <= {CONV_LAT{1'b0}};
      conv_count <= 5'd0;
    end else if (flush) begin
      conv_valid <= {CONV_LAT{1'b0}};
      conv_count <= 5'd0;
    end else begin
      conv_valid <= {conv_valid[CONV_LAT-2:0], commit_take};
      conv_count <= conv_count + {4'd0, commit_take} - {4'd0, conv_done};
    end
  end

  always @(posedge clk) begin
    conv_tag[0] <= {commit_seq, commit_null};
    for (stage = 1; stage < CONV_LAT; stage = stage + 1) conv_tag[stage] <= conv_tag[stage-1];
  end

  // COMMIT QUEUE
  reg [QUEUE_AW-1:0] queue_wr;
  reg [QUEUE_AW-1:0] queue_rd;
  wire queue_pop;
  wire queue_read;
  // verilator lint_off UNUSEDSIGNAL
  // The queued sequence number is compared with the expected commit by the bound checker.
  wire [QUEUE_W-1:0] queue_head;
  // verilator lint_on UNUSEDSIGNAL
  wire [16:0] conv_seq = conv_tag[CONV_LAT-1][17:1];
  wire conv_null = conv_tag[CONV_LAT-1][0];

  bw_ram_1r1w #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(QUEUE_W)
  ) u_queue (
      .clk    (clk),
      .wr_en  (conv_done & ~flush),
      .wr_addr(queue_wr),
      .wr_data({conv_seq, position_floor, conv_null}),
      .rd_en  (queue_read),
      .rd_addr(queue_rd),
      .rd_data(queue_head)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr <= {QUEUE_AW{1'b0}};
      queue_rd <= {QUEUE_AW{1'b0}};
      queue_count <= {(QUEUE_AW + 1) {1'b0}};
    end else if (flush) begin
      queue_wr <= {QUEUE_AW{1'b0}};
      queue_rd <= {QUEUE_AW{1'b0}};
      queue_count <= {(QUEUE_AW + 1) {1'b0}};
    end else begin
      if (conv_done) queue_wr <= queue_wr + 1'b1;
      if (queue_pop) queue_rd <= queue_rd + 1'b1;
      queue_count <= queue_count + {{QUEUE_AW{1'b0}}, conv_done} - {{QUEUE_AW{1'b0}}, queue_pop};
    end
  end

  // ENTRIES
  reg [ENTRIES-1:0] entry_valid;
  reg [31:0] entry_sig[0:ENTRIES-1];
  reg [11:0] entry_xi[0:ENTRIES-1];
  reg [5:0] entry_rank[0:ENTRIES-1];

  // LOOKUP STATE
  reg [2:0] state;
  reg [16:0] look_seq;
  reg [31:0] look_sig;
  reg look_null;
  reg commit_void;
  reg [31:0] commit_sig;
  reg [11:0] commit_xi;
  reg match_any;
  reg [IW-1:0] match_index;
  reg free_any;
  reg [IW-1:0] free_index;
  reg [IW-1:0] lru_index;
  reg search_start;

  // SIGNATURE RING
  wire [32:0] ring_data;
  // verilator lint_off UNUSEDSIGNAL
  wire [16:0] commit_number = look_seq - {9'd0, lag};  // ring index uses the low bits
  // verilator lint_on UNUSEDSIGNAL
  wire ring_write = state == ST_LOOK;  // commits read in other states, so one port serves both
  bw_ram_sp #(
      .DEPTH(1 << RING_AW),
      .WIDTH(33)
  ) u_ring (
      .clk  (clk),
      .ce   (ring_write | queue_read),
      .we   (ring_write),
      .addr (ring_write ? look_seq[RING_AW-1:0] : commit_number[RING_AW-1:0]),
      .wdata({~look_null, look_sig}),
      .rdata(ring_data)
  );

  // WINDOW QUEUE
  reg [8:0] win_queue[0:1];
  reg win_wr;
  reg win_rd;
  reg [1:0] win_count;
  wire win_push;
  wire [8:0] win_push_data;
  wire win_pop = win_valid & win_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr <= 1'b0;
      win_rd <= 1'b0;
      win_count <= 2'd0;
    end else if (flush) begin
      win_wr <= 1'b0;
      win_rd <= 1'b0;
      win_count <= 2'd0;
    end else begin
      if (win_push) win_wr <= ~win_wr;
      if (win_pop) win_rd <= ~win_rd;
      win_count <= win_count + {1'b0, win_push} - {1'b0, win_pop};
    end
  end

  always @(posedge clk) begin
    if (win_push) win_queue[win_wr] <= win_push_data;
  end

  assign win_valid = win_count != 2'd0;
  assign win_hit   = win_queue[win_rd][8];
  assign win_start = win_queue[win_rd][7:0];

  // SEARCH
  wire [ENTRIES*7-1:0] distances;
  genvar entry;
  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_distance
      wire [5:0] ones;
      bw_popcount #(
          .W(32)
      ) u_count (
          .in   (entry_sig[entry] ^ look_sig),
          .count(ones)
      );
      assign distances[7*entry+:7] = entry_valid[entry] ? {1'b0, ones} : DIST_NONE;
    end
  endgenerate

  reg [ENTRIES*7-1:0] distance_q;
  always @(posedge clk) begin
    if (state == ST_LOOK) distance_q <= distances;
  end

  wire tree_valid;
  wire [6:0] tree_min;
  wire [IW-1:0] tree_index;
  bw_min_tree #(
      .N     (ENTRIES),
      .DW    (7),
      .STAGES(2)
  ) u_min (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (search_start),
      .in_vals  (distance_q),
      .out_valid(tree_valid),
      .out_min  (tree_min),
      .out_idx  (tree_index)
  );

  wire search_done = (state == ST_SEARCH) & tree_valid & ~search_start;
  wire look_hit = search_done & (tree_min <= {1'b0, ham_thresh});

  // WINDOW
  wire [8:0] window_len = hyps >> log2r;
  wire [8:0] window_max = hyps - window_len;
  wire [12:0] xi_wide = {entry_xi[tree_index][11], entry_xi[tree_index]};
  wire [12:0] start_raw = xi_wide + 13'd1 - {5'd0, window_len[8:1]};
  wire [7:0] start_clamped = start_raw[12] ? 8'd0 :
      (start_raw > {4'd0, window_max}) ? window_max[7:0] : start_raw[7:0];

  assign win_push = ((state == ST_LOOK) & look_null) | search_done;
  assign win_push_data = look_hit ? {1'b1, start_clamped} : 9'd0;

  // COMMIT TARGET
  integer index;
  reg comb_match_any;
  reg [IW-1:0] comb_match_index;
  reg comb_free_any;
  reg [IW-1:0] comb_free_index;
  reg [IW-1:0] comb_lru_index;
  always @(*) begin
    comb_match_any = 1'b0;
    comb_match_index = {IW{1'b0}};
    comb_free_any = 1'b0;
    comb_free_index = {IW{1'b0}};
    comb_lru_index = {IW{1'b0}};
    for (index = ENTRIES - 1; index >= 0; index = index - 1) begin
      if (entry_valid[index] & (entry_sig[index] == commit_sig)) begin
        comb_match_any   = 1'b1;
        comb_match_index = index[IW-1:0];
      end
      if (~entry_valid[index]) begin
        comb_free_any   = 1'b1;
        comb_free_index = index[IW-1:0];
      end
      if (entry_valid[index] & (entry_rank[index] == RANK_LAST)) comb_lru_index = index[IW-1:0];
    end
  end

  wire apply_commit = (state == ST_APPLY) & ~commit_void;
  wire [IW-1:0] target = match_any ? match_index : free_any ? free_index : lru_index;
  wire target_new = ~match_any & free_any;

  // FSM
  assign sig_ready  = (state == ST_IDLE) & ~flush & (win_count == 2'd0);
  assign queue_read = (state == ST_WAIT_COMMIT) & (queue_count != {(QUEUE_AW + 1) {1'b0}});
  assign queue_pop  = state == ST_READ_COMMIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      search_start <= 1'b0;
      perf_lookup <= 1'b0;
      perf_hit <= 1'b0;
    end else if (flush) begin
      state <= ST_IDLE;
      search_start <= 1'b0;
      perf_lookup <= 1'b0;
      perf_hit <= 1'b0;
    end else begin
      search_start <= state == ST_LOOK & ~look_null;
      perf_lookup <= search_done;
      perf_hit <= look_hit;
      case (state)
        ST_IDLE: begin
          if (sig_valid & sig_ready) state <= (sig_seq >= {9'd0, lag}) ? ST_WAIT_COMMIT : ST_LOOK;
        end
        // The commit may have been dropped under a pending fault, so the lookup goes on without it.
        ST_WAIT_COMMIT: begin
          if (queue_read) state <= ST_READ_COMMIT;
          else if (fault_pending) state <= ST_LOOK;
        end
        ST_READ_COMMIT: state <= ST_MATCH;
        ST_MATCH: state <= ST_APPLY;
        ST_APPLY: state <= ST_LOOK;
        ST_LOOK: state <= look_null ? ST_IDLE : ST_SEARCH;
        ST_SEARCH: if (search_done) state <= ST_IDLE;
        default: state <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (sig_valid & sig_ready) begin
      look_seq  <= sig_seq;
      look_sig  <= sig_data;
      look_null <= sig_null;
    end
    if (state == ST_READ_COMMIT) begin
      commit_void <= queue_head[0] | ~ring_data[32];
      commit_sig  <= ring_data[31:0];
      commit_xi   <= queue_head[12:1];
    end
    if (state == ST_MATCH) begin
      match_any <= comb_match_any;
      match_index <= comb_match_index;
      free_any <= comb_free_any;
      free_index <= comb_free_index;
      lru_index <= comb_lru_index;
    end
  end

  // ENTRY UPDATE
  wire touch = apply_commit | look_hit;
  wire [IW-1:0] touch_index = look_hit ? tree_index : target;
  wire touch_new = apply_commit & target_new;
  wire [5:0] touch_rank = entry_rank[touch_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
    end else if (flush) begin
      entry_valid <= {ENTRIES{1'b0}};
    end else if (apply_commit) begin
      entry_valid[target] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    for (index = 0; index < ENTRIES; index = index + 1) begin
      if (touch) begin
        if (index[IW-1:0] == touch_index) entry_rank[index] <= 6'd0;
        else if (entry_valid[index] & (touch_new | (entry_rank[index] < touch_rank)))
          entry_rank[index] <= entry_rank[index] + 6'd1;
      end
    end
    if (apply_commit) begin
      entry_sig[target] <= commit_sig;
      entry_xi[target]  <= commit_xi;
    end
  end

`ifdef BW_DCACHE_PROOF
  // PROOF PROPERTIES
  reg [16:0] applied;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) applied <= 17'd0;
    else if (flush) applied <= 17'd0;
    else if (state == ST_APPLY) applied <= applied + 17'd1;
  end

  integer j;
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      assert (queue_count + {{(QUEUE_AW - 4) {1'b0}}, conv_count} <= QUEUE_DEPTH);
      if (state == ST_READ_COMMIT) assert (queue_head[QUEUE_W-1:13] == commit_number);
      if (state == ST_LOOK)
        assert (applied == ((look_seq >= {9'd0, lag}) ? look_seq - {9'd0, lag} + 17'd1 : 17'd0));
      if (search_done) begin
        for (j = 0; j < ENTRIES; j = j + 1) begin
          assert (distance_q[7*j+:7] >= tree_min);
          if (j < tree_index) assert (distance_q[7*j+:7] != tree_min);
        end
      end
    end
  end
`endif

endmodule
