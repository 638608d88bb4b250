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
    fault,
    busy
);

  `include "bw_defs.vh"
  `include "bw_mx.vh"

  localparam TAGW = 1 + 1 + 2 + 5 + 2;  // last, half, kind, idx, part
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
  wire [BW_SPM_AW-1:0] rb_len = cfg[BW_MX_F_RB_LEN+:BW_SPM_AW];

  // GROUP WALK
  wire [3:0] walk_g;
  wire [1:0] walk_h;
  wire [2:0] walk_ky;
  wire [2:0] walk_kx;
  wire [3:0] walk_s;
  wire walk_done;
  reg in_group;
  reg [4:0] entry;
  reg [23:0] group_n;
  reg [2:0] sb_left;
  reg [3:0] sb_word;
  wire space;
  wire sb_emit = (sb_left != 3'd0) && space && !flush;
  wire emit = in_group && space && !flush && !sb_emit;
  wire entry_last = bt ? (entry == LAST_TRANS[4:0]) : (entry == 5'd31);
  wire group_go = !in_group && !walk_done && !flush && (group_n < rel_count + 24'd2);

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
      .gi(),
      .ky(walk_ky),
      .kx(walk_kx),
      .s(walk_s),
      .first_grp(),
      .last_grp(),
      .last_pass(),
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
      e_s = {9'd0, entry};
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
      .in_tag({emit && entry_last, group_n[0], e_kind, e_idx, walk_h}),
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
  wire q_out_valid;
  wire [FW-1:0] q_out_data;
  wire [$clog2(DEPTH+1)-1:0] q_count;
  wire q_read = q_out_data[FW-1];
  reg read_hold;  // a read waiting for the lane keeps it, so its address stays put
  wire lane_write = wq_valid && !read_hold;
  wire lane_read = q_out_valid && q_read && !lane_write;
  wire q_pop = q_out_valid && (!q_read || (!lane_write && spmb_req_ready));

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
      .in_tag(out_tag[10:9]),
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
  assign wr_half  = x_valid ? x_tag[0] : out_tag[9];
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
      if (x_last || (out_plain && out_tag[TAGW-1])) filled_count <= filled_count + 24'd1;
      if (ag_valid && ag_fault) fault <= 1'b1;
    end
  end

  assign busy = in_group || (sb_left != 3'd0) || ag_busy || q_out_valid || (|line_valid) || x_busy;

endmodule
