// Weight, scale and bias reads and output writes on the weight lane.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_mx_bfetch #(
    parameter DIM = 32
) (
    clk,
    rst_n,
    cfg,
    start,
    flush,
    rel_count,
    sb_start,
    sb_g,
    wq_valid,
    wq_ready,
    wq_addr,
    wq_data,
    wq_strb,
    spmb_req_valid,
    spmb_req_ready,
    spmb_req_write,
    spmb_req_addr,
    spmb_req_wdata,
    spmb_req_wstrb,
    spmb_rsp_valid,
    spmb_rsp_data,
    wr_valid,
    wr_half,
    wr_addr,
    wr_data,
    sb_valid,
    sb_idx,
    sb_data,
    filled_count,
    wring_full,
    wring_open,
    wring_rel,
    fault,
    busy
);

  `include "bw_defs.vh"
  `include "bw_mx.vh"

  localparam TAGW = 1 + 1 + 1 + 2 + 5 + 2;  // release, last, half, kind, idx, part
  localparam T_REL = TAGW - 1;
  localparam T_LAST = TAGW - 2;
  localparam T_HALF = TAGW - 3;
  localparam RS = BW_MX_RSLOTS;
  localparam CHW = 13;  // ring chunk and group indices
  localparam DEPTH = 8;
  localparam FW = 1 + BW_SPM_AW + TAGW;
  localparam [1:0] KIND_PLAIN = 2'd0;
  localparam [1:0] KIND_TRANS = 2'd1;
  localparam [1:0] KIND_SB = 2'd2;
  localparam integer LAST_TRANS = DIM - 1;
  localparam XTAGW = 2;  // last, half

  input wire clk;
  input wire rst_n;
  input wire [BW_MX_CFG_W-1:0] cfg;
  input wire start;
  input wire flush;
  input wire [23:0] rel_count;
  input wire sb_start;  // read the scale and bias words of output word sb_g
  input wire [3:0] sb_g;
  input wire wq_valid;
  output wire wq_ready;
  input wire [BW_SPM_AW-1:0] wq_addr;
  input wire [BW_SPM_DW-1:0] wq_data;
  input wire [BW_SPM_SW-1:0] wq_strb;
  output wire spmb_req_valid;
  input wire spmb_req_ready;
  output wire spmb_req_write;
  output wire [BW_SPM_AW-1:0] spmb_req_addr;
  output wire [BW_SPM_DW-1:0] spmb_req_wdata;
  output wire [BW_SPM_SW-1:0] spmb_req_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire spmb_rsp_valid;  // data comes a fixed latency after the request
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BW_SPM_DW-1:0] spmb_rsp_data;
  output wire wr_valid;
  output wire wr_half;
  output wire [4:0] wr_addr;  // pair index
  output wire [DIM*16-1:0] wr_data;
  output wire sb_valid;
  output wire [1:0] sb_idx;
  output wire [BW_SPM_DW-1:0] sb_data;
  output reg [23:0] filled_count;
  input wire [RS-1:0] wring_full;  // ring slot loaded and not yet released
  input wire wring_open;  // every slot may be read, the job is being aborted
  output reg [RS-1:0] wring_rel;  // release pulse per ring slot
  output reg fault;
  output wire busy;

  // OPERATION FIELDS
  wire bt = cfg[BW_MX_F_BT];
  wire [4:0] cw = cfg[BW_MX_F_CW+:5];
  wire [4:0] ow = cfg[BW_MX_F_OW+:5];
  wire [2:0] ksize = cfg[BW_MX_F_K+:3];
  wire dc = cfg[BW_MX_F_DC];
  wire [3:0] wring = cfg[BW_MX_F_WRING+:4];
  wire [BW_SPM_AW-1:0] ring_mask = (wring == 4'd0) ? {BW_SPM_AW{1'b1}} :
      ({{(BW_SPM_AW - 1) {1'b0}}, 1'b1} << (wring + 4'd3)) - 1'b1;
  wire [BW_SPM_AW-1:0] rb_base = cfg[BW_MX_F_RB_BASE+:BW_SPM_AW];
  wire wsync = cfg[BW_MX_F_WSYNC];
  wire [1:0] wfirst = cfg[BW_MX_F_WFIRST+:2];
  wire [13:0] ring_first = {12'd0, wfirst} << (wring + 4'd1);  // WFIRST quarters of the ring
  wire [BW_SPM_AW-1:0] rb_len = cfg[BW_MX_F_RB_LEN+:BW_SPM_AW];

  // GROUP WALK
  wire [3:0] walk_g;
  wire [1:0] walk_h;
  wire [2:0] walk_ky;
  wire [2:0] walk_kx;
  wire [3:0] walk_s;
  wire [8:0] walk_gi;
  wire walk_last_pass;
  wire walk_last_of_g;
  wire walk_done;
  wire ring_ready;
  reg in_group;
  reg [4:0] entry;
  reg [23:0] group_n;
  reg [2:0] sb_left;
  reg [3:0] sb_word;
  wire space;
  wire sb_emit = (sb_left != 3'd0) && space && !flush;
  wire emit = in_group && space && !flush && !sb_emit;
  wire entry_last = bt ? (entry == LAST_TRANS[4:0]) : (entry == 5'd31);
  wire group_go = !in_group && !walk_done && !flush && (group_n < rel_count + 24'd2) && ring_ready;

  bw_mx_walk #(
      .DIM(DIM)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .stop(flush),
      .step(emit && entry_last),
      .g(walk_g),
      .h(walk_h),
      .b(),
      .gi(walk_gi),
      .ky(walk_ky),
      .kx(walk_kx),
      .s(walk_s),
      .first_grp(),
      .last_grp(),
      .last_pass(walk_last_pass),
      .last_of_g(walk_last_of_g),
      .done(walk_done)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_group <= 1'b0;
      entry <= 5'd0;
      group_n <= 24'd0;
      sb_left <= 3'd0;
      sb_word <= 4'd0;
    end else if (start || flush) begin
      in_group <= 1'b0;
      entry <= 5'd0;
      group_n <= 24'd0;
      sb_left <= 3'd0;
    end else begin
      if (sb_start) begin
        sb_left <= 3'd4;
        sb_word <= sb_g;
      end else if (sb_emit) begin
        sb_left <= sb_left - 3'd1;
      end
      if (group_go) begin
        in_group <= 1'b1;
        entry <= 5'd0;
      end else if (emit) begin
        entry <= entry + 5'd1;
        if (entry_last) begin
          in_group <= 1'b0;
          group_n  <= group_n + 24'd1;
        end
      end
    end
  end

  // TAP INDEX
  // The weight of a group is found by its tap t = ky K + kx and input word. A deconvolution
  // class walks every other tap. Both products are registered, because they feed the
  // address multiply; the walk moves at least a cycle before the next group is read.
  wire [2:0] tap_ky = dc ? {walk_ky[1:0], 1'b0} + {2'd0, cfg[BW_MX_F_KY0]} : walk_ky;
  wire [2:0] tap_kx = dc ? {walk_kx[1:0], 1'b0} + {2'd0, cfg[BW_MX_F_KX0]} : walk_kx;
  wire [5:0] tap = tap_ky * ksize + {3'd0, tap_kx};
  reg  [9:0] tap_word;  // t CW + s
  reg  [8:0] ring_pitch;  // K^2 CW, the ring words of one output word over 32

  always @(posedge clk) begin
    tap_word   <= tap * cw + {6'd0, walk_s};
    ring_pitch <= ksize * ksize * cw;
  end

  // ENTRY FIELDS
  wire [1:0] sb_part = 2'd0 - sb_left[1:0];  // 0, 1 scale, 2, 3 bias
  wire [13:0] sb_from = sb_part[1] ? {8'd0, ow, 1'b0} : {7'd0, ow, 2'b00};
  wire [13:0] sb_offset = {1'b0, rb_len} - sb_from + {9'd0, sb_word, 1'b0} + {13'd0, sb_part[0]};
  wire [9:0] part_base = {8'd0, walk_h} << $clog2(DIM);
  wire [9:0] trans_n = {1'b0, walk_g, 5'd0} + part_base + {5'd0, entry};

  reg [9:0] e_p;
  reg [8:0] e_q;
  reg [16:0] e_x;
  reg [5:0] e_r;
  reg [13:0] e_s;
  reg [BW_SPM_AW-1:0] e_mask;
  reg [1:0] e_kind;
  reg [4:0] e_idx;

  always @(*) begin
    e_mask = {BW_SPM_AW{1'b1}};
    if (sb_emit) begin
      e_p = 10'd0;
      e_q = 9'd0;
      e_x = 17'd0;
      e_r = 6'd0;
      e_s = sb_offset;
      e_kind = KIND_SB;
      e_idx = {3'd0, sb_part};
    end else if (bt) begin
      e_p = trans_n;
      e_q = {4'd0, cw};
      e_x = {13'd0, walk_s};
      e_r = 6'd1;
      e_s = 14'd0;
      e_kind = KIND_TRANS;
      e_idx = entry;
    end else if (wring != 4'd0) begin
      e_p = {6'd0, walk_g};
      e_q = ring_pitch;
      e_x = {7'd0, tap_word};
      e_r = 6'd32;
      e_s = {9'd0, entry} + ring_first;
      e_mask = ring_mask;
      e_kind = KIND_PLAIN;
      e_idx = entry;
    end else begin
      e_p = tap_word;
      e_q = 9'd32;
      e_x = {12'd0, entry};
      e_r = {1'b0, ow};
      e_s = {10'd0, walk_g};
      e_kind = KIND_PLAIN;
      e_idx = entry;
    end
  end

  // RING SLOTS
  // Groups of a CONV with the handshake are counted from the ring's first quarter, so group G
  // lies in chunk G >> (WRING - 4) and in slot chunk mod 4. A chunk is read only once the chunk
  // four before it has been released here and the command processor reports its slot loaded.
  reg [CHW-1:0] ring_gbase;  // group index of word 0 of output word g
  reg [CHW-1:0] held_lo;  // oldest chunk not yet released
  reg [CHW-1:0] rel_upto;  // chunks below this go at the next marked pop
  reg [RS-1:0] stale;  // released here, the command processor not yet caught up
  wire q_out_valid;
  wire [FW-1:0] q_out_data;
  wire q_pop;
  wire [2:0] ring_shift = wring[2:0] - 3'd4;
  wire [CHW-1:0] ring_group = ring_gbase + {{(CHW - 9) {1'b0}}, walk_gi};
  wire [CHW-1:0] ring_chunk = ring_group >> ring_shift;
  wire [CHW-1:0] ring_after = ring_group + {{(CHW - 1) {1'b0}}, 1'b1};
  wire [CHW-1:0] ring_round = ({{(CHW - 1) {1'b0}}, 1'b1} << ring_shift) - 1'b1;
  wire [CHW-1:0] upto_next = walk_last_pass ? (ring_after + ring_round) >> ring_shift :
      ring_after >> ring_shift;
  wire [1:0] ring_slot = ring_chunk[1:0];
  wire rel_mark = wsync && emit && entry_last && walk_last_of_g;
  wire rel_pop = q_pop && q_out_data[T_REL];

  assign ring_ready = !wsync || wring_open || ((ring_chunk < held_lo + 4) &&
      wring_full[ring_slot] && !stale[ring_slot]);

  reg [RS-1:0] rel_mask;
  reg [CHW-1:0] rel_chunk;
  integer ri;
  always @(*) begin
    rel_mask = {RS{1'b0}};
    for (ri = 0; ri < RS; ri = ri + 1) begin
      rel_chunk = held_lo + ri[CHW-1:0];
      if (rel_pop && (rel_chunk < rel_upto)) rel_mask[rel_chunk[1:0]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_gbase <= {CHW{1'b0}};
      held_lo <= {CHW{1'b0}};
      rel_upto <= {CHW{1'b0}};
      stale <= {RS{1'b0}};
      wring_rel <= {RS{1'b0}};
    end else begin
      wring_rel <= rel_mask;
      if (flush) stale <= {RS{1'b0}};
      else stale <= (stale & wring_full) | rel_mask;
      if (start) begin
        ring_gbase <= {{(CHW - 2) {1'b0}}, wfirst} << ring_shift;
        held_lo <= {{(CHW - 2) {1'b0}}, wfirst};
      end else begin
        if (emit && entry_last && walk_last_of_g)
          ring_gbase <= ring_gbase + {{(CHW - 9) {1'b0}}, ring_pitch};
        if (rel_mark) rel_upto <= upto_next;
        if (rel_pop) held_lo <= rel_upto;
      end
    end
  end

  // ADDRESS AND RANGE
  wire ag_valid;
  wire ag_read;
  wire ag_fault;
  wire [BW_SPM_AW-1:0] ag_addr;
  wire [TAGW-1:0] ag_tag;
  wire ag_busy;

  bw_mx_agen #(
      .TAGW(TAGW)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(emit || sb_emit),
      .in_read(1'b1),
      .in_p(e_p),
      .in_q(e_q),
      .in_x(e_x),
      .in_r(e_r),
      .in_s(e_s),
      .in_mask(e_mask),
      .in_tag({rel_mark, emit && entry_last, group_n[0], e_kind, e_idx, walk_h}),
      .base(rb_base),
      .len(rb_len),
      .out_valid(ag_valid),
      .out_read(ag_read),
      .out_fault(ag_fault),
      .out_addr(ag_addr),
      .out_tag(ag_tag),
      .busy(ag_busy)
  );

  // REQUEST QUEUE
  wire [$clog2(DEPTH+1)-1:0] q_count;
  wire q_read = q_out_data[FW-1];
  reg read_hold;  // a read waiting for the lane keeps it, so its address stays put
  wire lane_write = wq_valid && !read_hold;
  wire lane_read = q_out_valid && q_read && !lane_write;
  assign q_pop = q_out_valid && (!q_read || (!lane_write && spmb_req_ready));

  assign space = ({28'd0, q_count} + {31'd0, ag_busy} + {31'd0, ag_valid}) < DEPTH - 1;

  bw_fifo #(
      .W(FW),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ag_valid),
      .in_ready(),
      .in_data({ag_read, ag_addr, ag_tag}),
      .out_valid(q_out_valid),
      .out_ready(q_pop),
      .out_data(q_out_data),
      .count(q_count)
  );

  // LANE: OUTPUT WRITES FIRST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_hold <= 1'b0;
    else read_hold <= lane_read && !spmb_req_ready;
  end

  assign wq_ready = spmb_req_ready && !read_hold;
  assign spmb_req_valid = lane_write || lane_read;
  assign spmb_req_write = lane_write;
  assign spmb_req_addr = lane_write ? wq_addr : q_out_data[TAGW+:BW_SPM_AW];
  // Reads carry zero data, because a write entering the output queue must not move the data
  // field of a read that is waiting for the lane.
  assign spmb_req_wdata = lane_write ? wq_data : {BW_SPM_DW{1'b0}};
  assign spmb_req_wstrb = lane_write ? wq_strb : {BW_SPM_SW{1'b0}};

  // READ LATENCY LINE
  reg [BW_SPM_RD_LAT-1:0] line_valid;
  reg [BW_SPM_RD_LAT-1:0] line_read;
  reg [TAGW-1:0] line_tag[0:BW_SPM_RD_LAT-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= {BW_SPM_RD_LAT{1'b0}};
      line_read  <= {BW_SPM_RD_LAT{1'b0}};
    end else begin
      line_valid <= {line_valid[BW_SPM_RD_LAT-2:0], q_pop};
      line_read  <= {line_read[BW_SPM_RD_LAT-2:0], q_pop && q_read};
    end
  end

  always @(posedge clk) begin
    line_tag[0] <= q_out_data[TAGW-1:0];
    for (k = 1; k < BW_SPM_RD_LAT; k = k + 1) line_tag[k] <= line_tag[k-1];
  end

  wire [TAGW-1:0] out_tag = line_tag[BW_SPM_RD_LAT-1];
  wire out_valid = line_valid[BW_SPM_RD_LAT-1];
  wire [BW_SPM_DW-1:0] out_word = line_read[BW_SPM_RD_LAT-1] ? spmb_rsp_data : {BW_SPM_DW{1'b0}};
  wire [1:0] out_kind = out_tag[8:7];
  wire out_last = out_tag[T_LAST];
  wire out_half = out_tag[T_HALF];
  wire [1:0] out_part = out_tag[1:0];

  wire out_trans = out_valid && (out_kind == KIND_TRANS);
  wire out_plain = out_valid && (out_kind == KIND_PLAIN);
  // A plain weight word is moved down so that the array's columns see lanes part * DIM on.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BW_SPM_DW-1:0] plain_word = out_word >> (out_part * DIM * 16);  // low DIM lanes used
  /* verilator lint_on UNUSEDSIGNAL */

  assign sb_valid = out_valid && (out_kind == KIND_SB);
  assign sb_idx   = out_tag[3:2];
  assign sb_data  = out_word;

  // TRANSPOSE
  wire x_valid;
  wire [4:0] x_c;
  wire [XTAGW-1:0] x_tag;
  wire [DIM*16-1:0] x_data;
  wire x_busy;

  bw_mx_xpose #(
      .DIM (DIM),
      .TAGW(XTAGW)
  ) u_xpose (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start || flush),
      .in_valid(out_trans),
      .in_last(out_tag[6:2] == LAST_TRANS[4:0]),
      .in_tag({out_last, out_half}),
      .in_data(out_word),
      .start_ok(1'b1),
      .head_tag(),
      .out_valid(x_valid),
      .out_c(x_c),
      .out_tag(x_tag),
      .out_data(x_data),
      .slot_free(),
      .busy(x_busy)
  );

  // BUFFER WRITE
  wire x_last = x_valid && x_tag[1] && (x_c == 5'd31);

  assign wr_valid = x_valid || out_plain;
  assign wr_half  = x_valid ? x_tag[0] : out_half;
  assign wr_addr  = x_valid ? x_c : out_tag[6:2];
  assign wr_data  = x_valid ? x_data : plain_word[DIM*16-1:0];

  // FILL COUNT AND FAULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_count <= 24'd0;
      fault <= 1'b0;
    end else if (start) begin
      filled_count <= 24'd0;
      fault <= 1'b0;
    end else begin
      if (x_last || (out_plain && out_last)) filled_count <= filled_count + 24'd1;
      if (ag_valid && ag_fault) fault <= 1'b1;
    end
  end

  assign busy = in_group || (sb_left != 3'd0) || ag_busy || q_out_valid || (|line_valid) || x_busy;

endmodule
