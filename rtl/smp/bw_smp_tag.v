// Tap-cache tag stage: line lookup per bank group, victim choice and fill requests.
module bw_smp_tag #(
    parameter TAG_W   = 23,
    parameter ENTRY_W = 137
) (
    input                clk,
    input                rst_n,
    input                abort,
    input                invalidate,
    input                clear_pins,
    // operation and job parameters
    input  [        8:0] map_w,
    input  [        8:0] map_h,
    input  [        3:0] slices,
    input  [       39:0] map_base,
    input  [       31:0] map_bytes,
    input  [       23:0] view_stride,
    input  [       12:0] rb_base,
    // verilator lint_off UNUSEDSIGNAL
    // The region length is a power of two from 64 words, so its low bits are zero.
    input  [       12:0] rb_len,
    // verilator lint_on UNUSEDSIGNAL
    // taps from the homography
    input                in_valid,
    output               in_ready,
    input  [  TAG_W-1:0] in_tag,
    input  [       16:0] in_x0,
    input  [       16:0] in_y0,
    input                in_zero,
    input  [       63:0] in_weights,
    // tap queue
    output               queue_valid,
    input                queue_ready,
    output [ENTRY_W-1:0] queue_entry,
    // line release and pending query from the lane stage
    input  [        3:0] release_valid,
    input  [       27:0] release_slot,
    input  [       27:0] query_slot,
    output [        3:0] query_pending,
    // fill stream
    output               fill_req_valid,
    input                fill_req_ready,
    output [       39:0] fill_req_addr,
    output [       12:0] fill_req_spm,
    input                fill_done_valid,
    input  [        1:0] fill_done_resp,
    output               fault_range,
    output               fault_range_bank,
    output [        1:0] fault_resp,
    output               fault_resp_bank,
    output               busy
);
  `include "bw_defs.vh"

  localparam FILL_W = 1 + 40 + 13 + 2 + 7;  // operation bank, address, region word, group, slot
  localparam FLIGHT_DEPTH = 64;

  // MAP GEOMETRY
  wire [7:0] quarter_w = map_w[8:1] + {7'd0, map_w[0]};
  wire [7:0] quarter_h = map_h[8:1] + {7'd0, map_h[0]};
  wire [5:0] lines_w = quarter_w[7:2] + {5'd0, quarter_w[1:0] != 2'd0};  // QWL
  wire [6:0] lines_h = quarter_h[7:1] + {6'd0, quarter_h[0]};  // QHL

  // Eight ways of sets of eight slots, or two or four ways in the two smallest regions.
  wire [4:0] region_sets = rb_len[12:8];
  wire [3:0] set_mask = region_sets[4] ? 4'hF : (region_sets[3:0] == 4'd0) ? 4'h0 : region_sets[3:0] - 4'd1;
  wire [7:0] way_mask = (region_sets != 5'd0) ? 8'hFF : rb_len[7] ? 8'h0F : 8'h03;

  // T0: PER-LANE LINE
  reg t_valid;
  reg [TAG_W-1:0] t_tag;
  reg [63:0] t_weights;
  reg t_x_odd;
  reg t_y_odd;
  reg [3:0] t_need;
  reg [3:0] t_done;
  reg [15:0] t_key[0:3];
  reg [3:0] t_set[0:3];
  reg [2:0] t_offset[0:3];
  reg [26:0] t_line[0:3];  // line number including the view offset
  reg [6:0] t_slot[0:3];
  reg [3:0] t_use;
  reg [3:0] t_same;  // lane word equal to the previous tap's
  reg [3:0] last_use;  // lanes that the previous tap read or shared

  wire t_finish;
  assign in_ready = ~t_valid | t_finish;
  wire take = in_valid & in_ready;

  wire [1:0] in_view = in_tag[9:8];
  wire [2:0] in_slice = in_tag[18:16];
  wire in_marker = in_tag[21];
  // verilator lint_off UNUSEDSIGNAL
  wire [4:0] view_slice_full = ({3'd0, in_view} - 5'd1) * {1'b0, slices} + {2'd0, in_slice};
  // verilator lint_on UNUSEDSIGNAL
  wire [3:0] view_slice = view_slice_full[3:0];  // set bits only

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lane
      wire [16:0] px = in_x0 + {16'd0, g[0] ^ in_x0[0]};
      wire [16:0] py = in_y0 + {16'd0, g[1] ^ in_y0[0]};
      wire in_map = ~in_zero & ~in_marker & ~px[16] & ~py[16] & (px < {8'd0, map_w}) & (py < {8'd0, map_h});
      wire [6:0] qx = px[7:1];
      wire [6:0] qy = py[7:1];
      wire [4:0] line_x = qx[6:2];
      wire [5:0] line_y = qy[6:1];
      wire [4:0] plane = {3'd0, g[1:0]} * {1'b0, slices} + {2'd0, in_slice};
      wire [11:0] plane_rows = plane * lines_h;
      wire [11:0] row = plane_rows + {6'd0, line_y};
      wire [17:0] line = row * lines_w + {13'd0, line_x};
      wire [25:0] view_lines = view_stride * in_view;

      // Neighbouring lines and the planes of one position fall into different sets, so that the
      // lines that a sweep holds at once spread over all sets.
      wire [3:0] set_hash = line_x[3:0] + {line_y[1:0], 2'd0} + {view_slice[2:0], 1'b0} + view_slice;

      // A tap whose word equals the previous tap's, in the same line, takes it from the previous read.
      // The line cannot change in between, because no other lookup comes between the two.
      always @(posedge clk) begin
        if (take) begin
          t_same[g] <= ({in_view, in_slice, line_y, line_x} == t_key[g]) & ({qy[0], qx[1:0]} == t_offset[g]);
          t_key[g] <= {in_view, in_slice, line_y, line_x};
          t_set[g] <= set_hash & set_mask;
          t_offset[g] <= {qy[0], qx[1:0]};
          t_line[g] <= {1'b0, view_lines} + {9'd0, line};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) t_need[g] <= 1'b0;
        else if (take) t_need[g] <= in_map;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) t_valid <= 1'b0;
    else if (abort) t_valid <= 1'b0;
    else if (take) t_valid <= 1'b1;
    else if (t_finish) t_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (take) begin
      t_tag <= in_tag;
      t_weights <= in_weights;
      t_x_odd <= in_x0[0];
      t_y_odd <= in_y0[0];
    end
  end

  // T1: LOOKUP
  wire fill_head_valid;
  wire [FILL_W-1:0] fill_head;
  wire flight_ready;
  wire flight_pop;
  wire [9:0] flight_head;
  wire flight_valid;
  wire [3:0] hit;
  wire [3:0] hit_zero;
  wire [3:0] victim_ok;
  wire [27:0] hit_slot;
  wire [27:0] victim_slot;
  wire [3:0] tagset_busy;
  wire [3:0] open = t_need & ~t_done;
  wire [3:0] miss = open & ~hit;

  // One miss per cycle, lowest group first.
  wire [3:0] miss_pick = miss & ~(miss - 4'd1);
  wire [1:0] pick_group = miss_pick[1] ? 2'd1 : miss_pick[2] ? 2'd2 : miss_pick[3] ? 2'd3 : 2'd0;
  wire [3:0] lane_inside;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_inside
      wire [35:0] line_end = {t_line[g] + 27'd1, 9'd0};
      assign lane_inside[g] = line_end <= {4'd0, map_bytes};
    end
  endgenerate
  wire pick_inside = lane_inside[pick_group];

  wire fill_push_ready;
  wire [3:0] acquire = t_valid ? (open & hit) : 4'd0;
  wire can_allocate = t_valid & (miss != 4'd0) & victim_ok[pick_group] & (fill_push_ready | ~pick_inside);
  wire [3:0] allocate = can_allocate ? miss_pick : 4'd0;
  wire fill_push = can_allocate & pick_inside;

  wire [3:0] done_next = t_done | acquire | allocate;
  wire [3:0] share = t_same & last_use;  // a hit that needs no pin and no read
  wire [3:0] alloc_zero = allocate & {4{~pick_inside}};
  assign t_finish = t_valid & ((done_next & t_need) == t_need) & queue_ready;

  // Settle the queue entry for lanes resolved this cycle.
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_lookup
      wire [6:0] fill_slot;
      wire fill_here;
      wire [6:0] release_here = release_slot[7*g+:7];

      bw_smp_tagset u_tags (
          .clk             (clk),
          .rst_n           (rst_n),
          .invalidate      (invalidate),
          .clear_pins      (clear_pins),
          .look_set        (t_set[g]),
          .look_ways       (way_mask),
          .look_key        (t_key[g]),
          .look_hit        (hit[g]),
          .look_hit_slot   (hit_slot[7*g+:7]),
          .look_hit_zero   (hit_zero[g]),
          .look_victim_ok  (victim_ok[g]),
          .look_victim_slot(victim_slot[7*g+:7]),
          .acquire         (acquire[g]),
          .share           (share[g]),
          .allocate        (allocate[g]),
          .allocate_zero   (alloc_zero[g]),
          .release_valid   (release_valid[g]),
          .release_slot    (release_here),
          .fill_done       (fill_here),
          .fill_slot       (fill_slot),
          .query_slot      (query_slot[7*g+:7]),
          .query_pending   (query_pending[g]),
          .busy            (tagset_busy[g])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          t_done[g] <= 1'b0;
          t_use[g]  <= 1'b0;
        end else if (take) begin
          t_done[g] <= 1'b0;
          t_use[g]  <= 1'b0;
        end else begin
          if (acquire[g] | allocate[g]) t_done[g] <= 1'b1;
          if (acquire[g]) t_use[g] <= ~hit_zero[g];
          if (allocate[g]) t_use[g] <= pick_inside;
        end
      end

      always @(posedge clk) begin
        if (acquire[g]) t_slot[g] <= hit_slot[7*g+:7];
        if (allocate[g]) t_slot[g] <= victim_slot[7*g+:7];
      end

      assign fill_here = flight_pop & (flight_head[8:7] == g[1:0]);
      assign fill_slot = flight_head[6:0];
    end
  endgenerate

  // QUEUE ENTRY
  // The entry carries slots and word offsets. The lanes add the region base after the queue.
  wire [ 3:0] use_now;
  wire [27:0] slot_now;
  wire [11:0] offset_now;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_entry
      assign use_now[g] = acquire[g] ? ~hit_zero[g] : allocate[g] ? pick_inside : t_use[g];
      assign slot_now[7*g+:7] = acquire[g] ? hit_slot[7*g+:7] : allocate[g] ? victim_slot[7*g+:7] : t_slot[g];
      assign offset_now[3*g+:3] = t_offset[g];
    end
  endgenerate

  wire [3:0] entry_use = use_now & t_need;
  wire [3:0] entry_share = entry_use & share;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_use <= 4'd0;
    else if (abort | invalidate) last_use <= 4'd0;
    else if (t_finish) last_use <= entry_use;
  end

  assign queue_valid = t_finish;
  assign queue_entry = {
    t_tag,  // marker, last, first, slice, pixel, view, k
    t_y_odd,
    t_x_odd,
    t_weights,
    offset_now,
    entry_share,
    slot_now,
    entry_use
  };

  // FILL REQUESTS
  // A fill request waits one cycle in a register before its queue, so that the lookup only loads
  // that register and not every word of the queue. Every lane's line address is formed beside the
  // lookup, which only selects among them, and the region word is added behind the register.
  wire [39:0] lane_addr[0:3];
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_fill_addr
      assign lane_addr[g] = map_base + {4'd0, t_line[g], 9'd0};
    end
  endgenerate
  wire [39:0] pick_addr = lane_addr[pick_group];
  reg fill_stage_valid;
  reg [FILL_W-14:0] fill_stage;  // operation bank, address, group, slot
  wire fill_queue_ready;
  wire [12:0] stage_spm = rb_base + {1'b0, fill_stage[6:0], fill_stage[8:7], 3'd0};

  assign fill_push_ready = ~fill_stage_valid | fill_queue_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_stage_valid <= 1'b0;
    else if (fill_push_ready) fill_stage_valid <= fill_push;
  end

  always @(posedge clk) begin
    if (fill_push_ready) begin
      fill_stage <= {t_tag[22], pick_addr, pick_group, victim_slot[7*pick_group+:7]};
    end
  end

  bw_smp_queue #(
      .W    (FILL_W),
      .DEPTH(16)
  ) u_fill_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fill_stage_valid),
      .in_ready (fill_queue_ready),
      .in_data  ({fill_stage[FILL_W-14:9], stage_spm, fill_stage[8:0]}),
      .out_valid(fill_head_valid),
      .out_ready(fill_req_ready & flight_ready),
      .out_data (fill_head),
      .count    ()
  );

  assign fill_req_valid = fill_head_valid & flight_ready;
  assign fill_req_addr  = fill_head[61:22];
  assign fill_req_spm   = fill_head[21:9];

  bw_smp_queue #(
      .W    (10),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (fill_req_valid & fill_req_ready),
      .in_ready (flight_ready),
      .in_data  ({fill_head[62], fill_head[8:0]}),
      .out_valid(flight_valid),
      .out_ready(fill_done_valid),
      .out_data (flight_head),
      .count    ()
  );

  assign flight_pop = fill_done_valid & flight_valid;

  // FAULTS
  assign fault_range = can_allocate & ~pick_inside;
  assign fault_range_bank = t_tag[22];
  assign fault_resp = fill_done_valid ? fill_done_resp : 2'b00;
  assign fault_resp_bank = flight_head[9];
  assign busy = t_valid | fill_stage_valid | fill_head_valid | flight_valid | (tagset_busy != 4'd0);

endmodule
