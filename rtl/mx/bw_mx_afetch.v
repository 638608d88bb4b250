// Activation fetch: implicit im2col walk, reads on the activation lane, transposing fill.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_mx_afetch #(
    parameter DIM = 32
) (
    clk,
    rst_n,
    cfg,
    start,
    flush,
    rel_count,
    read_group,
    spma_req_valid,
    spma_req_ready,
    spma_req_write,
    spma_req_addr,
    spma_req_wdata,
    spma_req_wstrb,
    spma_rsp_valid,
    spma_rsp_data,
    wr_valid,
    wr_half,
    wr_addr,
    wr_data,
    filled_count,
    fault,
    busy
);

  `include "bw_defs.vh"
  `include "bw_mx.vh"

  localparam integer LAST_PLAIN = 4 * DIM - 1;  // one pixel word per entry
  localparam integer LAST_COL = 127;  // A transposed: one slot of one pair index per entry
  localparam IW = $clog2(DIM);
  localparam TAGW = 1 + 2 + 1 + 1 + 2 + 5;  // last, group, col, slot end, slot, c
  localparam XTAGW = 1 + 2 + 2;  // last, group, slot
  localparam DEPTH = 8;
  localparam FW = 1 + BW_SPM_AW + TAGW;

  input wire clk;
  input wire rst_n;
  input wire [BW_MX_CFG_W-1:0] cfg;
  input wire start;
  input wire flush;
  input wire [23:0] rel_count;
  input wire [1:0] read_group;  // low bits of the group the array reads or waits for
  output wire spma_req_valid;
  input wire spma_req_ready;
  output wire spma_req_write;
  output wire [BW_SPM_AW-1:0] spma_req_addr;
  output wire [BW_SPM_DW-1:0] spma_req_wdata;
  output wire [BW_SPM_SW-1:0] spma_req_wstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire spma_rsp_valid;  // data comes a fixed latency after the request
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BW_SPM_DW-1:0] spma_rsp_data;
  output wire wr_valid;
  output wire wr_half;
  output wire [6:0] wr_addr;  // slot, pair index
  output wire [DIM*16-1:0] wr_data;
  output reg [23:0] filled_count;
  output reg fault;
  output wire busy;

  // OPERATION FIELDS
  wire gemm = cfg[BW_MX_F_GEMM];
  wire at = cfg[BW_MX_F_AT];
  wire s2 = cfg[BW_MX_F_S2];
  wire dc = cfg[BW_MX_F_DC];
  wire [8:0] xb = cfg[BW_MX_F_XB+:9];
  wire [8:0] yb = cfg[BW_MX_F_YB+:9];
  wire [1:0] pad = cfg[BW_MX_F_PAD+:2];
  wire [3:0] ring = cfg[BW_MX_F_RING+:4];
  wire [4:0] cw = cfg[BW_MX_F_CW+:5];
  wire [8:0] iw = cfg[BW_MX_F_IW+:9];
  wire [8:0] ih = cfg[BW_MX_F_IH+:9];
  wire [7:0] ox0 = cfg[BW_MX_F_OX0+:8];
  wire [7:0] oy0 = cfg[BW_MX_F_OY0+:8];
  wire [8:0] tw = cfg[BW_MX_F_TW+:9];
  wire [16:0] npo = cfg[BW_MX_F_NPO+:17];
  wire [11:0] nb = cfg[BW_MX_F_NB+:12];
  wire [7:0] mwd = cfg[BW_MX_F_MWD+:8];
  wire [BW_SPM_AW-1:0] ra_base = cfg[BW_MX_F_RA_BASE+:BW_SPM_AW];
  wire [BW_SPM_AW-1:0] ra_len = cfg[BW_MX_F_RA_LEN+:BW_SPM_AW];

  // GROUP WALK
  wire [11:0] walk_b;
  wire [2:0] walk_ky;
  wire [2:0] walk_kx;
  wire [3:0] walk_s;
  wire walk_last_grp;
  wire walk_done;
  reg in_group;
  reg [6:0] entry;
  reg [1:0] slots_open;  // transpose slots started and not yet handed back
  wire slot_free;
  reg [23:0] group_n;
  reg [8:0] pix_u;
  reg [8:0] pix_v;
  reg [8:0] block_u;
  reg [8:0] block_v;
  reg [16:0] pix_p;
  wire space;
  wire col = gemm && at;
  wire slot_first = !col && (entry[IW-1:0] == {IW{1'b0}});
  wire slot_last = !col && (entry[IW-1:0] == {IW{1'b1}});
  wire emit = in_group && space && !flush && !(slot_first && (slots_open == 2'd2));
  wire entry_last = col ? (entry == LAST_COL[6:0]) : (entry == LAST_PLAIN[6:0]);
  // The transpose holds a group's words until its bank is free, so the plain fetch runs a
  // group further ahead than the A-transposed one, which writes the bank directly.
  wire [23:0] ahead = col ? 24'd2 : 24'd3;
  wire group_go = !in_group && !walk_done && !flush && (group_n < rel_count + ahead);

  bw_mx_walk #(
      .DIM(DIM)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .stop(flush),
      .step(emit && entry_last),
      .g(),
      .h(),
      .b(walk_b),
      .gi(),
      .ky(walk_ky),
      .kx(walk_kx),
      .s(walk_s),
      .first_grp(),
      .last_grp(walk_last_grp),
      .last_pass(),
      .last_of_g(),
      .done(walk_done)
  );

  wire u_wrap = (pix_u == tw - 9'd1);
  wire [8:0] next_u = u_wrap ? 9'd0 : pix_u + 9'd1;
  wire [8:0] next_v = u_wrap ? pix_v + 9'd1 : pix_v;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [18:0] block_p = {7'd0, walk_b} << (IW + 2);  // pixel counts stay below 2^17
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_group <= 1'b0;
      entry <= 7'd0;
      group_n <= 24'd0;
      pix_u <= 9'd0;
      pix_v <= 9'd0;
      block_u <= 9'd0;
      block_v <= 9'd0;
      pix_p <= 17'd0;
    end else if (start || flush) begin
      in_group <= 1'b0;
      entry <= 7'd0;
      group_n <= 24'd0;
      block_u <= 9'd0;
      block_v <= 9'd0;
    end else if (group_go) begin
      in_group <= 1'b1;
      entry <= 7'd0;
      pix_u <= block_u;
      pix_v <= block_v;
      pix_p <= block_p[16:0];
    end else if (emit) begin
      entry <= entry + 1'b1;
      pix_u <= next_u;
      pix_v <= next_v;
      pix_p <= pix_p + 17'd1;
      if (entry_last) begin
        in_group <= 1'b0;
        group_n  <= group_n + 24'd1;
        if (walk_last_grp) begin
          block_u <= (walk_b == nb - 12'd1) ? 9'd0 : next_u;
          block_v <= (walk_b == nb - 12'd1) ? 9'd0 : next_v;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slots_open <= 2'd0;
    else if (start || flush) slots_open <= 2'd0;
    else slots_open <= slots_open + {1'b0, emit && slot_first} - {1'b0, slot_free};
  end

  // ENTRY FIELDS
  // The origins are constant over an operation and registered, so the tap position is one
  // three-input add. A deconvolution walks its class taps backwards from the row's first input
  // pixel.
  reg signed [11:0] x_origin;
  reg signed [11:0] y_origin;

  always @(posedge clk) begin
    x_origin <= dc ? $signed(
        {3'd0, xb}
    ) : $signed(
        {3'd0, ox0, 1'b0} >> !s2
    ) - $signed(
        {10'd0, pad}
    );
    y_origin <= dc ? $signed(
        {3'd0, yb}
    ) : $signed(
        {3'd0, oy0, 1'b0} >> !s2
    ) - $signed(
        {10'd0, pad}
    );
  end

  wire stride2 = s2 && !dc;
  wire signed [11:0] x_step = $signed({2'd0, pix_u, 1'b0} >> !stride2);
  wire signed [11:0] y_step = $signed({2'd0, pix_v, 1'b0} >> !stride2);
  wire signed [11:0] x_tap = dc ? -$signed({9'd0, walk_kx}) : $signed({9'd0, walk_kx});
  wire signed [11:0] y_tap = dc ? -$signed({9'd0, walk_ky}) : $signed({9'd0, walk_ky});
  wire signed [11:0] x_pos = x_origin + x_step + x_tap;
  wire signed [11:0] y_pos = y_origin + y_step + y_tap;
  wire x_out = (x_pos < 0) || (x_pos >= $signed({3'd0, iw}));
  wire y_out = (y_pos < 0) || (y_pos >= $signed({3'd0, ih}));
  wire [8:0] ring_mask = (ring == 4'd0) ? 9'h1FF : (9'd1 << (ring - 4'd1)) - 9'd1;
  wire [9:0] slot = {1'b0, y_pos[8:0] & ring_mask};

  wire [4:0] at_c = entry[6:2];
  wire [1:0] at_q = entry[1:0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [21:0] at_m = ({10'd0, walk_b} << (IW + 2)) + ({20'd0, at_q} << IW);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [16:0] at_ms = at_m[21:5];
  wire [9:0] at_k = {1'b0, walk_s, 5'd0} + {5'd0, at_c};

  reg e_read;
  reg [9:0] e_p;
  reg [8:0] e_q;
  reg [16:0] e_x;
  reg [5:0] e_r;
  reg [13:0] e_s;
  reg [1:0] e_slot;
  reg [4:0] e_c;

  always @(*) begin
    e_slot = entry[IW+:2];
    e_c = 5'd0;
    if (col) begin
      e_read = ({at_ms, 5'd0} < {5'd0, npo});
      e_p = at_k;
      e_q = {1'b0, mwd};
      e_x = at_ms;
      e_r = 6'd1;
      e_s = 14'd0;
      e_slot = at_q;
      e_c = at_c;
    end else if (gemm) begin
      e_read = (pix_p < npo);
      e_p = 10'd0;
      e_q = 9'd0;
      e_x = pix_p;
      e_r = {1'b0, cw};
      e_s = {10'd0, walk_s};
    end else begin
      e_read = (pix_p < npo) && !x_out && !y_out;
      e_p = slot;
      e_q = iw;
      e_x = {8'd0, x_pos[8:0]};
      e_r = {1'b0, cw};
      e_s = {10'd0, walk_s};
    end
  end

  // ADDRESS AND RANGE
  wire ag_valid;
  wire ag_read;
  wire ag_fault;
  wire [BW_SPM_AW-1:0] ag_addr;
  wire [TAGW-1:0] ag_tag;
  wire ag_busy;

  // ENTRY REGISTER
  // The entry is registered before the address multiply, because the tap position and its
  // padding test already fill the emitting cycle.
  reg pre_valid;
  reg pre_read;
  reg [9:0] pre_p;
  reg [8:0] pre_q;
  reg [16:0] pre_x;
  reg [5:0] pre_r;
  reg [13:0] pre_s;
  reg [TAGW-1:0] pre_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pre_valid <= 1'b0;
    else pre_valid <= emit;
  end

  always @(posedge clk) begin
    pre_read <= e_read;
    pre_p <= e_p;
    pre_q <= e_q;
    pre_x <= e_x;
    pre_r <= e_r;
    pre_s <= e_s;
    pre_tag <= {entry_last, group_n[1:0], col, slot_last, e_slot, e_c};
  end

  bw_mx_agen #(
      .TAGW(TAGW)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pre_valid),
      .in_read(pre_read),
      .in_p(pre_p),
      .in_q(pre_q),
      .in_x(pre_x),
      .in_r(pre_r),
      .in_s(pre_s),
      .in_mask({BW_SPM_AW{1'b1}}),
      .in_tag(pre_tag),
      .base(ra_base),
      .len(ra_len),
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
  wire q_pop = q_out_valid && (!q_read || spma_req_ready);

  assign space = ({28'd0, q_count} + {31'd0, ag_busy} + {31'd0, ag_valid} + {31'd0, pre_valid}) <
      DEPTH - 1;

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

  assign spma_req_valid = q_out_valid && q_read;
  assign spma_req_write = 1'b0;
  assign spma_req_addr  = q_out_data[TAGW+:BW_SPM_AW];
  assign spma_req_wdata = {BW_SPM_DW{1'b0}};
  assign spma_req_wstrb = {BW_SPM_SW{1'b0}};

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
  wire out_read = line_read[BW_SPM_RD_LAT-1];
  wire out_last = out_tag[TAGW-1];
  wire [1:0] out_group = out_tag[10:9];
  wire out_half = out_group[0];
  wire out_col = out_tag[8];
  wire out_slot_end = out_tag[7];
  wire [1:0] out_q = out_tag[6:5];
  wire [4:0] out_c = out_tag[4:0];
  wire [BW_SPM_DW-1:0] out_word = out_read ? spma_rsp_data : {BW_SPM_DW{1'b0}};

  // TRANSPOSE
  wire x_valid;
  wire [4:0] x_c;
  wire [XTAGW-1:0] x_tag;
  wire [DIM*16-1:0] x_data;
  wire x_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [XTAGW-1:0] x_head_tag;  // only the group is looked at
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] x_lead = x_head_tag[3:2] - read_group;
  wire x_start_ok = (x_lead == 2'd0) || (x_lead == 2'd1);

  bw_mx_xpose #(
      .DIM (DIM),
      .TAGW(XTAGW)
  ) u_xpose (
      .clk(clk),
      .rst_n(rst_n),
      .clear(start || flush),
      .in_valid(out_valid && !out_col),
      .in_last(out_slot_end),
      .in_tag({out_last, out_group, out_q}),
      .in_data(out_word),
      .start_ok(x_start_ok),
      .head_tag(x_head_tag),
      .out_valid(x_valid),
      .out_c(x_c),
      .out_tag(x_tag),
      .out_data(x_data),
      .slot_free(slot_free),
      .busy(x_busy)
  );

  // BUFFER WRITE
  // An A-transposed word holds 32 pixels of one pair index, so slot q takes lanes
  // (q * DIM) mod 32 on.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BW_SPM_DW-1:0] col_word = out_word >> ((out_q * DIM) % 32 * 16);  // low DIM lanes used
  /* verilator lint_on UNUSEDSIGNAL */
  wire col_write = out_valid && out_col;
  wire x_last = x_valid && x_tag[XTAGW-1] && (x_c == 5'd31);

  assign wr_valid = x_valid || col_write;
  assign wr_half  = x_valid ? x_tag[2] : out_half;
  assign wr_addr  = x_valid ? {x_tag[1:0], x_c} : {out_q, out_c};
  assign wr_data  = x_valid ? x_data : col_word[DIM*16-1:0];

  // FILL COUNT AND FAULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_count <= 24'd0;
      fault <= 1'b0;
    end else if (start) begin
      filled_count <= 24'd0;
      fault <= 1'b0;
    end else begin
      if (x_last || (col_write && out_last)) filled_count <= filled_count + 24'd1;
      if (ag_valid && ag_fault) fault <= 1'b1;
    end
  end

  assign busy = in_group || pre_valid || ag_busy || q_out_valid || (|line_valid) || x_busy;

endmodule
