// Tap-cache tags of one bank group: eight ways, exact LRU, line pins and fill state.
module bw_smp_tagset (
    input         clk,
    input         rst_n,
    input         invalidate,
    input         clear_pins,
    // lookup
    input  [ 3:0] look_set,          // masked to the region's sets
    input  [ 7:0] look_ways,         // ways that the region holds
    input  [15:0] look_key,
    output        look_hit,
    output [ 6:0] look_hit_slot,
    output        look_hit_zero,
    output        look_victim_ok,
    output [ 6:0] look_victim_slot,
    // updates
    input         acquire,           // pin the hit line
    input         share,             // unless the word comes from the previous tap
    input         allocate,          // take the victim for a new line
    input         allocate_zero,
    input         release_valid,
    input  [ 6:0] release_slot,
    input         fill_done,
    input  [ 6:0] fill_slot,
    // head of the tap queue
    input  [ 6:0] query_slot,
    output        query_pending,
    output        busy
);
  localparam SLOTS = 128;
  localparam SETS = 16;
  localparam WAYS = 8;
  localparam REF_W = 11;  // pins of one line, up to every tap in the queue

  reg [SLOTS-1:0] line_valid;
  reg [SLOTS-1:0] line_zero;
  reg [SLOTS-1:0] line_pending;
  reg [SLOTS-1:0] line_pinned;  // line_refs is not zero
  reg [15:0] line_key[0:SLOTS-1];
  reg [REF_W-1:0] line_refs[0:SLOTS-1];
  reg [3*WAYS-1:0] set_rank[0:SETS-1];  // 0 for the way used last, 7 for the least recent

  // PENDING UPDATE
  // A line allocated by a lookup is written into the slot tables a cycle late, because the lookup
  // decides it too late in its own cycle to reach every slot. A lookup in the next cycle reads the
  // pending line through the bypass below. The ranks of the set used last are moved the same way.
  reg upd_alloc;
  reg upd_valid;  // the allocation was not invalidated in its own cycle
  reg [6:0] upd_slot;
  reg [15:0] upd_key;
  reg upd_zero;
  reg rank_pend;
  reg [3:0] rank_pend_set;
  reg [2:0] rank_pend_way;

  // A pin counts a cycle late, so the slot pinned last cycle is not free yet.
  reg pin_q;
  reg [6:0] pin_slot_q;

  // LOOKUP
  wire [3:0] set = look_set;
  wire [3*WAYS-1:0] stored_rank = set_rank[set];
  wire rank_bypass = rank_pend & (rank_pend_set == set);
  wire [2:0] moved_rank = stored_rank[3*rank_pend_way+:3];

  reg [WAYS-1:0] way_hit;
  reg [WAYS-1:0] way_free;
  reg [WAYS-1:0] way_empty;
  reg [WAYS-1:0] way_zero;
  reg [3*WAYS-1:0] way_rank;
  reg [6:0] way_slot;
  reg way_valid;
  reg way_pending;
  reg [15:0] way_key;
  reg [2:0] rank;
  integer w;
  always @(*) begin
    for (w = 0; w < WAYS; w = w + 1) begin
      way_slot = {set, w[2:0]};
      way_valid = line_valid[way_slot];
      way_key = line_key[way_slot];
      way_zero[w] = line_zero[way_slot];
      way_pending = line_pending[way_slot];
      if (upd_alloc & (upd_slot == way_slot)) begin
        way_valid = upd_valid;
        way_key = upd_key;
        way_zero[w] = upd_zero;
        way_pending = ~upd_zero;
      end
      way_hit[w] = look_ways[w] & way_valid & (way_key == look_key);
      way_empty[w] = look_ways[w] & ~way_valid;
      way_free[w] = look_ways[w] & (~way_valid | (~way_pending & ~line_pinned[way_slot]
          & ~(pin_q & (pin_slot_q == way_slot))));
      rank = stored_rank[3*w+:3];
      if (rank_bypass) begin
        if (w[2:0] == rank_pend_way) rank = 3'd0;
        else if (rank < moved_rank) rank = rank + 3'd1;
      end
      way_rank[3*w+:3] = rank;
    end
  end

  // The hit way and the first empty way.
  reg [2:0] hit_way;
  reg [2:0] empty_way;
  integer e;
  always @(*) begin
    hit_way   = 3'd0;
    empty_way = 3'd0;
    for (e = WAYS - 1; e >= 0; e = e - 1) begin
      if (way_hit[e]) hit_way = e[2:0];
      if (way_empty[e]) empty_way = e[2:0];
    end
  end

  // Among free ways the least recent one. Ranks are a permutation, so at most one way matches.
  reg [WAYS-1:0] rank_level[0:WAYS-1];  // ways of each rank that are free
  reg [2:0] oldest_way;
  integer r;
  integer o;
  always @(*) begin
    for (r = 0; r < WAYS; r = r + 1) begin
      for (o = 0; o < WAYS; o = o + 1)
      rank_level[r][o] = way_free[o] & (way_rank[3*o+:3] == r[2:0]);
    end
    oldest_way = 3'd0;
    for (r = 0; r < WAYS; r = r + 1) begin
      if (rank_level[r] != {WAYS{1'b0}}) begin
        oldest_way = 3'd0;
        for (o = 0; o < WAYS; o = o + 1) if (rank_level[r][o]) oldest_way = o[2:0];
      end
    end
  end

  wire [2:0] victim_way = (way_empty != {WAYS{1'b0}}) ? empty_way : oldest_way;

  assign look_hit = way_hit != {WAYS{1'b0}};
  assign look_hit_slot = {set, hit_way};
  assign look_hit_zero = way_zero[hit_way];
  assign look_victim_ok = way_free != {WAYS{1'b0}};
  assign look_victim_slot = {set, victim_way};

  wire use_valid = acquire | allocate;
  wire [6:0] use_slot = allocate ? look_victim_slot : look_hit_slot;
  wire pin = (acquire & ~look_hit_zero & ~share) | (allocate & ~allocate_zero);

  // SLOT STATE
  reg [REF_W-1:0] refs_next[0:SLOTS-1];
  integer i;
  always @(*) begin
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (clear_pins) refs_next[i] = {REF_W{1'b0}};
      else
        refs_next[i] = line_refs[i] + {{(REF_W - 1) {1'b0}}, pin_q & (pin_slot_q == i[6:0])}
          - {{(REF_W - 1) {1'b0}}, release_valid & (release_slot == i[6:0])};
    end
  end

  integer n;
  integer u;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid   <= {SLOTS{1'b0}};
      line_pending <= {SLOTS{1'b0}};
      line_pinned  <= {SLOTS{1'b0}};
      pin_q        <= 1'b0;
      upd_alloc    <= 1'b0;
      rank_pend    <= 1'b0;
      for (n = 0; n < SLOTS; n = n + 1) line_refs[n] <= {REF_W{1'b0}};
      for (n = 0; n < SETS; n = n + 1)
      set_rank[n] <= {3'd7, 3'd6, 3'd5, 3'd4, 3'd3, 3'd2, 3'd1, 3'd0};
    end else begin
      upd_alloc <= allocate;
      rank_pend <= use_valid;

      if (invalidate) line_valid <= {SLOTS{1'b0}};
      else if (upd_alloc & upd_valid) line_valid[upd_slot] <= 1'b1;

      pin_q <= pin & ~clear_pins;
      for (n = 0; n < SLOTS; n = n + 1) begin
        line_refs[n]   <= refs_next[n];
        line_pinned[n] <= refs_next[n] != {REF_W{1'b0}};
      end

      if (upd_alloc) line_pending[upd_slot] <= ~upd_zero;
      if (fill_done) line_pending[fill_slot] <= 1'b0;

      // The way used moves to rank 0 and the ways more recent than it move down by one.
      if (rank_pend) begin
        for (u = 0; u < WAYS; u = u + 1) begin
          if (u[2:0] == rank_pend_way) set_rank[rank_pend_set][3*u+:3] <= 3'd0;
          else if (set_rank[rank_pend_set][3*u+:3] < set_rank[rank_pend_set][3*rank_pend_way+:3])
            set_rank[rank_pend_set][3*u+:3] <= set_rank[rank_pend_set][3*u+:3] + 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    pin_slot_q <= use_slot;
    upd_valid <= ~invalidate;
    upd_slot <= use_slot;
    upd_key <= look_key;
    upd_zero <= allocate_zero;
    rank_pend_set <= set;
    rank_pend_way <= use_slot[2:0];
    if (upd_alloc) begin
      line_key[upd_slot]  <= upd_key;
      line_zero[upd_slot] <= upd_zero;
    end
  end

  assign query_pending = (upd_alloc & ~upd_zero & (upd_slot == query_slot)) | line_pending[query_slot];
  assign busy = (upd_alloc & ~upd_zero) | (line_pending != {SLOTS{1'b0}});

endmodule
