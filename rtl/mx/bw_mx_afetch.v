// Activation fetch: implicit im2col walk, reads on the activation lane, buffer fill.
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
    wr_col,
    wr_idx,
    wr_c,
    wr_data,
    filled_count,
    fault,
    busy
);

  `include "bw_defs.vh"
  `include "bw_mx.vh"

  localparam ENTRIES = 4 * DIM;  // words per input group
  localparam EW = $clog2(ENTRIES);
  localparam integer LAST_ENTRY = ENTRIES - 1;
  localparam WPK = DIM / 8;  // A-transposed words per K row and block
  localparam WPKW = (WPK > 1) ? $clog2(WPK) : 1;
  localparam TAGW = 1 + 1 + 1 + 7 + 5;  // last, half, col, idx, c
  localparam DEPTH = 8;
  localparam FW = 1 + BW_SPM_AW + TAGW;

  input wire clk;
  input wire rst_n;
  input wire [BW_MX_CFG_W-1:0] cfg;
  input wire start;
  input wire flush;
  input wire [23:0] rel_count;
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
  output wire wr_col;  // A transposed: one pair index of many pixels
  output wire [6:0] wr_idx;  // block pixel, or word within the K row
  output wire [4:0] wr_c;
  output wire [BW_SPM_DW-1:0] wr_data;
  output reg [23:0] filled_count;
  output reg fault;
  output wire busy;

  // OPERATION FIELDS
  wire gemm = cfg[BW_MX_F_GEMM];
  wire at = cfg[BW_MX_F_AT];
  wire s2 = cfg[BW_MX_F_S2];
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
  reg [EW-1:0] entry;
  reg [23:0] group_n;
  reg [8:0] pix_u;
  reg [8:0] pix_v;
  reg [8:0] block_u;
  reg [8:0] block_v;
  reg [16:0] pix_p;
  wire space;
  wire emit = in_group && space && !flush;
  wire entry_last = (entry == LAST_ENTRY[EW-1:0]);
  wire group_go = !in_group && !walk_done && !flush && (group_n < rel_count + 24'd2);

  bw_mx_walk #(
      .DIM(DIM)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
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
      .done(walk_done)
  );

  wire u_wrap = (pix_u == tw - 9'd1);
  wire [8:0] next_u = u_wrap ? 9'd0 : pix_u + 9'd1;
  wire [8:0] next_v = u_wrap ? pix_v + 9'd1 : pix_v;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [18:0] block_p = {7'd0, walk_b} << EW;  // pixel counts stay below 2^17
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_group <= 1'b0;
      entry <= {EW{1'b0}};
      group_n <= 24'd0;
      pix_u <= 9'd0;
      pix_v <= 9'd0;
      block_u <= 9'd0;
      block_v <= 9'd0;
      pix_p <= 17'd0;
    end else if (start || flush) begin
      in_group <= 1'b0;
      entry <= {EW{1'b0}};
      group_n <= 24'd0;
      block_u <= 9'd0;
      block_v <= 9'd0;
    end else if (group_go) begin
      in_group <= 1'b1;
      entry <= {EW{1'b0}};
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

  // ENTRY FIELDS
  wire [10:0] x_base = ({3'd0, ox0} + {2'd0, pix_u}) << s2;
  wire [10:0] y_base = ({3'd0, oy0} + {2'd0, pix_v}) << s2;
  wire signed [11:0] x_pos = $signed(
      {1'b0, x_base}
  ) + $signed(
      {9'd0, walk_kx}
  ) - $signed(
      {10'd0, pad}
  );
  wire signed [11:0] y_pos = $signed(
      {1'b0, y_base}
  ) + $signed(
      {9'd0, walk_ky}
  ) - $signed(
      {10'd0, pad}
  );
  wire x_out = (x_pos < 0) || (x_pos >= $signed({3'd0, iw}));
  wire y_out = (y_pos < 0) || (y_pos >= $signed({3'd0, ih}));
  wire [8:0] ring_mask = (ring == 4'd0) ? 9'h1FF : (9'd1 << (ring - 4'd1)) - 9'd1;
  wire [9:0] slot = {1'b0, y_pos[8:0] & ring_mask};

  wire [4:0] at_c = entry[EW-1-:5];
  wire [WPKW-1:0] at_w = (WPK > 1) ? entry[WPKW-1:0] : {WPKW{1'b0}};
  wire [16:0] at_block = {5'd0, walk_b} << $clog2(WPK);
  wire [16:0] at_ms = at_block + {{(17 - WPKW) {1'b0}}, at_w};
  wire [9:0] at_k = {1'b0, walk_s, 5'd0} + {5'd0, at_c};

  reg e_read;
  reg [9:0] e_p;
  reg [8:0] e_q;
  reg [16:0] e_x;
  reg [4:0] e_r;
  reg [13:0] e_s;
  reg [6:0] e_idx;
  reg [4:0] e_c;

  always @(*) begin
    e_idx = {{(7 - EW) {1'b0}}, entry};
    e_c   = 5'd0;
    if (gemm && at) begin
      e_read = ({at_ms, 5'd0} < {5'd0, npo});
      e_p = at_k;
      e_q = {1'b0, mwd};
      e_x = at_ms;
      e_r = 5'd1;
      e_s = 14'd0;
      e_idx = {{(7 - WPKW) {1'b0}}, at_w};
      e_c = at_c;
    end else if (gemm) begin
      e_read = (pix_p < npo);
      e_p = 10'd0;
      e_q = 9'd0;
      e_x = pix_p;
      e_r = cw;
      e_s = {10'd0, walk_s};
    end else begin
      e_read = (pix_p < npo) && !x_out && !y_out;
      e_p = slot;
      e_q = iw;
      e_x = {8'd0, x_pos[8:0]};
      e_r = cw;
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

  bw_mx_agen #(
      .TAGW(TAGW)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(emit),
      .in_read(e_read),
      .in_p(e_p),
      .in_q(e_q),
      .in_x(e_x),
      .in_r(e_r),
      .in_s(e_s),
      .in_tag({entry_last, group_n[0], gemm && at, e_idx, e_c}),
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
  wire out_read = line_read[BW_SPM_RD_LAT-1];

  assign wr_valid = line_valid[BW_SPM_RD_LAT-1];
  assign wr_half = out_tag[TAGW-2];
  assign wr_col = out_tag[TAGW-3];
  assign wr_idx = out_tag[11:5];
  assign wr_c = out_tag[4:0];
  assign wr_data = out_read ? spma_rsp_data : {BW_SPM_DW{1'b0}};

  // FILL COUNT AND FAULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_count <= 24'd0;
      fault <= 1'b0;
    end else if (start) begin
      filled_count <= 24'd0;
      fault <= 1'b0;
    end else begin
      if (wr_valid && out_tag[TAGW-1]) filled_count <= filled_count + 24'd1;
      if (ag_valid && ag_fault) fault <= 1'b1;
    end
  end

  assign busy = in_group || ag_busy || q_out_valid || (|line_valid);

endmodule
