// Tap-cache tags of one bank group: two ways, line pins and fill state.
module bw_smp_tagset (
    input         clk,
    input         rst_n,
    input         invalidate,
    input         clear_pins,
    // lookup
    input  [ 5:0] look_set,          // masked to the region's sets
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
  localparam REF_W = 11;  // pins of one line, up to every tap in the queue

  reg [SLOTS-1:0] line_valid;
  reg [SLOTS-1:0] line_zero;
  reg [SLOTS-1:0] line_pending;
  reg [15:0] line_key[0:SLOTS-1];
  reg [REF_W-1:0] line_refs[0:SLOTS-1];
  reg [63:0] set_lru;  // way that was used least recently

  // PENDING UPDATE
  // A line allocated by a lookup is written into the slot tables a cycle late, because the lookup
  // decides it too late in its own cycle to reach every slot. A lookup in the next cycle reads the
  // pending line through the bypass below. The way used last goes into set_lru the same way.
  reg upd_alloc;
  reg upd_valid;  // the allocation was not invalidated in its own cycle
  reg [6:0] upd_slot;
  reg [15:0] upd_key;
  reg upd_zero;
  reg lru_pend;
  reg [5:0] lru_pend_set;
  reg lru_pend_way;

  // LOOKUP
  wire [5:0] set = look_set;
  wire [6:0] slot0 = {set, 1'b0};
  wire [6:0] slot1 = {set, 1'b1};
  wire upd0 = upd_alloc & (upd_slot == slot0);
  wire upd1 = upd_alloc & (upd_slot == slot1);
  wire valid0 = upd0 ? upd_valid : line_valid[slot0];
  wire valid1 = upd1 ? upd_valid : line_valid[slot1];
  wire [15:0] key0 = upd0 ? upd_key : line_key[slot0];
  wire [15:0] key1 = upd1 ? upd_key : line_key[slot1];
  wire zero0 = upd0 ? upd_zero : line_zero[slot0];
  wire zero1 = upd1 ? upd_zero : line_zero[slot1];
  wire pending0 = upd0 ? ~upd_zero : line_pending[slot0];
  wire pending1 = upd1 ? ~upd_zero : line_pending[slot1];
  wire hit0 = valid0 & (key0 == look_key);
  wire hit1 = valid1 & (key1 == look_key);
  // A pin counts a cycle late, so the slot pinned last cycle is not free yet.
  reg pin_q;
  reg [6:0] pin_slot_q;
  wire held0 = pin_q & (pin_slot_q == slot0);
  wire held1 = pin_q & (pin_slot_q == slot1);
  wire free0 = ~valid0 | (~pending0 & ~held0 & (line_refs[slot0] == {REF_W{1'b0}}));
  wire free1 = ~valid1 | (~pending1 & ~held1 & (line_refs[slot1] == {REF_W{1'b0}}));
  wire lru_way = (lru_pend & (lru_pend_set == set)) ? lru_pend_way : set_lru[set];

  reg victim_way;
  always @(*) begin
    if (~valid0) victim_way = 1'b0;
    else if (~valid1) victim_way = 1'b1;
    else if (lru_way ? free1 : free0) victim_way = lru_way;
    else victim_way = ~lru_way;
  end

  assign look_hit = hit0 | hit1;
  assign look_hit_slot = hit1 ? slot1 : slot0;
  assign look_hit_zero = hit1 ? zero1 : zero0;
  assign look_victim_ok = free0 | free1;
  assign look_victim_slot = {set, victim_way};

  wire use_valid = acquire | allocate;
  wire [6:0] use_slot = allocate ? look_victim_slot : look_hit_slot;
  wire pin = (acquire & ~look_hit_zero & ~share) | (allocate & ~allocate_zero);

  // SLOT STATE
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid   <= {SLOTS{1'b0}};
      line_pending <= {SLOTS{1'b0}};
      pin_q        <= 1'b0;
      upd_alloc    <= 1'b0;
      lru_pend     <= 1'b0;
      for (i = 0; i < SLOTS; i = i + 1) line_refs[i] <= {REF_W{1'b0}};
    end else begin
      upd_alloc <= allocate;
      lru_pend  <= use_valid;

      if (invalidate) line_valid <= {SLOTS{1'b0}};
      else if (upd_alloc & upd_valid) line_valid[upd_slot] <= 1'b1;

      pin_q <= pin & ~clear_pins;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (clear_pins) line_refs[i] <= {REF_W{1'b0}};
        else
          line_refs[i] <= line_refs[i] + {{(REF_W - 1) {1'b0}}, pin_q & (pin_slot_q == i[6:0])}
            - {{(REF_W - 1) {1'b0}}, release_valid & (release_slot == i[6:0])};
      end

      if (upd_alloc) line_pending[upd_slot] <= ~upd_zero;
      if (fill_done) line_pending[fill_slot] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    pin_slot_q <= use_slot;
    upd_valid <= ~invalidate;
    upd_slot <= use_slot;
    upd_key <= look_key;
    upd_zero <= allocate_zero;
    lru_pend_set <= set;
    lru_pend_way <= ~use_slot[0];
    if (upd_alloc) begin
      line_key[upd_slot]  <= upd_key;
      line_zero[upd_slot] <= upd_zero;
    end
    if (lru_pend) set_lru[lru_pend_set] <= lru_pend_way;
  end

  assign query_pending = (upd_alloc & ~upd_zero & (upd_slot == query_slot)) | line_pending[query_slot];
  assign busy = (upd_alloc & ~upd_zero) | (line_pending != {SLOTS{1'b0}});

endmodule
